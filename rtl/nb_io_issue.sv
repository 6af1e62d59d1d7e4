// Issue of I/O line operations into the tag pipeline
//
// We offer one line operation at a time to the arbiter, writes and reads in
// turn. A squash at P1 offers it again; otherwise its MSHR is bound to its
// slot and the next offer waits for this one's first plan at P4 that is not a
// retry. A read whose plan snoops takes effect only when the answers are in,
// so the next line of its burst is held until that MSHR has its data. A
// write's first plan is reported to the write side, which holds the next line
// of the burst while the plan's snoops or memory merge are outstanding.

module nb_io_issue
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line operations
    input  logic      wr_issue_valid,
    input  nb_io_op_t wr_issue_op,
    output logic      issue_wr_take,
    output logic      wr_effect_valid,
    output logic      wr_effect_wait,
    output nb_trk_t   wr_effect_mshr,
    input  logic      rd_issue_valid,
    input  nb_io_op_t rd_issue_op,
    input  logic      rd_issue_follows,
    output logic      issue_rd_take,

    // Arbiter and pipe
    output logic          io_arb_valid,
    output nb_io_op_t     io_arb_op,
    input  logic          arb_io_issue_p0,
    input  nb_trk_t       arb_io_mshr_p0,
    input  logic          pipe_all_p1_valid,
    input  nb_p1_result_t pipe_all_p1_result,
    input  logic          pipe_trk_upd_valid_p4,
    input  nb_trk_t       pipe_trk_upd_id_p4,
    input  nb_trk_plan_t  pipe_trk_upd_plan_p4,

    // Data of the last read that snooped
    input nb_io_mshr_vec_t trk_io_ready,

    // Binding of a slot to its MSHR
    output logic        issue_bind_valid,
    output nb_io_slot_t issue_bind_slot,
    output nb_trk_t     issue_bind_mshr,
    output logic        issue_rd_bound
);

  typedef enum logic [1:0] {
    IssueIdle,
    IssueOffer,
    IssueP1,
    IssueEffect
  } nb_io_issue_state_e;

  nb_io_issue_state_e                 state_q;
  nb_io_op_t                          op_q;
  nb_trk_t                            mshr_q;
  logic                               read_turn_q;
  logic                               read_wait_q;
  logic               [NB_MSHR_W-1:0] read_wait_mshr_q;
  logic                               read_held;
  logic                               read_offer;
  logic                               read_done;
  logic                               pick_read;
  logic                               pick_any;
  logic                               p1_mine;
  logic                               p1_squash;
  logic                               effect;

  // Beat order of reads: the next line of a burst waits for the snoops of
  // the line before it
  assign read_held = rd_issue_follows && read_wait_q;
  assign read_offer = rd_issue_valid && !read_held;
  assign read_done = read_wait_q && trk_io_ready[read_wait_mshr_q];

  // Writes and reads take turns when both wait
  assign pick_read = read_offer && (read_turn_q || !wr_issue_valid);
  assign pick_any = (state_q == IssueIdle) && (wr_issue_valid || read_offer);

  assign issue_wr_take = pick_any && !pick_read;
  assign issue_rd_take = pick_any && pick_read;

  assign io_arb_valid = (state_q == IssueOffer);
  assign io_arb_op = op_q;

  assign p1_mine   = (state_q == IssueP1) && pipe_all_p1_valid &&
                     (pipe_all_p1_result.op.src == NB_SRC_IO);
  assign p1_squash = p1_mine && (pipe_all_p1_result.outcome == NB_P1_SQUASH);
  assign effect    = (state_q == IssueEffect) && pipe_trk_upd_valid_p4 &&
                     (pipe_trk_upd_id_p4 == mshr_q) && !pipe_trk_upd_plan_p4.repass;

  // A write that snoops or merges with memory takes effect only at its data
  // pass
  assign wr_effect_valid = effect && (op_q.op == NB_OP_IO_WRITE);
  assign wr_effect_wait  = (pipe_trk_upd_plan_p4.snoop_targets != '0) ||
                           pipe_trk_upd_plan_p4.mem_read;
  assign wr_effect_mshr  = mshr_q;

  assign issue_bind_valid = p1_mine && !p1_squash;
  assign issue_bind_slot = op_q.slot;
  assign issue_bind_mshr = mshr_q;
  assign issue_rd_bound = issue_bind_valid && (op_q.op == NB_OP_IO_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= IssueIdle;
      op_q        <= '0;
      mshr_q      <= '0;
      read_turn_q <= 1'b0;
    end else begin
      case (state_q)
        IssueIdle: begin
          if (pick_any) begin
            state_q     <= IssueOffer;
            op_q        <= pick_read ? rd_issue_op : wr_issue_op;
            read_turn_q <= !pick_read;
          end
        end
        IssueOffer: begin
          if (arb_io_issue_p0) begin
            state_q <= IssueP1;
            mshr_q  <= arb_io_mshr_p0;
          end
        end
        IssueP1: begin
          if (p1_squash) begin
            state_q <= IssueOffer;
          end else if (p1_mine) begin
            state_q <= IssueEffect;
          end
        end
        default: begin
          if (effect) begin
            state_q <= IssueIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q      <= 1'b0;
      read_wait_mshr_q <= '0;
    end else if (effect && (op_q.op == NB_OP_IO_READ)) begin
      read_wait_q      <= (pipe_trk_upd_plan_p4.snoop_targets != '0);
      read_wait_mshr_q <= mshr_q[NB_MSHR_W-1:0];
    end else if (read_done) begin
      read_wait_q <= 1'b0;
    end
  end

endmodule
