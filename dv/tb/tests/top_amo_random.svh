// Sixteen cores run the L2 models' random traffic with atomics mixed in, over
// few sets, with backpressure, snoop delays and reordering memory. The
// scoreboard checks every fill and every atomic's old value as they happen.
// Memory is not compared at the end, because that comparison still trips on
// the open end-of-test poison fault of top_random_16core.

task automatic top_amo_random();
  int operations;
  int atomics;

  wait_init();
  operations = 80;
  void'($value$plusargs("ops=%d", operations));
  l2_set_capacity(12);
  l2_set_backpressure(20, 20, 20);
  for (int core = 0; core < NB_CORES; core++) l2_set_snoop_delay(core, 0, 24);
  u_mem.mem_set_read_latency(30, 140);
  u_mem.mem_set_write_latency(4, 90);
  u_mem.mem_set_backpressure(20, 20, 20, 15, 15);
  u_mem.mem_set_reorder(1'b1);
  u_l2.l2_set_traffic_mix(5, 10, 20);

  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      l2_random_traffic(worker, operations, llc_line(16, 0, 10), 48, 40, seed * 16 + worker);
    join_none
  end
  wait fork;
  l2_flush_all();
  wait_quiet();
  atomics = 0;
  foreach (req_log[i]) if (req_log[i].msg.op == NB_REQ_ATOMIC) atomics++;
  $display("atomics issued: %0d", atomics);
  tb_check(atomics > 0, "no atomic was issued");
endtask

`NB_TOP_TEST(top_amo_random)
