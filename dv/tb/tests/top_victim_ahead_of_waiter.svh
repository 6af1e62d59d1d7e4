// Back-invalidation form. Line B has a live ReadUnique and three reads
// queued behind it, and every other way of B's SF set has a slow live
// ReadUnique, so a read of A waits for a free way. With CompAck held, B's
// ReadUnique cannot retire. An unrelated write-back then passes and retires,
// which makes the read of A retry, and CompAck is let go a swept number of
// cycles from that write-back, so that in some round the read of A takes B's
// way just as B's first waiter wakes. The back-invalidation of B must then be
// inserted ahead of the waiter, which reads the newest B. Each round uses a
// new SF set.
//
// The sweep starts at the offset that meets the window today and goes out
// SPAN cycles either way, and it stops at the first round that counts an
// insertion.

task automatic top_victim_ahead_of_waiter();
  int region;
  int centre;
  int span;
  int rounds;
  int insertions;

  wait_init();
  region = 20;
  centre = 13;
  void'($value$plusargs("centre=%d", centre));
  span = 12;
  void'($value$plusargs("span=%d", span));
  rounds = 0;
  u_mem.mem_set_read_latency(6, 10);
  insertions = 0;

  for (int round = 0; round <= 2 * span && insertions == 0; round++) begin
    nb_addr_t held[$];
    nb_addr_t line_a;
    nb_addr_t line_b;
    nb_addr_t line_z;
    logic [63:0] value;
    logic [63:0] newest;
    logic poison;
    longint start;
    longint trigger;
    int set;
    int offset;
    int lag;
    exchange_t unique_read;

    rounds++;
    set = 120 + round;
    offset = centre + sweep_offset(round);
    for (int index = 0; index < NB_SF_WAYS; index++) held.push_back(sf_line(set, index + 1, region));
    line_b = held[0];
    line_a = sf_line(set, 60, region);
    line_z = llc_line(200, round + 1, region + 1);

    // Owners in M, core 15 holds an unrelated line Z
    l2_load(15, line_z, value, poison);
    l2_store(6, line_b, store_value(6, round + 1, line_b));
    for (int index = 1; index < NB_SF_WAYS; index++)
      l2_store(1 + index % 5, held[index], store_value(1 + index % 5, round + 1, held[index]));
    wait_quiet();
    for (int core = 1; core <= 5; core++) l2_set_snoop_delay(core, 700, 700);

    // Live ReadUniques everywhere. The order of different cores at the
    // pipeline is free, so the waiters go only once every ReadUnique has
    // sent its snoop.
    start = cycle;
    newest = store_value(11, round + 1, line_b);
    hold_channel(CH_ACK, 1'b1);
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
    for (int waited = 0; snoop_targets(line_of(line_b), start, cycle) != 16'h0040; waited++) begin
      @(posedge clk);
      if (waited > 2000) tb_fail("core 11's ReadUnique never snooped B's owner");
    end
    for (int index = 1; index < NB_SF_WAYS; index++) begin
      for (int waited = 0; count_snoops(1 + index % 5, line_of(held[index]), start, cycle) == 0;
           waited++) begin
        @(posedge clk);
        if (waited > 2000)
          tb_fail($sformatf("the ReadUnique of %h never snooped its owner", held[index]));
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

    // B's ReadUnique has its data and waits for CompAck
    unique_read = last_exchange(11, line_b, start);
    for (int waited = 0; unique_read.dat < 0; waited++) begin
      @(posedge clk);
      unique_read = last_exchange(11, line_b, start);
      if (waited > 2000) tb_fail("core 11's ReadUnique of B got no data");
    end
    wait_cycles(20);

    // An unrelated retirement makes A retry, and CompAck is let go offset
    // cycles after the eviction of Z is posted (before it when negative)
    trigger = cycle;
    fork
      begin
        if (offset < 0) wait_cycles(-offset);
        l2_evict(15, line_z);
      end
      begin
        if (offset > 0) wait_cycles(offset);
        hold_channel(CH_ACK, 1'b0);
      end
    join
    for (int waited = 0; coh_find(EV_PASS, line_of(line_z), trigger) < 0; waited++) begin
      @(posedge clk);
      if (waited > 500) tb_fail("the WriteBack of Z never passed");
    end
    lag = int'(coh_log[coh_find(EV_PASS, line_of(line_z), trigger)].cycle - trigger);
    wait fork;
    wait_quiet();
    for (int core = 1; core <= 6; core++) l2_set_snoop_delay(core, 0, 0);

    insertions += coh_count_line(EV_INSERT_AHEAD, line_of(line_b), start);
    $display("round %0d: offset %0d, Z passed at %0d, back-invalidations of B %0d, inserted ahead of a waiter %0d",
             round, offset, lag, coh_count_line(EV_BACK_INVAL, line_of(line_b), start),
             coh_count_line(EV_INSERT_AHEAD, line_of(line_b), start));
    l2_flush_all();
    wait_quiet();
  end

  coh_print_counts("top_victim_ahead_of_waiter");
  $display("rounds run: %0d", rounds);
  tb_check(insertions > 0, $sformatf(
           "no back-invalidation of B was inserted ahead of a woken waiter at offsets %0d to %0d",
           centre - span, centre + span));
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_victim_ahead_of_waiter)
