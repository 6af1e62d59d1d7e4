// Two cores on one line: ReadUnique against ReadShared, two Upgrades, and an
// Upgrade against an invalidating ReadUnique in both orders, the order set by
// holding the SNP channel. Each outcome must be one that the specification
// allows for the order the slice chose.

function automatic nb_mesi_e holder_state(int core, nb_addr_t address);
  nb_mesi_e state;
  void'(u_l2.l2_holds(core, address, state));
  return state;
endfunction

// Both requests were in the slice at once: each taken before the other's answer
function automatic bit exchanges_overlap(exchange_t first, exchange_t second);
  longint first_answer;
  longint second_answer;
  if (first.req < 0 || second.req < 0) return 1'b0;
  first_answer = first.dat >= 0 ? longint'(dat_log[first.dat].cycle) :
      first.rsp >= 0 ? longint'(rsp_log[first.rsp].cycle) : cycle;
  second_answer = second.dat >= 0 ? longint'(dat_log[second.dat].cycle) :
      second.rsp >= 0 ? longint'(rsp_log[second.rsp].cycle) : cycle;
  return longint'(req_log[first.req].cycle) < second_answer &&
      longint'(req_log[second.req].cycle) < first_answer;
endfunction

// ReadUnique from core 2 and ReadShared from core 3 at once
task automatic race_unique_shared(input int round, inout int links);
  nb_addr_t line;
  exchange_t unique_read;
  exchange_t shared_read;
  logic [63:0] value;
  logic poison;
  longint start;

  line = sf_line(160 + round, 1, 26);
  start = cycle;
  fork
    l2_store(2, line, store_value(2, round + 1, line));
    l2_load(3, line, value, poison);
  join
  wait_quiet();
  unique_read = last_exchange(2, line, start);
  shared_read = last_exchange(3, line, start);
  tb_check(unique_read.dat >= 0 && shared_read.dat >= 0, "a read of the race got no data");
  links += coh_count_line(EV_LINK, line_of(line), start);
  if (dat_log[shared_read.dat].msg.state == NB_MESI_S) begin
    // ReadUnique first: the ReadShared then snoops core 2, and both keep S
    tb_check(count_snoops(2, line_of(line), start, cycle) == 1,
             "ReadShared granted S without snooping the ReadUnique's core");
    tb_check(holder_state(2, line) == NB_MESI_S && holder_state(3, line) == NB_MESI_S,
             "after ReadUnique then ReadShared both cores must hold S");
  end else begin
    // ReadShared first: core 3 got E and the ReadUnique invalidated it
    tb_check(dat_log[shared_read.dat].msg.state == NB_MESI_E, "ReadShared granted neither S nor E");
    tb_check(count_snoops(3, line_of(line), start, cycle) == 1,
             "the ReadUnique did not invalidate core 3");
    tb_check(holder_state(2, line) == NB_MESI_M && holder_state(3, line) == NB_MESI_I,
             "after ReadShared then ReadUnique core 2 must hold M alone");
  end
endtask

// Cores 4 and 5 hold S and both store
task automatic race_two_upgrades(input int round, inout int overlapped);
  nb_addr_t line;
  exchange_t first;
  exchange_t second;
  logic [63:0] value;
  logic poison;
  longint start;

  line = sf_line(170 + round, 1, 26);
  l2_load(4, line, value, poison);
  l2_load(5, line, value, poison);
  start = cycle;
  fork
    l2_store(4, line, store_value(4, round + 1, line));
    l2_store(5, line + 8, store_value(5, round + 1, line + 8));
  join
  wait_quiet();
  first = last_exchange(4, line, start);
  second = last_exchange(5, line, start);
  tb_check(first.req >= 0 && second.req >= 0 && first.msg.op == NB_REQ_UPGRADE &&
           second.msg.op == NB_REQ_UPGRADE, "both cores must have sent an Upgrade");
  tb_check((first.rsp >= 0) != (second.rsp >= 0) && (first.dat >= 0) != (second.dat >= 0),
           "exactly one Upgrade must get UpgradeGrant and the other DAT");
  if (first.dat >= 0) tb_check(dat_log[first.dat].msg.state inside {NB_MESI_E, NB_MESI_M},
                               "the losing Upgrade was granted S");
  if (second.dat >= 0) tb_check(dat_log[second.dat].msg.state inside {NB_MESI_E, NB_MESI_M},
                                "the losing Upgrade was granted S");
  if (exchanges_overlap(first, second)) overlapped++;
  load_expect(9, line, store_value(4, round + 1, line), "read after two Upgrades");
  load_expect(9, line + 8, store_value(5, round + 1, line + 8), "read after two Upgrades");
endtask

// Core 6 (and core 7) hold S, core 6 stores (Upgrade) and core 8 stores
// (ReadUnique). With invalidation_first the ReadUnique passes first and its
// SnpInvalidate reaches core 6 only after the Upgrade is in the slice.
task automatic race_upgrade_unique(input int round, input bit invalidation_first,
                                   inout int overlapped);
  nb_addr_t line;
  exchange_t upgrade;
  exchange_t unique_read;
  logic [63:0] value;
  logic poison;
  longint start;

  line = sf_line(180 + round, 1, 26);
  l2_load(6, line, value, poison);
  l2_load(7, line, value, poison);
  start = cycle;
  hold_channel(CH_SNP, 1'b1);
  if (invalidation_first) begin
    fork
      l2_store(8, line + 16, store_value(8, round + 1, line + 16));
    join_none
    while (find_req(8, line_of(line), start) < 0) @(posedge clk);
    wait_cycles(20);
    fork
      l2_store(6, line, store_value(6, round + 1, line));
    join_none
    while (find_req(6, line_of(line), start) < 0) @(posedge clk);
  end else begin
    fork
      l2_store(6, line, store_value(6, round + 1, line));
    join_none
    while (find_req(6, line_of(line), start) < 0) @(posedge clk);
    wait_cycles(20);
    fork
      l2_store(8, line + 16, store_value(8, round + 1, line + 16));
    join_none
    while (find_req(8, line_of(line), start) < 0) @(posedge clk);
  end
  wait_cycles(20);
  hold_channel(CH_SNP, 1'b0);
  wait fork;
  wait_quiet();

  upgrade = last_exchange(6, line, start);
  unique_read = last_exchange(8, line, start);
  tb_check(upgrade.msg.op == NB_REQ_UPGRADE, "core 6 did not send an Upgrade");
  tb_check(unique_read.msg.op == NB_REQ_READ_UNIQUE, "core 8 did not send a ReadUnique");
  tb_check(unique_read.dat >= 0, "the ReadUnique got no data");
  if (exchanges_overlap(upgrade, unique_read)) overlapped++;
  if (invalidation_first) begin
    // Core 6 answers without data, and its Upgrade is served as a ReadUnique
    tb_check(upgrade.dat >= 0 && upgrade.rsp < 0,
             "the invalidated core's Upgrade was not answered with DAT");
    tb_check(dat_log[upgrade.dat].msg.state inside {NB_MESI_E, NB_MESI_M},
             "the invalidated core's Upgrade was granted S");
    foreach (snprsp_log[i])
    if (longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd6)
      tb_check(!snprsp_log[i].msg.has_data, "core 6 answered the invalidation with data");
    load_expect(10, line + 16, store_value(8, round + 1, line + 16),
                "the Upgrade served as ReadUnique carries core 8's write");
  end else begin
    // The Upgrade is granted, and the ReadUnique then takes core 6's data
    tb_check(upgrade.rsp >= 0 && rsp_log[upgrade.rsp].msg.op == NB_RSP_UPGRADE_GRANT,
             "the first Upgrade was not granted");
    tb_check(dat_log[unique_read.dat].msg.state == NB_MESI_M,
             "the ReadUnique after a granted Upgrade must get M");
    tb_check(count_snoops(6, line_of(line), start, cycle) == 1,
             "the ReadUnique did not snoop the upgraded core");
  end
  load_expect(10, line, store_value(6, round + 1, line), "core 6's write after the race");
endtask

task automatic top_two_core_races();
  int links;
  int upgrade_pairs;
  int upgrade_unique[2];
  wait_init();
  u_mem.mem_set_read_latency(6, 40);
  links = 0;
  upgrade_pairs = 0;
  upgrade_unique = '{0, 0};
  for (int round = 0; round < 8; round++) race_unique_shared(round, links);
  for (int round = 0; round < 4; round++) race_two_upgrades(round, upgrade_pairs);
  for (int round = 0; round < 3; round++) begin
    race_upgrade_unique(2 * round, 1'b1, upgrade_unique[0]);
    race_upgrade_unique(2 * round + 1, 1'b0, upgrade_unique[1]);
  end
  coh_print_counts("top_two_core_races");
  $display("ReadUnique/ReadShared rounds that linked: %0d, Upgrade pairs in the slice together: %0d",
           links, upgrade_pairs);
  $display("Upgrade and ReadUnique in the slice together: %0d with the ReadUnique first, %0d with the Upgrade first",
           upgrade_unique[0], upgrade_unique[1]);
  tb_check(links > 0, "window not reached: no ReadUnique/ReadShared round ever met in the slice");
  tb_check(upgrade_pairs > 0, "window not reached: no two Upgrades were in the slice together");
  tb_check(upgrade_unique[0] > 0,
           "window not reached: no Upgrade was taken while the ReadUnique ahead of it was open");
  tb_check(upgrade_unique[1] > 0,
           "window not reached: no ReadUnique was taken while the Upgrade ahead of it was open");
  l2_flush_all();
  wait_quiet();
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_two_core_races)
