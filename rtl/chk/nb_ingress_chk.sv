// Assertions for nb_ingress

module nb_ingress_chk
  import nb_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        pipe_all_init_done,
  input logic        l2_slice_req_valid,
  input logic        slice_l2_req_ready,
  input logic        l2_slice_wb_valid,
  input logic        slice_l2_wb_ready,
  input nb_wb_msg_t  l2_slice_wb_msg,
  input logic        ing_lb_wb_valid,
  input logic        lb_ing_wb_ready,
  input logic        ing_lb_snp_valid,
  input logic        lb_ing_snp_ready,
  input logic        ing_trk_wbb_alloc,
  input logic        trk_ing_wbb_avail,
  input logic        slice_l2_snprsp_ready,
  input logic        slice_l2_ack_ready,
  input logic        req_accept,
  input logic        req_overflow,
  input logic        wb_bad_last,
  input logic        snp_bad_last,
  input nb_req_msg_t l2_slice_req_msg,
  input logic        slice_l2_credit_valid,
  input nb_core_t    slice_l2_credit_core,
  input logic        ing_reg_err_valid[NB_ING_ERR_SOURCES],
  input nb_err_evt_t ing_reg_err      [NB_ING_ERR_SOURCES],
  input logic [1:0]  req_count_q   [NB_CORES],
  input logic        req_inflight_q[NB_CORES]
);

  // Nothing is taken before the initialization walk ends
  assert property (@(posedge clk) disable iff (!rst_n)
    !pipe_all_init_done |-> !slice_l2_req_ready && !slice_l2_wb_ready &&
                            !slice_l2_snprsp_ready && !slice_l2_ack_ready);

  // Line-buffer beats are offered only with ready, so nothing is lost
  assert property (@(posedge clk) disable iff (!rst_n) ing_lb_wb_valid |-> lb_ing_wb_ready);
  assert property (@(posedge clk) disable iff (!rst_n) ing_lb_snp_valid |-> lb_ing_snp_ready);

  // A WBB is taken only while more than the reserve is free
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_wbb_alloc |-> trk_ing_wbb_avail);

  // A REQ without a credit is dropped and logged with its line
  assert property (@(posedge clk) disable iff (!rst_n)
    req_overflow |=> ing_reg_err_valid[0] && (ing_reg_err[0].kind == NB_ERR_PROTOCOL) &&
                     ing_reg_err[0].addr_valid &&
                     (ing_reg_err[0].line == $past(l2_slice_req_msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W])));
  cover property (@(posedge clk) disable iff (!rst_n) req_overflow);

  // Bad last flags are logged on lines of their own, so an error of every
  // channel in one cycle is reported and none waits
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_bad_last |=> ing_reg_err_valid[1] && (ing_reg_err[1].kind == NB_ERR_PROTOCOL) &&
                    ing_reg_err[1].addr_valid &&
                    (ing_reg_err[1].line == $past(l2_slice_wb_msg.line)));
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_bad_last |=> ing_reg_err_valid[2] && (ing_reg_err[2].kind == NB_ERR_PROTOCOL) &&
                     !ing_reg_err[2].addr_valid);

  // Nothing is reported that did not happen
  assert property (@(posedge clk) disable iff (!rst_n) ing_reg_err_valid[0] |-> $past(req_overflow));
  assert property (@(posedge clk) disable iff (!rst_n) ing_reg_err_valid[1] |-> $past(wb_bad_last));
  assert property (@(posedge clk) disable iff (!rst_n) ing_reg_err_valid[2] |-> $past(snp_bad_last));

  for (genvar core = 0; core < NB_CORES; core++) begin : g_core
    logic [2:0] credited_q;

    // REQs taken with a credit whose credit has not gone back yet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credited_q <= '0;
      end else begin
        credited_q <= credited_q +
                      3'(req_accept && !req_overflow && (l2_slice_req_msg.core == nb_core_t'(core))) -
                      3'(slice_l2_credit_valid && (slice_l2_credit_core == nb_core_t'(core)));
      end
    end

    // Each credited REQ holds an entry until its credit leaves, so a dropped
    // REQ neither takes an entry nor brings a credit back
    assert property (@(posedge clk) disable iff (!rst_n)
      credited_q == 3'(req_count_q[core]) +
                    3'(slice_l2_credit_valid && (slice_l2_credit_core == nb_core_t'(core))));
    assert property (@(posedge clk) disable iff (!rst_n) credited_q <= 3'd2);
    assert property (@(posedge clk) disable iff (!rst_n) req_count_q[core] <= 2'd2);
    assert property (@(posedge clk) disable iff (!rst_n)
      req_inflight_q[core] |-> (req_count_q[core] != 2'd0));
  end

  // Upstream WB flits are held by the L2 until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    l2_slice_wb_valid && !slice_l2_wb_ready |=> l2_slice_wb_valid && $stable(l2_slice_wb_msg));

endmodule

bind nb_ingress nb_ingress_chk u_chk (.*);
