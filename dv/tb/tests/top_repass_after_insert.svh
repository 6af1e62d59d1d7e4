// A dead dirty WriteBack of B drains to memory with W held. Core 1 reads B
// from that buffer and evicts it again with an EvictNotice, which waits in
// B's chain. Core 14's read of A then takes B's SF way while the W release is
// swept against it, so that in some round the buffer retires, and wakes the
// notice, just as the back-invalidation of B is inserted. The notice must not
// pass before the back-invalidation has its answer.
//
// The window is a cycle or two wide: A must reach P3 after the buffer frees
// B's way and before the woken notice empties B's entry. The sweep starts at
// the alignment that meets it today and goes out to SPAN cycles either way,
// and it stops at the first round that counts both events.

task automatic top_repass_after_insert();
  int set;
  int region;
  int next_tag;
  int span;
  int rounds;
  int races;
  int held;
  int insertions;
  int rounds_hit;

  wait_init();
  set = 70;
  region = 14;
  span = 16;
  void'($value$plusargs("span=%d", span));
  rounds = 0;
  tb_check(!sample_set(llc_line(set, 0, region)), "test set must not be a sample set");
  u_mem.mem_set_read_latency(6, 10);

  // A full LLC set sends every dead dirty WriteBack of the set to memory
  fill_llc_set(set, region, 15, 101);
  force_verdict(all_dead());
  next_tag = 1;
  races = 0;
  held = 0;
  insertions = 0;
  rounds_hit = 0;

  for (int round = 0; round <= 2 * span && (races == 0 || insertions == 0); round++) begin
    nb_addr_t line_b;
    nb_addr_t line_a;
    nb_addr_t fillers[$];
    logic [63:0] stored;
    logic [63:0] value;
    logic poison;
    longint start;
    longint race_start;
    int link;
    int notice;
    int back_inval;
    int answer;
    int last_pass;
    bit forwarded;
    int offset;

    rounds++;
    line_b = llc_line(set, 2 * round + 2, region);
    stored = store_value(0, round + 1, line_b);
    l2_store(0, line_b, stored);

    // The WriteBack's buffer cannot finish its W beats
    u_mem.mem_hold_w(1'b1);
    start = cycle;
    evict_wait(0, line_b);
    wait_event(EV_MEM_WRITE, line_b, start, 500, "memory write of the dead WriteBack");

    // Core 1 must get B from the buffer. If it does not, W is let go so the
    // test ends with a clear failure instead of a hang.
    forwarded = 1'b0;
    fork
      begin
        load_expect(1, line_b, stored, "read forwarded from the draining buffer");
        forwarded = 1'b1;
      end
      begin
        for (int waited = 0; waited < 400 && !forwarded; waited++) @(posedge clk);
        if (!forwarded) u_mem.mem_hold_w(1'b0);
      end
    join
    tb_check(u_mem.hold_w, "the read of B waited for the draining buffer instead of forwarding");
    begin
      exchange_t forwarded_read;
      forwarded_read = last_exchange(1, line_b, start);
      tb_check(forwarded_read.dat >= 0 && dat_log[forwarded_read.dat].msg.state != NB_MESI_M,
               "a read forwarded from a draining buffer was granted M");
    end

    // B's SF way becomes the set's only victim candidate
    sf_make_victim(line_b, region + 1, 16'hC003, next_tag, fillers);

    // The notice links behind the draining buffer
    l2_set_snoop_delay(1, 40, 40);
    race_start = cycle;
    l2_evict(1, line_b);
    wait_event(EV_LINK, line_b, race_start, 300, "EvictNotice linked behind the draining buffer");
    link = coh_find(EV_LINK, line_of(line_b), race_start);
    notice = coh_log[link].trk;
    tb_check(wb_log[find_wb(1, line_of(line_b), race_start)].msg.op == NB_WB_EVICT_NOTICE,
             "core 1 did not evict B with an EvictNotice");

    // The W release and the read of A, offset cycles apart. The read that
    // forwarded keeps B's SF way until the buffer retires, so A takes B's way
    // only in rounds where the release comes early enough.
    line_a = sf_line(sf_set_index(line_b), 1000 + round, region + 1);
    offset = sweep_offset(round);
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        u_mem.mem_hold_w(1'b0);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        l2_load(14, line_a, value, poison);
      end
    join
    wait_quiet();

    // Where B was back-invalidated, the notice passed only after the answer
    back_inval = coh_find(EV_BACK_INVAL, line_of(line_b), race_start);
    if (back_inval < 0) begin
      $display("round %0d: offset %0d, A did not take B's SF way", round, offset);
      l2_set_snoop_delay(1, 0, 0);
      l2_flush_all();
      wait_quiet();
      continue;
    end
    rounds_hit++;
    answer = coh_find_answer(coh_log[back_inval].trk, coh_log[back_inval].cycle);
    tb_check(answer >= 0, "the back-invalidation of B got no answer");
    last_pass = -1;
    foreach (coh_log[i])
    if (coh_log[i].kind == EV_PASS && coh_log[i].trk == notice && coh_log[i].cycle >= race_start)
      last_pass = i;
    tb_check(last_pass >= 0, "the EvictNotice never passed");
    if (coh_log[last_pass].cycle <= coh_log[answer].cycle)
      tb_fail($sformatf(
              "round %0d: the EvictNotice passed in cycle %0d while the back-invalidation of B waited for its answer (cycle %0d)",
              round,
              coh_log[last_pass].cycle,
              coh_log[answer].cycle
              ));
    tb_check(wbb_ack_cycle(1, line_b, race_start) >= 0, "the EvictNotice got no WbAck");
    tb_check(sf_way_of(line_b) < 0, "B kept an SF entry after its back-invalidation");
    races += coh_count_line(EV_REPASS_RACE, line_of(line_b), race_start);
    held += coh_count_line(EV_REPASS_HELD, line_of(line_b), race_start);
    insertions += coh_count_line(EV_INSERT_AHEAD, line_of(line_b), race_start);
    $display("round %0d: offset %0d, notice %0d re-passes racing the insertion %0d, held %0d", round,
             offset, notice,
             coh_count_line(EV_REPASS_RACE, line_of(line_b), race_start),
             coh_count_line(EV_REPASS_HELD, line_of(line_b), race_start));

    // Empty the SF set for the next round
    l2_set_snoop_delay(1, 0, 0);
    l2_flush_all();
    wait_quiet();
  end
  release_verdict();

  coh_print_counts("top_repass_after_insert");
  $display("re-passes racing an insertion of their line: %0d, held back: %0d, insertions ahead of the notice: %0d",
           races, held, insertions);
  $display("rounds in which A took B's SF way: %0d of %0d", rounds_hit, rounds);
  tb_check(insertions > 0, $sformatf(
           "no back-invalidation was inserted ahead of the waiting notice at offsets -%0d to %0d", span, span));
  tb_check(races > 0, $sformatf("no re-pass met a fresh insertion at offsets -%0d to %0d", span, span));
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_repass_after_insert)
