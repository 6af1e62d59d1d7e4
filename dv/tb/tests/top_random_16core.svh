// Sixteen cores load and store at random over a few sets, more lines than
// the SF and LLC ways hold, with backpressure on every channel and random
// memory latency and order. Then the L2 models' own random traffic runs in
// another region. Every word is read back as its last value, and memory with
// the dirty LLC copies laid over it must equal the scoreboard's record.

// Every line of a region is read once, spread over the cores
task automatic read_region_back(input nb_addr_t base, input int lines);
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int reader = core;
      for (int index = reader; index < lines; index += NB_CORES) begin
        logic [63:0] value;
        logic poison;
        l2_load(reader, base + nb_addr_t'(64 * index), value, poison);
      end
    join_none
  end
  wait fork;
endtask

task automatic top_random_16core();
  int sets[$];
  int operations;

  wait_init();
  operations = 60;
  void'($value$plusargs("ops=%d", operations));
  sets = '{8, 9, 10, 11, 200, 201};
  owner_setup(sets, 40, 8);
  l2_set_capacity(12);
  l2_set_backpressure(20, 20, 20);
  for (int core = 0; core < NB_CORES; core++) l2_set_snoop_delay(core, 0, 24);
  u_mem.mem_set_read_latency(30, 140);
  u_mem.mem_set_write_latency(4, 90);
  u_mem.mem_set_backpressure(20, 20, 20, 15, 15);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_set_interleave(1'b1);

  // Word-owner traffic, checked here
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      owner_traffic(worker, operations, 40, 100 + worker);
    join_none
  end
  wait fork;
  $display("word-owner traffic: %0d loads, %0d stores", owner_loads, owner_stores);

  // The L2 models' own random traffic, checked by their scoreboard
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      l2_random_traffic(worker, operations / 2, llc_line(8, 0, 9), 96, 40, seed * 16 + worker);
    join_none
  end
  wait fork;

  // Final reads, flush and comparison
  owner_final_reads();
  l2_flush_all();
  wait_quiet();

  // Again from the LLC, where the flushed lines now sit. The L2 models'
  // region is read back too, so the scoreboard sees every dirty LLC copy
  // through the ports before it reads the arrays.
  owner_final_reads();
  l2_flush_all();
  wait_quiet();
  read_region_back(llc_line(8, 0, 9), 96);
  l2_flush_all();
  wait_quiet();
  u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
  // Memory is compared with every dirty LLC copy laid over it, read through
  // the backdoor, because the full flush is not built yet
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_random_16core)
