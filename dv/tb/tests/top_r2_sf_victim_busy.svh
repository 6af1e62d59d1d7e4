// A read whose SF entry fills the last way of its SF set waits for memory
// while another read of the same SF set needs a victim: the waiting read's
// way must not be taken, so its core stays tracked and is invalidated by a
// later store.

task automatic top_r2_sf_victim_busy();
  nb_addr_t waiting_line;
  nb_addr_t other_line;
  nb_addr_t held[$];
  logic [63:0] value;
  logic [63:0] stored;
  logic poison;
  longint start;
  int request;
  int answer;
  int late_request;
  int sf_set;

  wait_init();
  sf_set = 77;
  for (int tag = 1; tag < NB_SF_WAYS; tag++) held.push_back(sf_line(sf_set, tag));
  waiting_line = sf_line(sf_set, 0);
  other_line   = sf_line(sf_set, NB_SF_WAYS);

  // Eleven lines held by eleven cores fill all but one way of the set
  foreach (held[i]) l2_load(i + 1, held[i], value, poison);
  wait_quiet();

  // Core 0's fill is slow. Core 12's read of a thirteenth line comes while
  // it waits and must victimize one of the eleven.
  u_mem.mem_set_line_latency(line_of(waiting_line), 400);
  start = cycle;
  fork
    load_expect(0, waiting_line, memory_word(waiting_line), "slow fill");
    begin
      while (find_req(0, line_of(waiting_line), start) < 0) @(posedge clk);
      wait_cycles(30);
      load_expect(12, other_line, memory_word(other_line), "read needing an SF victim");
    end
  join
  request = find_req(0, line_of(waiting_line), start);
  answer = find_dat(0, req_log[request].msg.txn, longint'(req_log[request].cycle));
  late_request = find_req(12, line_of(other_line), start);
  tb_check(late_request >= 0 && req_log[late_request].cycle < dat_log[answer].cycle,
           "window not reached: the second read came after the slow fill");
  tb_check(count_snoops(0, line_of(waiting_line), start, longint'(dat_log[answer].cycle) + 1) == 0,
           "the SF entry of a read waiting for memory was back-invalidated");
  tb_check(snoop_targets(line_of(other_line), start, cycle) == '0,
           "a read with no holder sent a snoop");

  // A victim was taken among the eleven: exactly one back-invalidation
  begin
    int invalidations;
    invalidations = 0;
    foreach (held[i]) invalidations += count_snoops(i + 1, line_of(held[i]), start, cycle);
    tb_check(invalidations == 1, $sformatf("%0d back-invalidations, expected 1", invalidations));
  end

  // Core 0 must still be tracked: a store elsewhere invalidates it
  wait_quiet();
  start  = cycle;
  stored = store_value(13, 1, waiting_line);
  l2_store(13, waiting_line, stored);
  tb_check(count_snoops(0, line_of(waiting_line), start, cycle) == 1,
           "store did not invalidate core 0's copy");
  load_expect(0, waiting_line, stored, "core 0 after the store");
  u_mem.mem_clear_line_latency();
endtask

`NB_TOP_TEST(top_r2_sf_victim_busy)
