// Protocol error reports of the tracker file
//
// A CompAck and a snoop answer can both be wrong in one cycle, but the
// register block takes one report per cycle. Reports that cannot go at once
// are counted and sent in the following cycles. The count saturates at
// seven, which takes seven cycles in a row with two errors each, and the
// queued reports carry the line of the latest error that was queued.

module nb_trk_errors
  import nb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          ack_err,
    input  nb_line_addr_t ack_line,
    input  logic          answer_err,
    input  nb_line_addr_t answer_line,
    output logic          trk_reg_err_valid,
    output nb_err_evt_t   trk_reg_err
);

  localparam int unsigned CountW = 3;

  logic        [CountW-1:0] queued_q;
  nb_err_evt_t              queued_evt_q;
  nb_err_evt_t              ack_evt;
  nb_err_evt_t              answer_evt;
  logic        [  CountW:0] queued_d;
  logic                     send;

  always_comb begin
    ack_evt         = '0;
    ack_evt.kind    = NB_ERR_PROTOCOL;
    ack_evt.line    = ack_line;
    ack_evt.bank    = nb_bank_of(ack_line);
    answer_evt      = '0;
    answer_evt.kind = NB_ERR_PROTOCOL;
    answer_evt.line = answer_line;
    answer_evt.bank = nb_bank_of(answer_line);
  end

  // Queued reports go first, then the CompAck's, then the answer's
  assign send = (queued_q != '0) || ack_err || answer_err;
  assign queued_d = (CountW + 1)'(queued_q) + (CountW + 1)'(ack_err) +
                    (CountW + 1)'(answer_err) - (CountW + 1)'(send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_err_valid <= 1'b0;
      trk_reg_err       <= '0;
      queued_q          <= '0;
      queued_evt_q      <= '0;
    end else begin
      trk_reg_err_valid <= send;
      if (queued_q != '0) begin
        trk_reg_err <= queued_evt_q;
      end else if (ack_err) begin
        trk_reg_err <= ack_evt;
      end else if (answer_err) begin
        trk_reg_err <= answer_evt;
      end
      queued_q <= (queued_d > (CountW + 1)'({CountW{1'b1}})) ? {CountW{1'b1}} :
                  queued_d[CountW-1:0];
      if (answer_err && (ack_err || queued_q != '0)) begin
        queued_evt_q <= answer_evt;
      end else if (ack_err && queued_q != '0) begin
        queued_evt_q <= ack_evt;
      end
    end
  end

endmodule
