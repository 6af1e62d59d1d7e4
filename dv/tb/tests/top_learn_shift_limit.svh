// The learning threshold at its largest shifts. Core 6 evicts lines of known
// classes into the sample sets, one request at a time, with the reference
// model following every message. Two halvings run in dynamic mode with
// E(4) = 0 (n = 8), and one in static mode with STATIC_N written as 12
// (clamped to 8). In each, class 1 is live at n = 8 and would be dead at
// n = 7, so the verdict shows the shift.
//
// A shift of 9 or 10 cannot be reached at the ports. Every sample eviction
// adds one to exactly one E counter and to the sample count, and the counters
// halve every 128 of them, so S is below 256 at every verdict and n is at
// most 7 when E(4) is not zero. With E at most 255, any n of 8 or more also
// gives the same verdict as n = 8. The test prints the largest S it saw.

localparam int SHIFT_CORE = 6;
localparam int SHIFT_REGION = 25;

int shift_next_tag = 0;
int shift_largest_sum = 0;
nb_addr_t shift_held[$];

function automatic nb_addr_t shift_fresh_line();
  nb_addr_t address;
  address = llc_line(policy_sample_sets[shift_next_tag % 4], 1 + shift_next_tag / 4, SHIFT_REGION);
  shift_next_tag++;
  return address;
endfunction

// One sample eviction of class 0 (prefetch), 1 (clean read) or 2 (store)
task automatic shift_evict_one(input int kind);
  nb_addr_t address;
  logic [63:0] value;
  logic poison;
  address = shift_fresh_line();
  if (kind == 0) u_l2.l2_prefetch(SHIFT_CORE, address);
  else if (kind == 1) l2_load(SHIFT_CORE, address, value, poison);
  else l2_store(SHIFT_CORE, address, store_value(SHIFT_CORE, shift_next_tag, address));
  policy_settle();
  l2_evict(SHIFT_CORE, address);
  policy_settle();
endtask

// A class 1 sample eviction whose line is then read back from the LLC, which
// counts a hit on class 1. The core keeps the line, now C4.
task automatic shift_evict_and_hit();
  nb_addr_t address;
  logic [63:0] value;
  logic poison;
  exchange_t exchange;
  longint start;
  address = shift_fresh_line();
  l2_load(SHIFT_CORE, address, value, poison);
  policy_settle();
  l2_evict(SHIFT_CORE, address);
  policy_settle();
  start = cycle;
  l2_load(SHIFT_CORE, address, value, poison);
  policy_settle();
  exchange = last_exchange(SHIFT_CORE, address, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4,
           "the read back of a class 1 line did not hit in the LLC");
  shift_held.push_back(address);
endtask

function automatic int shift_msb(input int value);
  for (int i = 31; i >= 0; i--) if (value[i]) return i;
  return -1;
endfunction

// n by the specification, for counters that already hold the last increment
function automatic int shift_of(input int counts[5], input bit static_mode, input int static_n);
  int sum;
  sum = 0;
  foreach (counts[k]) sum += counts[k];
  if (sum > shift_largest_sum) shift_largest_sum = sum;
  if (static_mode) return static_n;
  if (counts[4] == 0) return 8;
  return shift_msb(sum) - shift_msb(counts[4]);
endfunction

function automatic logic [3:0] shift_verdict(input int live[4], input int counts[5], input int n);
  logic [3:0] dead;
  for (int k = 0; k < 4; k++) dead[k] = counts[k] != 0 && (longint'(live[k]) << n) < counts[k];
  return dead;
endfunction

// One round of 128 sample evictions. The last one is of class 1. Before it,
// the counters are read from the slice (and compared with the model), the
// verdict is worked out by the rule at the predicted n and at n - 1, and the
// published vector is compared with it afterwards.
task automatic shift_round(input int class0, input int class1, input int class2,
                           input bit static_mode, input int static_n, input string what,
                           inout int at_eight, inout int telling);
  logic [31:0] live_word;
  logic [31:0] count_word;
  logic [31:0] count4_word;
  logic [31:0] vector_word;
  int live[4];
  int counts[5];
  int n;
  logic [3:0] expected;
  logic [3:0] one_less;

  tb_check(class0 + class1 + class2 + 2 == 128, {what, ": a round must have 128 evictions"});
  shift_evict_and_hit();
  for (int i = 0; i < class2; i++) shift_evict_one(2);
  for (int i = 0; i < class0; i++) shift_evict_one(0);
  for (int i = 0; i < class1; i++) begin
    shift_evict_one(1);
    if (i % 16 == 15) policy_compare_sets(policy_sample_sets);
  end

  policy_check_core_counters(SHIFT_CORE, {what, ": before the 128th eviction"});
  reg_read(NB_LEARN_COUNTERS + 12'(16 * SHIFT_CORE), live_word);
  reg_read(NB_LEARN_COUNTERS + 12'(16 * SHIFT_CORE + 4), count_word);
  reg_read(NB_LEARN_COUNTERS + 12'(16 * SHIFT_CORE + 8), count4_word);
  tb_check(count4_word[14:8] == 7'd127, $sformatf("%s: sample count %0d before the last eviction",
                                                  what, count4_word[14:8]));
  for (int k = 0; k < 4; k++) begin
    live[k]   = int'(live_word[8*k+:8]);
    counts[k] = int'(count_word[8*k+:8]) + (k == 1 ? 1 : 0);
  end
  counts[4] = int'(count4_word[7:0]);
  n = shift_of(counts, static_mode, static_n);
  expected = shift_verdict(live, counts, n);
  one_less = shift_verdict(live, counts, n - 1);

  shift_evict_one(1);
  policy_check_verdict_registers({what, ": after the 128th eviction"});
  reg_read(NB_LEARN_COUNTERS + 12'(16 * SHIFT_CORE + 8), count4_word);
  tb_check(count4_word[14:8] == 7'd0, {what, ": no halving at the 128th eviction"});
  reg_read(SHIFT_CORE >= 8 ? NB_VERDICT_HI : NB_VERDICT_LO, vector_word);
  $display("%s: E %0d %0d %0d %0d %0d, L %0d %0d %0d %0d, n %0d, verdict %b (at n - 1 %b), slice %b",
           what, counts[0], counts[1], counts[2], counts[3], counts[4], live[0], live[1], live[2],
           live[3], n, expected, one_less, vector_word[4*(SHIFT_CORE%8)+:4]);
  tb_check(vector_word[4*(SHIFT_CORE%8)+:4] == expected, $sformatf(
           "%s: verdict of core %0d is %b, the rule at n = %0d gives %b", what, SHIFT_CORE,
           vector_word[4*(SHIFT_CORE%8)+:4], n, expected));
  if (n == 8) at_eight++;
  if (n == 8 && expected != one_less) telling++;
endtask

task automatic top_learn_shift_limit();
  int at_eight;
  int telling;
  int pulses;

  wait_init();
  max_cycles = 3_000_000;
  for (int i = 0; i < 4; i++)
    tb_check(policy_is_sample(llc_line(policy_sample_sets[i], 1, SHIFT_REGION)),
             "the shift test needs the sample sets");
  u_mem.mem_set_read_latency(8, 24);
  policy_reference_on();
  at_eight = 0;
  telling = 0;
  pulses = verdict_log.size();

  // Dynamic mode, E(4) = 0 in both rounds. The second round brings class 1
  // above 128 evictions against one hit.
  policy_reg_check(NB_LEARN_CTRL, "dynamic mode at reset");
  shift_round(27, 99, 0, 1'b0, 0, "dynamic round 1", at_eight, telling);
  shift_round(7, 119, 0, 1'b0, 0, "dynamic round 2", at_eight, telling);

  // Static mode with STATIC_N written above its range
  policy_reg_write(NB_LEARN_CTRL, 32'h0000_00C1);
  policy_reg_check(NB_LEARN_CTRL, "STATIC_N written as 12");
  shift_round(26, 99, 1, 1'b1, 8, "static round, STATIC_N clamped", at_eight, telling);

  // The reference model has no flush, so the kept C4 lines leave first
  foreach (shift_held[i]) begin
    l2_evict(SHIFT_CORE, shift_held[i]);
    policy_settle();
  end
  policy_check_all_registers("end of the shift test");
  u_l2.u_ref.ref_compare_all();
  $display("shift limit: %0d verdicts at n = 8, %0d of them differ from n = 7, largest S %0d",
           at_eight, telling, shift_largest_sum);
  tb_check(verdict_log.size() - pulses == 3, $sformatf("%0d verdict pulses, expected 3",
                                                      verdict_log.size() - pulses));
  tb_check(at_eight == 3, $sformatf("%0d of 3 verdicts computed at n = 8", at_eight));
  tb_check(telling >= 2, $sformatf("%0d verdicts at n = 8 that n = 7 would change, expected 2",
                                   telling));
endtask

`NB_TOP_TEST(top_learn_shift_limit)
