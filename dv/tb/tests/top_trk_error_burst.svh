// Tracker-file protocol errors in a burst: sixteen cycles in a row, each with
// an unexpected CompAck and an unexpected snoop answer, from an idle slice
// and again from stale messages held through a reset. Every one counts.

localparam int TRK_BURST_PAIRS = NB_CORES;
localparam int TRK_BURST_ACK_TRK = 8;
localparam int TRK_BURST_ANSWER_TRK = NB_MSHRS + 8;

// Drives the pairs, core c in the c-th transfer of each channel. Both
// channels must be claimed, and the valids go up at the next falling edge.
task automatic trk_burst_drive();
  fork
    begin
      for (int core = 0; core < TRK_BURST_PAIRS; core++) begin
        nb_ack_msg_t msg;
        msg.core = nb_core_t'(core);
        msg.trk  = nb_trk_t'(TRK_BURST_ACK_TRK + core);
        raw_ack_msg   <= msg;
        raw_ack_valid <= 1'b1;
        do @(posedge clk); while (!(rst_n && slice_l2_ack_ready));
      end
      raw_ack_valid <= 1'b0;
    end
    begin
      for (int core = 0; core < TRK_BURST_PAIRS; core++) begin
        nb_snprsp_msg_t flit;
        flit = '0;
        flit.core = nb_core_t'(core);
        flit.trk = nb_trk_t'(TRK_BURST_ANSWER_TRK + core);
        flit.has_data = 1'b0;
        flit.last = 1'b1;
        raw_snprsp_msg   <= flit;
        raw_snprsp_valid <= 1'b1;
        do @(posedge clk); while (!(rst_n && slice_l2_snprsp_ready));
      end
      raw_snprsp_valid <= 1'b0;
    end
  join
  @(negedge clk);
  raw_release(CH_ACK);
  raw_release(CH_SNPRSP);
endtask

// Checks from the port logs that the burst went as built: one CompAck and
// one snoop answer of core c in each of sixteen consecutive cycles
task automatic trk_burst_check_handshakes(input longint after, input string what);
  longint ack_cycles[$];
  longint answer_cycles[$];
  int together;
  foreach (ack_log[i]) begin
    if (longint'(ack_log[i].cycle) < after) continue;
    tb_check(
        int'(ack_log[i].msg.core) == ack_cycles.size() &&
             int'(ack_log[i].msg.trk) == TRK_BURST_ACK_TRK + ack_cycles.size(),
        $sformatf(
        "%s: CompAck %0d was core %0d trk %0d",
        what,
        ack_cycles.size(),
        ack_log[i].msg.core,
        ack_log[i].msg.trk
        ));
    ack_cycles.push_back(longint'(ack_log[i].cycle));
  end
  foreach (snprsp_log[i]) begin
    if (longint'(snprsp_log[i].cycle) < after) continue;
    tb_check(
        int'(snprsp_log[i].msg.core) == answer_cycles.size() &&
             int'(snprsp_log[i].msg.trk) == TRK_BURST_ANSWER_TRK + answer_cycles.size(),
        $sformatf(
        "%s: snoop answer %0d was core %0d trk %0d",
        what,
        answer_cycles.size(),
        snprsp_log[i].msg.core,
        snprsp_log[i].msg.trk
        ));
    answer_cycles.push_back(longint'(snprsp_log[i].cycle));
  end
  tb_check(ack_cycles.size() == TRK_BURST_PAIRS && answer_cycles.size() == TRK_BURST_PAIRS,
           $sformatf(
           "%s: %0d CompAcks and %0d snoop answers taken, expected %0d of each",
           what,
           ack_cycles.size(),
           answer_cycles.size(),
           TRK_BURST_PAIRS
           ));

  together = 0;
  foreach (ack_cycles[i]) begin
    if (ack_cycles[i] == answer_cycles[i] && ack_cycles[i] == ack_cycles[0] + i) together++;
  end
  $display("%s: %0d CompAcks and %0d snoop answers from cycle %0d, %0d pairs in consecutive cycles",
           what, ack_cycles.size(), answer_cycles.size(), ack_cycles[0], together);
  tb_check(together == TRK_BURST_PAIRS, $sformatf(
           "window not reached: %s took %0d of its %0d pairs each in one cycle, back to back",
           what,
           together,
           TRK_BURST_PAIRS
           ));
endtask

task automatic top_trk_error_burst();
  logic [31:0] count_before;
  logic [31:0] count_after;
  longint start;

  // From an idle slice
  wait_init();
  wait_quiet();
  reg_read(NB_ERR_PROTOCOL_REG, count_before);
  raw_claim(CH_ACK);
  raw_claim(CH_SNPRSP);
  @(negedge clk);
  start = cycle;
  trk_burst_drive();
  wait_cycles(20);
  trk_burst_check_handshakes(start, "burst after INIT_DONE");
  reg_read(NB_ERR_PROTOCOL_REG, count_after);
  $display("burst after INIT_DONE: NB_ERR_PROTOCOL rose by %0d", count_after - count_before);
  spec_check(count_after - count_before == 32'(2 * TRK_BURST_PAIRS), $sformatf(
             "burst after INIT_DONE: NB_ERR_PROTOCOL rose by %0d, expected %0d",
             count_after - count_before,
             2 * TRK_BURST_PAIRS
             ));

  // Stale messages presented under reset, which transfer once the walk ends.
  // The hold requests of both channels stay on through the reset.
  raw_claim(CH_ACK);
  raw_claim(CH_SNPRSP);
  fork
    apply_reset(4);
  join_none
  wait (!rst_n);
  @(negedge clk);
  start = cycle;
  trk_burst_drive();
  wait_cycles(20);
  foreach (ack_log[i])
    tb_check(longint'(ack_log[i].cycle) < start || longint'(ack_log[i].cycle) >= walk_done_cycle,
             "stale CompAck taken before the walk ended");
  trk_burst_check_handshakes(start, "burst after reset");
  reg_read(NB_ERR_PROTOCOL_REG, count_after);
  $display("burst after reset: NB_ERR_PROTOCOL reads %0d", count_after);
  spec_check(
      count_after == 32'(2 * TRK_BURST_PAIRS), $sformatf(
      "burst after reset: NB_ERR_PROTOCOL reads %0d, expected %0d", count_after, 2 * TRK_BURST_PAIRS
      ));
  spec_verdict();
endtask

`NB_TOP_TEST(top_trk_error_burst)
