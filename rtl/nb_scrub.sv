// Patrol scrubber
//
// Walks every way of every LLC set in order and wraps around, offering one
// scrub pass at most every INTERVAL cycles on the arbiter's maintenance share.
// P4 turns a pass on a valid way that no tracker owns into a bank scrub,
// which rewrites the line corrected or with the poison pattern. A valid way
// that was busy comes back from P4, and the next pass goes to it instead of
// the patrol. One such way is held at a time.

module nb_scrub
  import nb_pkg::*;
  import nb_maint_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input logic clk,
  input logic rst_n,

  input logic        pipe_all_init_done,
  input logic        reg_scrub_enable,
  input logic [15:0] reg_scrub_interval,

  output logic           scrub_arb_valid,
  output nb_maint_pass_t scrub_arb_pass,
  input  logic           arb_scrub_issue_p0,
  input  logic           pipe_all_p1_valid,
  input  nb_p1_result_t  pipe_all_p1_result,
  input  logic           pipe_scrub_valid_p5,
  input  nb_maint_p4_t   pipe_scrub_p5
);

  localparam int unsigned LlcSetW = $clog2(LLC_SETS);
  localparam int unsigned SlotW = LlcSetW + NB_LLC_WAY_W;

  logic [15:0]      wait_q;
  logic [SlotW-1:0] slot_q;
  logic             in_pipe_q;
  logic             p1_mine;
  logic             advance;
  logic             due;

  assign p1_mine = pipe_all_p1_valid && (pipe_all_p1_result.op.src == NB_SRC_SCRUB);
  assign advance = p1_mine && (pipe_all_p1_result.outcome != NB_P1_SQUASH);
  assign due     = pipe_all_init_done && reg_scrub_enable && (wait_q >= reg_scrub_interval) &&
                   !in_pipe_q && !arb_scrub_issue_p0;

  // Busy way to come back to
  logic             revisit_valid_q;
  logic [SlotW-1:0] revisit_slot_q;
  logic             issued_revisit_q;
  logic             report_busy;
  logic [SlotW-1:0] report_slot;

  assign report_busy = pipe_scrub_valid_p5 && pipe_scrub_p5.scrub && pipe_scrub_p5.busy;
  assign report_slot = {pipe_scrub_p5.index[LlcSetW-1:0], pipe_scrub_p5.way};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q           <= '0;
      slot_q           <= '0;
      in_pipe_q        <= 1'b0;
      scrub_arb_valid  <= 1'b0;
      revisit_valid_q  <= 1'b0;
      issued_revisit_q <= 1'b0;
    end else begin
      if (arb_scrub_issue_p0) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end

      if (arb_scrub_issue_p0) in_pipe_q <= 1'b1;
      else if (p1_mine) in_pipe_q <= 1'b0;

      if (arb_scrub_issue_p0) issued_revisit_q <= revisit_valid_q;

      // A squashed pass tries the same way again
      if (advance && !issued_revisit_q) begin
        slot_q <= (slot_q == SlotW'(LLC_SETS * NB_LLC_WAYS - 1)) ? '0 : slot_q + 1'b1;
      end

      // A report taken while the held way is out for its revisit waits for
      // the next round, because that revisit may be reported busy as well
      if (report_busy && (!revisit_valid_q || (advance && issued_revisit_q))) begin
        revisit_valid_q <= 1'b1;
      end else if (advance && issued_revisit_q) begin
        revisit_valid_q <= 1'b0;
      end

      scrub_arb_valid <= due && !p1_mine;
    end
  end

  always_ff @(posedge clk) begin
    if (report_busy && (!revisit_valid_q || (advance && issued_revisit_q))) begin
      revisit_slot_q <= report_slot;
    end
  end

  always_comb begin
    scrub_arb_pass      = '0;
    scrub_arb_pass.op   = NB_OP_SCRUB;
    if (revisit_valid_q) begin
      scrub_arb_pass.line = nb_line_addr_t'(revisit_slot_q[SlotW-1:NB_LLC_WAY_W]);
      scrub_arb_pass.way  = revisit_slot_q[NB_LLC_WAY_W-1:0];
    end else begin
      scrub_arb_pass.line = nb_line_addr_t'(slot_q[SlotW-1:NB_LLC_WAY_W]);
      scrub_arb_pass.way  = slot_q[NB_LLC_WAY_W-1:0];
    end
  end

endmodule
