// Protocol error reports of the tracker file
//
// A CompAck and a snoop answer can both be wrong in one cycle, but the
// register block takes one report per cycle. Reports that cannot go at once
// are counted and sent in the following cycles. The count saturates at
// seven, which takes seven cycles in a row with two errors each. Neither
// message names a line, so every report carries no address.

module nb_trk_errors
  import nb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ack_err,
    input  logic        answer_err,
    output logic        trk_reg_err_valid,
    output nb_err_evt_t trk_reg_err
);

  localparam int unsigned CountW = 3;

  logic [CountW-1:0] queued_q;
  logic [  CountW:0] queued_d;
  logic              send;

  always_comb begin
    trk_reg_err      = '0;
    trk_reg_err.kind = NB_ERR_PROTOCOL;
  end

  assign send = (queued_q != '0) || ack_err || answer_err;
  assign queued_d = (CountW + 1)'(queued_q) + (CountW + 1)'(ack_err) +
                    (CountW + 1)'(answer_err) - (CountW + 1)'(send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_err_valid <= 1'b0;
      queued_q          <= '0;
    end else begin
      trk_reg_err_valid <= send;
      queued_q <= (queued_d > (CountW + 1)'({CountW{1'b1}})) ? {CountW{1'b1}} :
                  queued_d[CountW-1:0];
    end
  end

endmodule
