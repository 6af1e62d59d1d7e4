// Hot mode of the random test. Sixteen cores load and store 96 lines that
// share two LLC sets and four SF sets, then 40 lines of one LLC set and one SF
// set, with small L2s, so back-invalidations, busy victims, squashes, chains
// and forwards happen all the time. Half the
// cores see their C1 and C2 classes dead, so dirty lines also drain to memory
// from write-back buffers that later reads forward from. Every channel has
// backpressure and memory answers late and out of order.

// Word-owner traffic, then final reads twice with a flush after each, so the
// LLC copies are read too, and memory compared with the scoreboard
task automatic hot_phase(input int operations, input int stream);
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      owner_traffic(worker, operations, 45, stream + worker);
    join_none
  end
  wait fork;
  $display("word-owner traffic: %0d loads, %0d stores", owner_loads, owner_stores);
  coh_print_counts("top_random_hot traffic");
  owner_final_reads();
  l2_flush_all();
  wait_quiet();
  owner_final_reads();
  l2_flush_all();
  wait_quiet();
  u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
  scoreboard_memory_check();
endtask

task automatic top_random_hot();
  int sets[$];
  int operations;
  logic [NB_VERDICT_W-1:0] verdict;

  wait_init();
  operations = 250;
  void'($value$plusargs("ops=%d", operations));
  sets = '{40, 41};
  foreach (sets[i])
  tb_check(!sample_set(llc_line(sets[i], 0, 30)), "hot sets must not be sample sets");
  owner_setup(sets, 48, 30);
  l2_set_capacity(6);
  l2_set_backpressure(25, 25, 25);
  for (int core = 0; core < NB_CORES; core++) l2_set_snoop_delay(core, 0, 30);
  u_mem.mem_set_read_latency(20, 200);
  u_mem.mem_set_write_latency(4, 120);
  u_mem.mem_set_backpressure(25, 25, 25, 20, 20);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_set_interleave(1'b1);
  verdict = '0;
  for (int core = 0; core < NB_CORES; core += 2) verdict[4*core+:4] = 4'b0110;
  force_verdict(verdict);
  coh_keep_log = 1'b0;
  coh_clear();

  hot_phase(operations, 900);

  // Every line in one LLC set and one SF set, with memory slower still, so
  // that all twelve SF ways are often taken by live reads
  sets = '{44};
  tb_check(!sample_set(llc_line(sets[0], 0, 31)), "hot sets must not be sample sets");
  owner_setup(sets, 40, 31, 2);
  u_mem.mem_set_read_latency(100, 400);
  u_mem.mem_set_backpressure(25, 25, 25, 20, 20);
  hot_phase(operations / 2, 950);
  release_verdict();
  coh_print_counts("top_random_hot");
  tb_check(coh_total(EV_BACK_INVAL) > 0, "no back-invalidation in the hot run");
  tb_check(coh_total(EV_VICTIM) > 0, "no dirty LLC victim in the hot run");
  tb_check(coh_total(EV_RETRY) > 0, "no busy-way retry in the hot run");
  tb_check(coh_total(EV_SQUASH) > 0, "no squash in the hot run");
  tb_check(coh_total(EV_LINK) > 0, "no chain link in the hot run");
  tb_check(coh_total(EV_FWD_USED) > 0, "no forward from a write-back buffer in the hot run");
  coh_keep_log = 1'b1;
endtask

`NB_TOP_TEST(top_random_hot)
