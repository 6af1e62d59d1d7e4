// Protocol error lines of the tracker file, one for CompAcks and one for
// snoop answers, so two errors in one cycle both go at once. Neither message
// names a line, so the events carry no address.

module nb_trk_errors
  import nb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ack_err,
    input  logic        answer_err,
    output logic        trk_reg_err_valid[NB_TRK_ERR_SOURCES],
    output nb_err_evt_t trk_reg_err      [NB_TRK_ERR_SOURCES]
);

  localparam int unsigned AckSource = 0;
  localparam int unsigned AnswerSource = 1;

  for (genvar source = 0; source < NB_TRK_ERR_SOURCES; source++) begin : g_event
    always_comb begin
      trk_reg_err[source]      = '0;
      trk_reg_err[source].kind = NB_ERR_PROTOCOL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_err_valid[AckSource]    <= 1'b0;
      trk_reg_err_valid[AnswerSource] <= 1'b0;
    end else begin
      trk_reg_err_valid[AckSource]    <= ack_err;
      trk_reg_err_valid[AnswerSource] <= answer_err;
    end
  end

endmodule
