// Back-invalidation form. Line B has a live ReadUnique and three reads
// queued behind it, and every other way of B's SF set has a slow live
// ReadUnique. A read of A waits for a free way. When B's ReadUnique retires,
// B's first waiter wakes and the read of A retries in the same moment. If A
// wins, the back-invalidation of B must be inserted ahead of the woken
// waiter, which then reads the newest B. Each round uses a new SF set.

task automatic top_victim_ahead_of_waiter();
  int region;
  int rounds;
  int insertions;

  wait_init();
  region = 20;
  rounds = 6;
  void'($value$plusargs("rounds=%d", rounds));
  u_mem.mem_set_read_latency(6, 10);
  insertions = 0;

  for (int round = 0; round < rounds; round++) begin
    nb_addr_t held[$];
    nb_addr_t line_a;
    nb_addr_t line_b;
    logic [63:0] value;
    logic [63:0] newest;
    logic poison;
    longint start;
    int set;

    set = 120 + round;
    for (int index = 0; index < NB_SF_WAYS; index++) held.push_back(sf_line(set, index + 1, region));
    line_b = held[0];
    line_a = sf_line(set, 60, region);

    // Owners in M. B's owner answers sooner than the others.
    l2_store(6, line_b, store_value(6, round + 1, line_b));
    for (int index = 1; index < NB_SF_WAYS; index++)
      l2_store(1 + index % 5, held[index], store_value(1 + index % 5, round + 1, held[index]));
    wait_quiet();
    for (int core = 1; core <= 5; core++) l2_set_snoop_delay(core, 500, 500);
    l2_set_snoop_delay(6, 60, 60);

    // Live ReadUniques everywhere, waiters behind B's
    start = cycle;
    newest = store_value(11, round + 1, line_b);
    fork
      l2_store(11, line_b, newest);
    join_none
    for (int index = 1; index < NB_SF_WAYS; index++) begin
      fork
        automatic int line_index = index;
        l2_store(7 + line_index % 4, held[line_index],
                 store_value(7 + line_index % 4, round + 1, held[line_index]));
      join_none
    end
    // The order of different cores at the pipeline is free, so the waiters
    // go only once every ReadUnique has sent its snoop
    for (int waited = 0; snoop_targets(line_of(line_b), start, cycle) != 16'h0040; waited++) begin
      @(posedge clk);
      if (waited > 2000) tb_fail("core 11's ReadUnique never snooped B's owner");
    end
    for (int index = 1; index < NB_SF_WAYS; index++) begin
      for (int waited = 0; count_snoops(1 + index % 5, line_of(held[index]), start, cycle) == 0;
           waited++) begin
        @(posedge clk);
        if (waited > 2000) tb_fail($sformatf("the ReadUnique of %h never snooped its owner", held[index]));
      end
    end
    for (int core = 12; core <= 14; core++) begin
      fork
        automatic int reader = core;
        load_expect(reader, line_b, newest, "waiter on B");
      join_none
    end
    wait_cycles(20);
    fork
      l2_load(0, line_a, value, poison);
    join_none
    wait fork;
    wait_quiet();
    for (int core = 1; core <= 6; core++) l2_set_snoop_delay(core, 0, 0);

    insertions += coh_count_line(EV_INSERT_AHEAD, line_of(line_b), start);
    $display("round %0d: retries %0d, back-invalidations of B %0d, inserted ahead of a waiter %0d",
             round, coh_total(EV_RETRY), coh_count_line(EV_BACK_INVAL, line_of(line_b), start),
             coh_count_line(EV_INSERT_AHEAD, line_of(line_b), start));
    l2_flush_all();
    wait_quiet();
  end

  coh_print_counts("top_victim_ahead_of_waiter");
  tb_check(insertions > 0, "no back-invalidation of B was ever inserted ahead of a woken waiter");
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_victim_ahead_of_waiter)
