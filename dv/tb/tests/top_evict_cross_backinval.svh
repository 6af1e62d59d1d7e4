// An EvictNotice and a dirty WriteBack from core 3 meet a back-invalidation
// of the same line, once with the eviction first and once with the
// back-invalidation first. In the second order the WB channel is held, so the
// L2 must answer the snoop from its eviction buffer, and the eviction is then
// stale.

task automatic evict_cross_round(input int round, input bit dirty, input bit snoop_first,
                                 inout int buffer_answers);
  nb_addr_t line_v;
  nb_addr_t line_a;
  nb_addr_t fillers[$];
  logic [63:0] value;
  logic [63:0] stored;
  logic poison;
  longint start;
  int region;
  int set;
  int next_tag;
  int wb;
  int snoop_answer;

  region = 22;
  set = 140 + round;
  line_v = sf_line(set, 1, region);
  line_a = sf_line(set, 90, region);
  stored = store_value(3, round + 1, line_v);

  // Core 3 holds V in M, or in S beside core 4
  if (dirty) begin
    l2_store(3, line_v, stored);
  end else begin
    l2_load(3, line_v, value, poison);
    l2_load(4, line_v, value, poison);
  end
  next_tag = 10;
  sf_make_victim(line_v, region + 1, 16'hC018, next_tag, fillers);

  start = cycle;
  if (snoop_first) begin
    hold_channel(CH_WB, 1'b1);
    wait_cycles(2);
    l2_evict(3, line_v);
    l2_load(14, line_a, value, poison);
    snoop_answer = -1;
    for (int waited = 0; waited < 1000 && snoop_answer < 0; waited++) begin
      foreach (snprsp_log[i])
      if (longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd3 &&
            snprsp_log[i].msg.last)
        snoop_answer = i;
      if (snoop_answer < 0) @(posedge clk);
    end
    tb_check(snoop_answer >= 0, "core 3 never answered the back-invalidation");
    tb_check(find_wb(3, line_of(line_v), start) < 0,
             "the eviction reached the slice before the snoop answer");
    buffer_answers++;
    if (dirty) begin
      foreach (snprsp_log[i])
      if (longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd3 &&
            !snprsp_log[i].msg.last)
        tb_check(snprsp_log[i].msg.has_data && snprsp_log[i].msg.dirty &&
                 !snprsp_log[i].msg.final_shared,
                 "eviction buffer answer without dirty data");
    end
    hold_channel(CH_WB, 1'b0);
    wait_quiet();
  end else begin
    evict_wait(3, line_v);
    l2_load(14, line_a, value, poison);
    wait_quiet();
    tb_check(count_snoops(3, line_of(line_v), start, cycle) == 0,
             "core 3 was snooped after its eviction took effect");
    if (!dirty)
      tb_check(count_snoops(4, line_of(line_v), start, cycle) == 1,
               "the other sharer was not back-invalidated");
  end

  wb = find_wb(3, line_of(line_v), start);
  tb_check(wb >= 0, "no eviction from core 3");
  tb_check(wb_log[wb].msg.op == (dirty ? NB_WB_WRITE_BACK : NB_WB_EVICT_NOTICE),
           "core 3 evicted V with the wrong message");
  tb_check(wbb_ack_cycle(3, line_v, start) >= 0, "the eviction got no WbAck");
  tb_check(!sf_presence_of(line_v)[3], "core 3 is still in V's presence");
  if (snoop_first) tb_check(sf_way_of(line_v) < 0, "V kept an SF entry after its back-invalidation");
  if (dirty) load_expect(5, line_v, stored, "read of V after the crossing");
  l2_flush_all();
  wait_quiet();
endtask

task automatic top_evict_cross_backinval();
  int buffer_answers;
  wait_init();
  u_mem.mem_set_read_latency(6, 10);
  force_verdict(all_dead());
  buffer_answers = 0;
  evict_cross_round(0, 1'b0, 1'b0, buffer_answers);
  evict_cross_round(1, 1'b0, 1'b1, buffer_answers);
  evict_cross_round(2, 1'b1, 1'b0, buffer_answers);
  evict_cross_round(3, 1'b1, 1'b1, buffer_answers);
  release_verdict();
  coh_print_counts("top_evict_cross_backinval");
  $display("snoops answered from an eviction buffer: %0d", buffer_answers);
  tb_check(buffer_answers == 2, "the eviction buffer answered fewer snoops than planned");
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_evict_cross_backinval)
