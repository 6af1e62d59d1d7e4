// Dead flags that eviction rule 7 keeps an L2 from sending: a dead clean
// WriteBack in an ordinary set (dropped on a miss, RRPV 3 on a hit), and dead
// EvictNotices and WriteBacks in a sample set, where the flag is ignored and
// the baseline runs. Cores 2 and 4 are told to break the rule, and every
// message is followed by the reference model one request at a time.

localparam int DEAD_REGION = 26;

int dead_plain_set;
int dead_sample_set;

// Evicts a line and checks the message that went out
task automatic dead_evict(input int core, input nb_addr_t address, input nb_wb_op_e op,
                          input bit dirty, input string what);
  longint start;
  int index;
  start = cycle;
  l2_evict(core, address);
  policy_settle();
  index = find_wb(core, line_of(address), start);
  tb_check(index >= 0 && wb_log[index].msg.op == op && wb_log[index].msg.dead &&
           wb_log[index].msg.dirty == dirty, $sformatf(
           "%s: core %0d did not send the dead %s (dirty %0d) the test asked for", what, core,
           op.name(), dirty));
  policy_compare_sets('{dead_plain_set, dead_sample_set});
  policy_check_core_counters(core, what);
endtask

// Core first reads the line, then core second shares it and evicts it live,
// which leaves a clean C1 copy in the LLC and the first core in S
task automatic dead_shared_copy(input int first, input int second, input nb_addr_t address);
  logic [63:0] value;
  logic poison;
  l2_load(first, address, value, poison);
  policy_settle();
  l2_load(second, address, value, poison);
  policy_settle();
  l2_evict(second, address);
  policy_settle();
  tb_check(llc_way_of(address) >= 0, $sformatf("%h not allocated by a clean live WriteBack",
                                              address));
endtask

task automatic top_policy_dead_messages();
  nb_addr_t address;
  nb_llc_entry_t entry;
  logic [63:0] value;
  logic poison;
  logic [31:0] hints_before;
  logic [31:0] hints_after;
  logic [31:0] bypasses_before;
  logic [31:0] bypasses_after;
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  int way;
  int mark;
  int plain_clean_writebacks;
  int sample_notices;
  int sample_writebacks;

  wait_init();
  dead_plain_set = policy_plain_sets[1];
  dead_sample_set = policy_sample_sets[1];
  tb_check(!policy_is_sample(llc_line(dead_plain_set, 0, DEAD_REGION)) &&
           policy_is_sample(llc_line(dead_sample_set, 0, DEAD_REGION)), "wrong choice of sets");
  u_mem.mem_set_read_latency(8, 24);
  policy_reference_on();
  mark = mem_aw_log.size();

  // Core 2 takes C1 as dead and sends its clean dead lines as WriteBacks
  u_l2.l2_set_verdict((NB_VERDICT_W'(1) << (4 * 2 + 1)) | (NB_VERDICT_W'(1) << (4 * 4 + 1)) |
                      (NB_VERDICT_W'(1) << (4 * 4 + 2)));
  u_l2.l2_set_rule_breaks(2, 1'b0, 1'b1);

  // Ordinary set, miss: the line is dropped
  address = llc_line(dead_plain_set, 1, DEAD_REGION);
  l2_load(2, address, value, poison);
  policy_settle();
  reg_read(NB_CLASS_STATS + 12'h18, bypasses_before);
  reg_read(NB_CLASS_STATS + 12'h1C, hints_before);
  dead_evict(2, address, NB_WB_WRITE_BACK, 1'b0, "dead clean WriteBack, miss");
  tb_check(llc_way_of(address) < 0, "a dead clean WriteBack that missed was allocated");
  tb_check(sf_way_of(address) < 0, "the SF entry of the last holder was not freed");
  reg_read(NB_CLASS_STATS + 12'h18, bypasses_after);
  reg_read(NB_CLASS_STATS + 12'h1C, hints_after);
  tb_check(bypasses_after == bypasses_before + 1 && hints_after == hints_before + 1, $sformatf(
           "dead clean WriteBack miss: NB_CLASS_BYPASSES(1) %0d to %0d, NB_CLASS_DEAD_HINTS(1) %0d to %0d",
           bypasses_before, bypasses_after, hints_before, hints_after));

  // Ordinary set, hit: stays clean and class C1, RRPV 3
  address = llc_line(dead_plain_set, 2, DEAD_REGION);
  dead_shared_copy(2, 3, address);
  way = llc_way_of(address);
  reg_read(NB_CLASS_STATS + 12'h18, bypasses_before);
  dead_evict(2, address, NB_WB_WRITE_BACK, 1'b0, "dead clean WriteBack, hit");
  tb_check(llc_entry_of(address, entry, way) && entry.rrpv == 2'd3 && !entry.dirty &&
           entry.cls == NB_CLASS_C1, $sformatf(
           "dead clean WriteBack hit left way %0d RRPV %0d dirty %0d class %0d", way, entry.rrpv,
           entry.dirty, entry.cls));
  reg_read(NB_CLASS_STATS + 12'h18, bypasses_after);
  tb_check(bypasses_after == bypasses_before, "a dead clean WriteBack hit counted as a bypass");

  // Core 4 takes C1 and C2 as dead in the sample sets too
  u_l2.l2_set_rule_breaks(4, 1'b1, 1'b0);
  reg_read(NB_CLASS_STATS + 12'h1C, hints_before);
  reg_read(NB_LEARN_COUNTERS + 12'(16 * 4 + 4), counts_before);

  // Sample set, dead EvictNotice that misses: nothing but the SF and learning
  address = llc_line(dead_sample_set, 1, DEAD_REGION);
  l2_load(4, address, value, poison);
  policy_settle();
  dead_evict(4, address, NB_WB_EVICT_NOTICE, 1'b0, "dead EvictNotice in a sample set, miss");
  tb_check(llc_way_of(address) < 0, "a dead EvictNotice allocated");

  // Sample set, dead EvictNotice that hits: the RRPV stays at 2
  address = llc_line(dead_sample_set, 2, DEAD_REGION);
  dead_shared_copy(4, 5, address);
  dead_evict(4, address, NB_WB_EVICT_NOTICE, 1'b0, "dead EvictNotice in a sample set, hit");
  tb_check(llc_entry_of(address, entry, way) && entry.rrpv == 2'd2, $sformatf(
           "a dead EvictNotice in a sample set left RRPV %0d, expected 2", entry.rrpv));

  // Sample set, dead dirty WriteBack: allocated as live, RRPV 2
  address = llc_line(dead_sample_set, 3, DEAD_REGION);
  l2_store(4, address, store_value(4, 1, address));
  policy_settle();
  dead_evict(4, address, NB_WB_WRITE_BACK, 1'b1, "dead dirty WriteBack in a sample set");
  tb_check(llc_entry_of(address, entry, way) && entry.rrpv == 2'd2 && entry.dirty &&
           entry.cls == NB_CLASS_C2, $sformatf(
           "dead dirty WriteBack in a sample set: RRPV %0d dirty %0d class %0d, expected 2, 1, C2",
           entry.rrpv, entry.dirty, entry.cls));

  // Sample set, dead clean WriteBack: allocated as live, not dropped
  u_l2.l2_set_rule_breaks(4, 1'b1, 1'b1);
  address = llc_line(dead_sample_set, 4, DEAD_REGION);
  l2_load(4, address, value, poison);
  policy_settle();
  dead_evict(4, address, NB_WB_WRITE_BACK, 1'b0, "dead clean WriteBack in a sample set");
  tb_check(llc_entry_of(address, entry, way) && entry.rrpv == 2'd2 && !entry.dirty &&
           entry.cls == NB_CLASS_C1, $sformatf(
           "dead clean WriteBack in a sample set: RRPV %0d dirty %0d class %0d, expected 2, 0, C1",
           entry.rrpv, entry.dirty, entry.cls));

  // Sample sets count no dead hints, and each message counted one eviction
  reg_read(NB_CLASS_STATS + 12'h1C, hints_after);
  tb_check(hints_after == hints_before, "a dead message in a sample set counted as a dead hint");
  reg_read(NB_LEARN_COUNTERS + 12'(16 * 4 + 4), counts_after);
  tb_check(counts_after[15:8] == counts_before[15:8] + 8'd3 &&
           counts_after[23:16] == counts_before[23:16] + 8'd1, $sformatf(
           "core 4's E counters went from %h to %h, expected three class 1 and one class 2",
           counts_before, counts_after));
  tb_check(mem_aw_log.size() == mark, "a dead message wrote memory");

  // Count what went out
  plain_clean_writebacks = 0;
  sample_notices = 0;
  sample_writebacks = 0;
  foreach (wb_log[i]) begin
    if (!wb_log[i].msg.last || !wb_log[i].msg.dead) continue;
    if (policy_is_sample({wb_log[i].msg.line, 6'd0})) begin
      if (wb_log[i].msg.op == NB_WB_EVICT_NOTICE) sample_notices++;
      else sample_writebacks++;
    end else if (wb_log[i].msg.op == NB_WB_WRITE_BACK && !wb_log[i].msg.dirty) begin
      plain_clean_writebacks++;
    end
  end
  $display("dead messages: %0d clean WriteBacks in ordinary sets, %0d notices and %0d WriteBacks in sample sets, %0d rule breaks seen",
           plain_clean_writebacks, sample_notices, sample_writebacks, u_l2.wb_rule_breaks);
  policy_check_all_registers("after the dead messages");
  u_l2.u_ref.ref_compare_all();
  tb_check(plain_clean_writebacks == 2, "the two dead clean WriteBacks were not both sent");
  tb_check(sample_notices == 2 && sample_writebacks == 2,
           "the four dead messages in the sample set were not all sent");
  tb_check(u_l2.wb_rule_breaks == 7, $sformatf("the cluster saw %0d rule breaks, expected 7",
                                               u_l2.wb_rule_breaks));

  // Rule 7 again for the final flush
  u_l2.l2_set_rule_breaks(2, 1'b0, 1'b0);
  u_l2.l2_set_rule_breaks(4, 1'b0, 1'b0);
  u_l2.l2_set_verdict('0);
endtask

`NB_TOP_TEST(top_policy_dead_messages)
