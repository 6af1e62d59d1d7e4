// Assertions for nb_issue_arb

module nb_issue_arb_chk
  import nb_pkg::*;
#(
  parameter int unsigned EGR_LINES = 4,
  parameter int unsigned BQ_DEPTH  = 8
) (
  input logic        clk,
  input logic        rst_n,
  input logic        pipe_all_init_done,
  input logic        arb_pipe_valid_p0,
  input nb_pipe_op_t arb_pipe_op_p0,
  input logic        pipe_arb_port_busy[NB_BANKS],
  input logic [NB_BANKS-1:0] port_busy_q,
  input logic        issue_trk,
  input logic        issue_core,
  input logic        trk_arb_pass_req[NB_TRACKERS],
  input logic        trk_arb_mshr_free[NB_MSHRS],
  input logic        arb_trk_alloc_p0,
  input nb_trk_t     arb_trk_alloc_id_p0,
  input logic        arb_trk_spare_take_p0,
  input logic        trk_arb_spare_avail,
  input logic [$clog2(EGR_LINES+1)-1:0] egr_credit_q[NB_BANKS],
  input logic [$clog2(BQ_DEPTH+1)-1:0]  bq_credit_q [NB_BANKS]
);

  assert property (@(posedge clk) disable iff (!rst_n) arb_pipe_valid_p0 |-> pipe_all_init_done);
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_trk && issue_core));

  // Never read a row the same cycle P5 writes that bank
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_pipe_valid_p0 |-> !pipe_arb_port_busy[nb_bank_of(arb_pipe_op_p0.line)]);

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_trk |-> trk_arb_pass_req[arb_pipe_op_p0.trk]);
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_alloc_p0 |-> nb_is_mshr(arb_trk_alloc_id_p0) &&
                         trk_arb_mshr_free[arb_trk_alloc_id_p0[NB_MSHR_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_spare_take_p0 |-> trk_arb_spare_avail);

  // Credits never leave their range, and our copy of the P5 writes matches the pipe
  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) port_busy_q[bank] == pipe_arb_port_busy[bank]);
    assert property (@(posedge clk) disable iff (!rst_n) egr_credit_q[bank] <= EGR_LINES);
    assert property (@(posedge clk) disable iff (!rst_n) bq_credit_q[bank] <= BQ_DEPTH);
  end

endmodule

bind nb_issue_arb nb_issue_arb_chk #(
  .EGR_LINES(EGR_LINES),
  .BQ_DEPTH (BQ_DEPTH)
) u_chk (.*);
