// Ingress protocol errors of two channels in one cycle: REQs sent without a
// credit while EvictNotices with last clear arrive back to back. Each
// dropped REQ and each notice adds one to NB_ERR_PROTOCOL.

task automatic top_ingress_error_same_cycle();
  localparam int Region = 25;
  localparam int Requests = 4;
  localparam int Notices = 6;
  nb_req_msg_t messages[Requests];
  longint accepted[Requests];
  logic [31:0] count_before;
  logic [31:0] count_after;
  int notices_taken;
  int coincident;
  int dropped;

  wait_init();
  raw_core_on = 1'b1;
  reg_read(NB_ERR_PROTOCOL_REG, count_before);
  while (raw_credits < RAW_REQ_CREDITS) @(posedge clk);
  wait_cycles(10);

  // Misaligned atomics, which are answered with RSP error and leave no trace
  for (int i = 0; i < Requests; i++) begin
    messages[i] = raw_request(NB_REQ_ATOMIC, llc_line(60 + i, 1, Region) + 4);
    messages[i].amo_dword = 1'b1;
  end
  raw_claim(CH_REQ);
  raw_claim(CH_WB);

  notices_taken = 0;
  coincident = 0;
  fork
    begin
      for (int i = 0; i < Requests; i++) begin
        raw_req_msg   <= messages[i];
        raw_req_valid <= 1'b1;
        do @(posedge clk); while (!raw_req_taken);
        accepted[i] = cycle;
      end
      raw_req_valid <= 1'b0;
    end
    begin
      for (int i = 0; i < Notices; i++) begin
        nb_wb_msg_t flit;
        flit = raw_flit(NB_WB_EVICT_NOTICE, llc_line(70 + i, 1, Region), 1'b0, NB_CLASS_C4, '0,
                        1'b0);
        flit.txn = raw_txn();
        raw_wb_msg   <= flit;
        raw_wb_valid <= 1'b1;
        do @(posedge clk); while (!slice_l2_wb_ready);
        notices_taken++;
      end
      raw_wb_valid <= 1'b0;
    end
    begin
      // Both errors in one cycle at the ingress, sampled between edges
      repeat (Notices + 30) begin
        @(negedge clk);
`ifdef NB_SLICE_BACKDOOR
        if (u_dut.u_ingress.req_overflow && u_dut.u_ingress.wb_bad_last) coincident++;
`endif
      end
    end
  join
  raw_release(CH_REQ);
  raw_release(CH_WB);
  wait_cycles(300);
  raw_credits = RAW_REQ_CREDITS;

  // A REQ without a credit gets no answer
  dropped = 0;
  for (int i = 0; i < Requests; i++) begin
    int answer;
    answer = find_rsp(int'(raw_core), messages[i].txn, accepted[i]);
    if (answer < 0) dropped++;
    else tb_check(rsp_log[answer].msg.op == NB_RSP_ERROR,
                  $sformatf("misaligned atomic %0d answered with RSP op %0d", i,
                            rsp_log[answer].msg.op));
  end
  $display("%0d REQs dropped, %0d notices, %0d cycles with both errors", dropped, notices_taken,
           coincident);
  tb_check(dropped > 0, "window not reached: every REQ of the burst had a credit");
  tb_check(coincident > 0, "window not reached: no dropped REQ met a notice in its cycle");

  reg_read(NB_ERR_PROTOCOL_REG, count_after);
  tb_check(count_after - count_before == 32'(notices_taken + dropped),
           $sformatf("NB_ERR_PROTOCOL rose by %0d, expected %0d (%0d notices, %0d dropped REQs)",
                     count_after - count_before, notices_taken + dropped, notices_taken, dropped));
endtask

`NB_TOP_TEST(top_ingress_error_same_cycle)
