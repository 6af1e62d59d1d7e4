// Proof harness for the tracker file at four trackers
//
// The tag pipe, arbiter, ingress, memory port, line buffer, egress, modify
// step and I/O port are replaced by free inputs that obey the unit contracts.
// P0 to P5 are modelled as a shift register of the issued operations, so P1
// outcomes and P4 plans arrive at the cycles the pipe gives them. Plans are
// drawn from the decision table of the flows. Lines are four addresses in two
// sets, which is enough for chains, victims in a busy set and set conflicts.

module nb_trk_formal
  import nb_pkg::*;
  import nb_trk_pkg::*;
  import nb_io_pkg::*;
#(
  // Fair environment: every answer, completion and ready comes within this
  // many cycles, and a pass request proceeds from P1 within GRANT_MAX
  parameter int unsigned RESP_MAX  = 4,
  parameter int unsigned GRANT_MAX = 24,
  // Cycles from allocation to retirement of a tracker that heads its chain,
  // the sum of the stage bounds along the longest flow with a margin
  parameter int unsigned LIFE_MAX  = 160
) (
  input logic clk,

  // P0 choices
  input logic          any_issue,
  input logic    [1:0] any_issue_kind,
  input nb_trk_t       any_grant_id,
  input logic          any_mshr,
  input logic    [2:0] any_req_op,
  input logic    [1:0] any_line,
  input logic          any_core,
  input logic          any_spare,

  // Write-back intake
  input logic          any_wb_alloc,
  input logic          any_wb_notice,
  input logic    [1:0] any_wb_line,
  input logic          any_wb_core,
  input logic          any_wb_ready,
  input logic          any_wb_ready_wbb,

  // P1 and P4 choices
  input logic          any_fwd,
  input logic    [3:0] any_flow,
  input logic    [1:0] any_targets,
  input logic          any_owner_core,
  input logic    [1:0] any_source,
  input logic          any_victim,
  input logic          any_back_inval,
  input logic    [1:0] any_victim_line,

  // Answers and completions
  input logic          any_answer,
  input nb_trk_t       any_answer_trk,
  input logic          any_answer_core,
  input logic          any_answer_shared,
  input logic          any_answer_data,
  input logic          any_answer_dirty,
  input logic          any_ack,
  input nb_trk_t       any_ack_trk,
  input logic          any_bank_fill,
  input nb_trk_t       any_bank_fill_trk,
  input logic          any_bank_write,
  input nb_trk_t       any_bank_write_trk,
  input logic          any_copy_done,
  input logic          any_rd_done,
  input nb_trk_t       any_rd_done_trk,
  input logic          any_wr_done,
  input nb_trk_t       any_wr_done_trk,
  input logic          any_dat_done,
  input nb_trk_t       any_dat_done_trk,
  input nb_mshr_vec_t  any_mod_load,
  input logic          any_mod_done,
  input nb_trk_t       any_mod_done_trk,
  input nb_mshr_vec_t  any_io_done,

  // Readies
  input logic          any_snp_ready,
  input logic          any_rd_ready,
  input logic          any_wr_ready,
  input logic          any_copy_ready,
  input logic          any_dat_ready,
  input logic          any_rsp_ready
);

  localparam int unsigned NT = NB_TRACKERS;
  localparam int unsigned AgeW = 8;

  // Issue kinds at P0
  localparam logic [1:0] IssueAlloc = 2'd0;
  localparam logic [1:0] IssueGrant = 2'd1;
  localparam logic [1:0] IssueSetway = 2'd2;

  // ---------------------------------------------------------------------
  // Reset for one cycle, then run

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // ---------------------------------------------------------------------
  // Tracker file

  logic           trk_ing_wbb_avail;
  nb_trk_t        trk_ing_wbb_id;
  logic           ing_trk_wbb_alloc;
  nb_trk_rec_t    ing_trk_wbb_rec;
  logic           ing_trk_wbb_ready;
  nb_trk_t        ing_trk_wbb_ready_id;
  logic           ing_trk_snp_answer_valid;
  nb_snp_answer_t ing_trk_snp_answer;
  logic           ing_trk_ack_valid;
  nb_ack_msg_t    ing_trk_ack;
  logic           trk_ing_snp_query_expected;
  logic           trk_ing_snp_query_data;

  logic           trk_arb_pass_req      [NT];
  nb_trk_pass_t   trk_arb_pass          [NT];
  logic           arb_trk_pass_grant_p0;
  nb_trk_t        arb_trk_pass_id_p0;
  logic           trk_arb_mshr_free     [NB_MSHRS];
  logic     [6:0] trk_arb_mshr_free_cnt;
  logic           trk_arb_core_busy     [NB_CORES];
  logic           trk_arb_spare_avail;
  nb_trk_t        trk_arb_spare_id;
  logic           arb_trk_alloc_p0;
  nb_trk_t        arb_trk_alloc_id_p0;
  nb_trk_rec_t    arb_trk_alloc_rec_p0;
  logic           arb_trk_spare_take_p0;
  nb_trk_t        arb_trk_spare_id_p0;

  logic           pipe_all_p1_valid;
  nb_p1_result_t  pipe_all_p1_result;
  logic           pipe_trk_cam_valid_p1;
  nb_line_addr_t  pipe_trk_cam_line_p1;
  nb_trk_t        pipe_trk_cam_id_p1;
  logic           trk_pipe_cam_hit_p1;
  nb_trk_t        trk_pipe_cam_tail_p1;
  logic           trk_pipe_cam_fwd_p1;
  logic           trk_pipe_stale_p1;
  nb_pipe_rec_t   trk_pipe_rec_p1;
  nb_trk_own_t    trk_pipe_own          [NT];
  logic           pipe_trk_upd_valid_p4;
  nb_trk_t        pipe_trk_upd_id_p4;
  nb_trk_plan_t   pipe_trk_upd_plan_p4;
  logic           pipe_trk_alloc_valid_p4;
  nb_trk_t        pipe_trk_alloc_id_p4;
  nb_trk_rec_t    pipe_trk_alloc_rec_p4;
  nb_trk_plan_t   pipe_trk_alloc_plan_p4;
  logic           pipe_trk_spare_free_p4;
  nb_trk_t        pipe_trk_spare_free_id_p4;

  logic           dat_trk_wr_done_valid [NB_BANKS];
  nb_trk_t        dat_trk_wr_done_id    [NB_BANKS];
  logic           lb_trk_done_valid     [NB_LB_ARRAYS];
  nb_lb_done_t    lb_trk_done           [NB_LB_ARRAYS];
  logic           trk_lb_copy_valid;
  nb_trk_t        trk_lb_copy_src;
  nb_trk_t        trk_lb_copy_dst;

  logic           trk_mem_rd_valid;
  nb_mem_req_t    trk_mem_rd;
  logic           mem_trk_rd_done_valid;
  nb_trk_t        mem_trk_rd_done_id;
  logic           trk_mem_wr_valid;
  nb_mem_req_t    trk_mem_wr;
  logic           mem_trk_wr_done_valid;
  nb_trk_t        mem_trk_wr_done_id;

  logic           trk_egr_dat_valid;
  nb_dat_hdr_t    trk_egr_dat_hdr;
  logic           trk_egr_dat_poison;
  logic           egr_trk_dat_done_valid;
  nb_trk_t        egr_trk_dat_done_id;
  logic           trk_egr_rsp_valid;
  nb_rsp_msg_t    trk_egr_rsp;

  logic           slice_l2_snp_valid;
  nb_snp_msg_t    slice_l2_snp_msg;
  logic           trk_reg_err_valid[NB_TRK_ERR_SOURCES];
  nb_err_evt_t    trk_reg_err      [NB_TRK_ERR_SOURCES];

  nb_mshr_vec_t   trk_mod_want;
  nb_mod_ctl_t    trk_mod_payload       [NB_MSHRS];
  logic           mod_trk_done_valid;
  nb_trk_t        mod_trk_done_id;
  nb_mshr_vec_t   trk_io_ready;
  nb_mshr_vec_t   trk_io_poison;
  nb_mshr_vec_t   trk_io_retire;

  nb_trackers u_dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .trk_ing_wbb_avail         (trk_ing_wbb_avail),
    .trk_ing_wbb_id            (trk_ing_wbb_id),
    .ing_trk_wbb_alloc         (ing_trk_wbb_alloc),
    .ing_trk_wbb_rec           (ing_trk_wbb_rec),
    .ing_trk_wbb_ready         (ing_trk_wbb_ready),
    .ing_trk_wbb_ready_id      (ing_trk_wbb_ready_id),
    .ing_trk_snp_answer_valid  (ing_trk_snp_answer_valid),
    .ing_trk_snp_answer        (ing_trk_snp_answer),
    .ing_trk_ack_valid         (ing_trk_ack_valid),
    .ing_trk_ack               (ing_trk_ack),
    .ing_trk_snp_query_trk     (ing_trk_snp_answer.trk),
    .ing_trk_snp_query_core    (ing_trk_snp_answer.core),
    .trk_ing_snp_query_expected(trk_ing_snp_query_expected),
    .trk_ing_snp_query_data    (trk_ing_snp_query_data),
    .trk_arb_pass_req          (trk_arb_pass_req),
    .trk_arb_pass              (trk_arb_pass),
    .arb_trk_pass_grant_p0     (arb_trk_pass_grant_p0),
    .arb_trk_pass_id_p0        (arb_trk_pass_id_p0),
    .trk_arb_mshr_free         (trk_arb_mshr_free),
    .trk_arb_mshr_free_cnt     (trk_arb_mshr_free_cnt),
    .trk_arb_core_busy         (trk_arb_core_busy),
    .trk_arb_spare_avail       (trk_arb_spare_avail),
    .trk_arb_spare_id          (trk_arb_spare_id),
    .arb_trk_alloc_p0          (arb_trk_alloc_p0),
    .arb_trk_alloc_id_p0       (arb_trk_alloc_id_p0),
    .arb_trk_alloc_rec_p0      (arb_trk_alloc_rec_p0),
    .arb_trk_spare_take_p0     (arb_trk_spare_take_p0),
    .arb_trk_spare_id_p0       (arb_trk_spare_id_p0),
    .pipe_all_p1_valid         (pipe_all_p1_valid),
    .pipe_all_p1_result        (pipe_all_p1_result),
    .pipe_trk_cam_valid_p1     (pipe_trk_cam_valid_p1),
    .pipe_trk_cam_line_p1      (pipe_trk_cam_line_p1),
    .pipe_trk_cam_id_p1        (pipe_trk_cam_id_p1),
    .trk_pipe_cam_hit_p1       (trk_pipe_cam_hit_p1),
    .trk_pipe_cam_tail_p1      (trk_pipe_cam_tail_p1),
    .trk_pipe_cam_fwd_p1       (trk_pipe_cam_fwd_p1),
    .trk_pipe_stale_p1         (trk_pipe_stale_p1),
    .trk_pipe_rec_p1           (trk_pipe_rec_p1),
    .trk_pipe_own              (trk_pipe_own),
    .pipe_trk_upd_valid_p4     (pipe_trk_upd_valid_p4),
    .pipe_trk_upd_id_p4        (pipe_trk_upd_id_p4),
    .pipe_trk_upd_plan_p4      (pipe_trk_upd_plan_p4),
    .pipe_trk_alloc_valid_p4   (pipe_trk_alloc_valid_p4),
    .pipe_trk_alloc_id_p4      (pipe_trk_alloc_id_p4),
    .pipe_trk_alloc_rec_p4     (pipe_trk_alloc_rec_p4),
    .pipe_trk_alloc_plan_p4    (pipe_trk_alloc_plan_p4),
    .pipe_trk_spare_free_p4    (pipe_trk_spare_free_p4),
    .pipe_trk_spare_free_id_p4 (pipe_trk_spare_free_id_p4),
    .dat_trk_wr_done_valid     (dat_trk_wr_done_valid),
    .dat_trk_wr_done_id        (dat_trk_wr_done_id),
    .lb_trk_done_valid         (lb_trk_done_valid),
    .lb_trk_done               (lb_trk_done),
    .trk_lb_copy_valid         (trk_lb_copy_valid),
    .lb_trk_copy_ready         (any_copy_ready),
    .trk_lb_copy_src           (trk_lb_copy_src),
    .trk_lb_copy_dst           (trk_lb_copy_dst),
    .trk_mem_rd_valid          (trk_mem_rd_valid),
    .mem_trk_rd_ready          (any_rd_ready),
    .trk_mem_rd                (trk_mem_rd),
    .mem_trk_rd_done_valid     (mem_trk_rd_done_valid),
    .mem_trk_rd_done_id        (mem_trk_rd_done_id),
    .mem_trk_rd_done_err       (1'b0),
    .trk_mem_wr_valid          (trk_mem_wr_valid),
    .mem_trk_wr_ready          (any_wr_ready),
    .trk_mem_wr                (trk_mem_wr),
    .mem_trk_wr_done_valid     (mem_trk_wr_done_valid),
    .mem_trk_wr_done_id        (mem_trk_wr_done_id),
    .trk_egr_dat_valid         (trk_egr_dat_valid),
    .egr_trk_dat_ready         (any_dat_ready),
    .trk_egr_dat_hdr           (trk_egr_dat_hdr),
    .trk_egr_dat_poison        (trk_egr_dat_poison),
    .egr_trk_dat_done_valid    (egr_trk_dat_done_valid),
    .egr_trk_dat_done_id       (egr_trk_dat_done_id),
    .trk_egr_rsp_valid         (trk_egr_rsp_valid),
    .egr_trk_rsp_ready         (any_rsp_ready),
    .trk_egr_rsp               (trk_egr_rsp),
    .slice_l2_snp_valid        (slice_l2_snp_valid),
    .l2_slice_snp_ready        (any_snp_ready),
    .slice_l2_snp_msg          (slice_l2_snp_msg),
    .trk_reg_err_valid         (trk_reg_err_valid),
    .trk_reg_err               (trk_reg_err),
    .trk_maint_busy            (),
    .trk_mod_want              (trk_mod_want),
    .trk_mod_payload           (trk_mod_payload),
    .mod_trk_load              (any_mod_load),
    .mod_trk_done_valid        (mod_trk_done_valid),
    .mod_trk_done_id           (mod_trk_done_id),
    .trk_io_ready              (trk_io_ready),
    .trk_io_poison             (trk_io_poison),
    .io_trk_done               (any_io_done),
    .trk_io_retire             (trk_io_retire)
  );

  // Retirement is not seen at the ports of a WBB, so it is read inside
  nb_trk_vec_t retire;
  assign retire = u_dut.retire;

  // ---------------------------------------------------------------------
  // Lines and sets

  function automatic nb_line_addr_t line_of(logic [1:0] index);
    return nb_line_addr_t'(index);
  endfunction

  function automatic logic set_of(nb_line_addr_t line);
    return line[0];
  endfunction

  function automatic logic is_wbb(nb_trk_t id);
    return id >= nb_trk_t'(NB_MSHRS) && id < nb_trk_t'(NT);
  endfunction

  // ---------------------------------------------------------------------
  // Shadow of every tracker, built from the port events

  logic          busy_q     [NT];
  nb_line_addr_t line_q     [NT];
  logic          passed_q   [NT];
  logic          drain_q    [NT];
  logic          owns_llc_q [NT];
  logic          wb_wait_q  [NT];
  logic          ack_due_q  [NT];
  logic          fill_due_q [NT];
  logic          write_due_q[NT];
  logic          rd_out_q   [NT];
  logic          wr_out_q   [NT];
  logic          dat_out_q  [NT];
  logic          mod_out_q  [NT];
  logic          copy_out_q [NT];
  logic    [1:0] snp_out_q  [NT];
  logic    [1:0] snp_inv_q  [NT];
  logic          upg_rsp_q  [NT];
  logic          want_ack_q [NT];

  // Live: took effect at P4 and not retired, apart from a WBB whose data is
  // only on its way to memory or the data array
  logic live[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) live[t] = busy_q[t] && passed_q[t] && !drain_q[t];
  end

  // ---------------------------------------------------------------------
  // Pipe model, P1 to P5

  typedef struct packed {
    logic            valid;
    logic [1:0]      kind;
    nb_trk_t         trk;
    nb_line_addr_t   line;
    nb_pipe_opcode_e op;
    logic            repass;
    logic            spare;
    nb_trk_t         spare_id;
    logic            fwd;
    nb_trk_t         fwd_wbb;
  } stage_t;

  stage_t p1_q;
  stage_t p2_q;
  stage_t p3_q;
  stage_t p4_q;
  stage_t p5_q;
  stage_t p0;

  // P0 issue
  nb_trk_rec_t core_rec;
  nb_trk_rec_t wb_rec;

  always_comb begin
    core_rec       = '0;
    core_rec.line  = line_of(any_line);
    core_rec.core  = nb_core_t'(any_core);
    case (any_req_op)
      3'd0:    core_rec.op = NB_OP_READ_SHARED;
      3'd1:    core_rec.op = NB_OP_READ_UNIQUE;
      3'd2:    core_rec.op = NB_OP_UPGRADE;
      3'd3:    core_rec.op = NB_OP_ATOMIC;
      3'd4:    core_rec.op = NB_OP_IO_WRITE;
      3'd5:    core_rec.op = NB_OP_IO_READ;
      default: core_rec.op = NB_OP_MAINT_LINE;
    endcase
    case (core_rec.op)
      NB_OP_IO_WRITE, NB_OP_IO_READ: core_rec.src = NB_SRC_IO;
      NB_OP_MAINT_LINE:              core_rec.src = NB_SRC_MAINT;
      default:                       core_rec.src = NB_SRC_CORE;
    endcase
    core_rec.maint       = core_rec.op == NB_OP_MAINT_LINE;
    core_rec.maint_inval = core_rec.op == NB_OP_MAINT_LINE;

    wb_rec       = '0;
    wb_rec.op    = any_wb_notice ? NB_OP_EVICT_NOTICE : NB_OP_WRITE_BACK;
    wb_rec.src   = NB_SRC_CORE;
    wb_rec.line  = line_of(any_wb_line);
    wb_rec.core  = nb_core_t'(any_wb_core);
    wb_rec.dirty = !any_wb_notice;
  end

  nb_trk_t mshr_pick;
  assign mshr_pick = nb_trk_t'(any_mshr);

  assign arb_trk_alloc_p0      = rst_n && any_issue && any_issue_kind == IssueAlloc;
  assign arb_trk_alloc_id_p0   = mshr_pick;
  assign arb_trk_alloc_rec_p0  = core_rec;
  assign arb_trk_pass_grant_p0 = rst_n && any_issue && any_issue_kind == IssueGrant;
  assign arb_trk_pass_id_p0    = any_grant_id;
  assign arb_trk_spare_take_p0 = rst_n && any_issue && any_spare;
  assign arb_trk_spare_id_p0   = trk_arb_spare_id;

  assign ing_trk_wbb_alloc     = rst_n && any_wb_alloc;
  assign ing_trk_wbb_rec       = wb_rec;
  assign ing_trk_wbb_ready     = rst_n && any_wb_ready;
  assign ing_trk_wbb_ready_id  = nb_trk_t'(NB_MSHRS) + nb_trk_t'(any_wb_ready_wbb);

  always_comb begin
    assume (any_issue_kind <= IssueSetway);
    assume (any_mshr < NB_MSHRS && any_wb_ready_wbb < NB_WBBS);
    if (arb_trk_alloc_p0) assume (trk_arb_mshr_free[mshr_pick]);
    if (arb_trk_pass_grant_p0) begin
      assume (any_grant_id < nb_trk_t'(NT));
      assume (trk_arb_pass_req[any_grant_id]);
    end
    if (arb_trk_spare_take_p0) begin
      assume (trk_arb_spare_avail);
      assume (!(ing_trk_wbb_alloc && trk_ing_wbb_id == trk_arb_spare_id));
    end
    if (ing_trk_wbb_alloc) assume (trk_ing_wbb_avail);
    if (ing_trk_wbb_ready) assume (wb_wait_q[ing_trk_wbb_ready_id]);
  end

  always_comb begin
    p0          = '0;
    p0.valid    = rst_n && any_issue;
    p0.kind     = any_issue_kind;
    p0.spare    = arb_trk_spare_take_p0;
    p0.spare_id = trk_arb_spare_id;
    case (any_issue_kind)
      IssueAlloc: begin
        p0.trk  = mshr_pick;
        p0.line = core_rec.line;
        p0.op   = core_rec.op;
      end
      IssueGrant: begin
        p0.trk    = any_grant_id;
        p0.line   = trk_arb_pass[any_grant_id].line;
        p0.op     = trk_arb_pass[any_grant_id].op;
        p0.repass = trk_arb_pass[any_grant_id].in_cam;
      end
      default: begin
        p0.line = line_of(any_line);
        p0.op   = NB_OP_MAINT_SETWAY;
      end
    endcase
  end

  // P1 outcome: a set conflict with P2 to P5 squashes, a stale re-pass
  // squashes, a CAM hit links unless the tail can forward to a read
  logic           p1_conflict;
  logic           p1_tracked;
  nb_p1_outcome_e p1_outcome;
  logic           p1_fwd;

  assign p1_tracked  = p1_q.valid && p1_q.kind != IssueSetway;
  assign p1_conflict = (p2_q.valid && set_of(p2_q.line) == set_of(p1_q.line)) ||
                       (p3_q.valid && set_of(p3_q.line) == set_of(p1_q.line)) ||
                       (p4_q.valid && set_of(p4_q.line) == set_of(p1_q.line)) ||
                       (p5_q.valid && set_of(p5_q.line) == set_of(p1_q.line));

  always_comb begin
    p1_fwd     = 1'b0;
    p1_outcome = NB_P1_PROCEED;
    if (p1_conflict || (p1_q.kind == IssueGrant && trk_pipe_stale_p1)) begin
      p1_outcome = NB_P1_SQUASH;
    end else if (p1_tracked && !p1_q.repass && trk_pipe_cam_hit_p1) begin
      if (any_fwd && trk_pipe_cam_fwd_p1 &&
          (p1_q.op == NB_OP_READ_SHARED || p1_q.op == NB_OP_READ_UNIQUE)) begin
        p1_fwd = 1'b1;
      end else begin
        p1_outcome = NB_P1_LINK;
      end
    end
  end

  assign pipe_trk_cam_valid_p1 = p1_tracked && !p1_q.repass;
  assign pipe_trk_cam_line_p1  = p1_q.line;
  assign pipe_trk_cam_id_p1    = p1_q.trk;
  assign pipe_all_p1_valid     = p1_q.valid;

  always_comb begin
    pipe_all_p1_result                = '0;
    pipe_all_p1_result.outcome        = p1_outcome;
    pipe_all_p1_result.fwd            = p1_fwd;
    pipe_all_p1_result.fwd_wbb        = trk_pipe_cam_tail_p1;
    pipe_all_p1_result.tail           = trk_pipe_cam_tail_p1;
    pipe_all_p1_result.op.op          = p1_q.op;
    pipe_all_p1_result.op.repass      = p1_q.repass;
    pipe_all_p1_result.op.trk         = p1_q.trk;
    pipe_all_p1_result.op.line        = p1_q.line;
    pipe_all_p1_result.op.spare_valid = p1_q.spare;
    pipe_all_p1_result.op.spare_wbb   = p1_q.spare_id;
    pipe_all_p1_result.op.setway      = p1_q.kind == IssueSetway;
    pipe_all_p1_result.op.src         = p1_q.kind == IssueGrant ? NB_SRC_TRACKER : NB_SRC_CORE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_q <= '0;
      p2_q <= '0;
      p3_q <= '0;
      p4_q <= '0;
      p5_q <= '0;
    end else begin
      p1_q       <= p0;
      p2_q       <= p1_outcome == NB_P1_PROCEED ? p1_q : '0;
      p2_q.fwd   <= p1_fwd;
      p2_q.fwd_wbb <= trk_pipe_cam_tail_p1;
      p3_q       <= p2_q;
      p4_q       <= p3_q;
      p5_q       <= p4_q;
    end
  end

  // ---------------------------------------------------------------------
  // P4 plans from the decision table

  localparam nb_core_mask_t Cores = nb_core_mask_t'(2'b11);

  nb_trk_plan_t   plan;
  logic           plan_ok;
  nb_core_mask_t  targets;
  nb_core_mask_t  owner_mask;
  logic           p4_tracked;
  nb_trk_rec_t    victim_rec;
  nb_trk_plan_t   victim_plan;
  nb_line_addr_t  victim_line;

  assign targets    = nb_core_mask_t'(any_targets);
  assign owner_mask = nb_core_mask_t'(1) << any_owner_core;
  assign p4_tracked = p4_q.valid && p4_q.kind != IssueSetway;

  // One row of the decision table for an operation, as the harness draws it
  typedef struct packed {
    logic         ok;
    nb_trk_plan_t plan;
  } plan_row_t;

  function automatic plan_row_t plan_row(nb_pipe_opcode_e op, nb_pipe_opcode_e rec_op,
                                         logic [3:0] flow, logic [1:0] source,
                                         nb_core_mask_t row_targets, nb_core_mask_t row_owner,
                                         logic fwd, nb_trk_t fwd_wbb);
    nb_trk_plan_t plan;
    logic         plan_ok;
    plan    = '0;
    plan_ok = 1'b1;
    case (op)
      NB_OP_READ_SHARED, NB_OP_READ_UNIQUE, NB_OP_UPGRADE: begin
        plan.own_sf       = 1'b1;
        plan.wait_compack = 1'b1;
        plan.send_dat     = 1'b1;
        plan.grant        = NB_MESI_E;
        case (flow)
          // LLC hit, no owner
          4'd0: begin
            plan.snoop_targets = op == NB_OP_READ_SHARED ? '0 : row_targets;
            plan.snoop_op      = NB_SNP_INVALIDATE;
            if (op == NB_OP_READ_SHARED) begin
              plan.send_dat   = 1'b0;
              plan.dat_by_hit = 1'b1;
              plan.grant_c4   = 1'b1;
            end else begin
              plan.bank_read = 1'b1;
              plan.own_llc   = 1'b1;
            end
          end
          // Miss, no owner
          4'd1: begin
            plan.snoop_targets = op == NB_OP_READ_SHARED ? '0 : row_targets;
            plan.snoop_op      = NB_SNP_INVALIDATE;
            plan.mem_read      = 1'b1;
          end
          // Owner supplies the line
          4'd2: begin
            plan.snoop_targets      = row_owner;
            plan.snoop_owner        = 1'b1;
            plan.snoop_op           = op == NB_OP_READ_SHARED ? NB_SNP_SHARED :
                                                                     NB_SNP_INVALIDATE;
            plan.mem_write_if_dirty = op == NB_OP_READ_SHARED;
            plan.grant_m_if_dirty   = op != NB_OP_READ_SHARED;
          end
          // Forward from a draining WBB
          4'd3: begin
            plan_ok       = fwd && op != NB_OP_UPGRADE;
            plan.fwd_valid = 1'b1;
            plan.fwd_wbb   = fwd_wbb;
          end
          // Upgrade from a core in presence
          4'd4: begin
            plan_ok            = op == NB_OP_UPGRADE;
            plan.send_dat      = 1'b0;
            plan.snoop_targets = row_targets;
            plan.snoop_op      = NB_SNP_INVALIDATE;
            plan.send_rsp      = 1'b1;
            plan.rsp_op        = NB_RSP_UPGRADE_GRANT;
          end
          4'd5: begin
            plan        = '0;
            plan.repass = 1'b1;
          end
          default: plan_ok = 1'b0;
        endcase
      end

      NB_OP_ATOMIC, NB_OP_IO_WRITE: begin
        case (flow)
          // Gather the line, modify it, place it by a data pass
          4'd0: begin
            plan.snoop_targets = source == 2'd0 ? row_owner : row_targets;
            plan.snoop_owner   = source == 2'd0;
            plan.snoop_op      = NB_SNP_INVALIDATE;
            plan.bank_read     = source == 2'd1;
            plan.own_llc       = source == 2'd1;
            plan.mem_read      = source == 2'd2;
            plan.modify        = 1'b1;
            plan.data_pass     = 1'b1;
            plan.send_dat      = op == NB_OP_ATOMIC;
            plan_ok            = source != 2'd3 || op == NB_OP_IO_WRITE;
          end
          // Misaligned or reserved atomic
          4'd1: begin
            plan_ok       = op == NB_OP_ATOMIC;
            plan.send_rsp = 1'b1;
            plan.rsp_op   = NB_RSP_ERROR;
          end
          4'd5: plan.repass = 1'b1;
          default: plan_ok = 1'b0;
        endcase
      end

      NB_OP_IO_READ: begin
        plan.io_read = 1'b1;
        case (flow)
          4'd0: begin
            plan.snoop_targets      = row_owner;
            plan.snoop_owner        = 1'b1;
            plan.snoop_op           = NB_SNP_SHARED;
            plan.mem_write_if_dirty = 1'b1;
          end
          4'd1: plan.bank_read = 1'b1;
          4'd2: plan.mem_read = 1'b1;
          default: plan_ok = 1'b0;
        endcase
      end

      NB_OP_MAINT_LINE: begin
        case (flow)
          4'd0: begin
            plan.snoop_targets      = row_targets;
            plan.snoop_op           = NB_SNP_INVALIDATE;
            plan.data_pass_if_dirty = 1'b1;
          end
          4'd1: begin
            plan.bank_read = 1'b1;
            plan.mem_write = 1'b1;
          end
          4'd2: ;
          // Clean with an owner, which may answer from its eviction buffer
          4'd3: begin
            plan.snoop_targets      = row_owner;
            plan.snoop_owner        = 1'b1;
            plan.snoop_op           = NB_SNP_SHARED;
            plan.data_pass_if_dirty = 1'b1;
          end
          // Clean-invalidate with an owner
          4'd4: begin
            plan.snoop_targets      = row_owner;
            plan.snoop_owner        = 1'b1;
            plan.snoop_op           = NB_SNP_INVALIDATE;
            plan.mem_write_if_dirty = 1'b1;
          end
          default: plan_ok = 1'b0;
        endcase
      end

      NB_OP_WRITE_BACK: begin
        plan.send_rsp = 1'b1;
        plan.rsp_op   = NB_RSP_WB_ACK;
        case (flow)
          4'd0: ;
          4'd1: begin
            plan.bank_write = 1'b1;
            plan.own_llc    = 1'b1;
          end
          4'd2: plan.mem_write = 1'b1;
          4'd5: begin
            plan        = '0;
            plan.repass = 1'b1;
          end
          default: plan_ok = 1'b0;
        endcase
      end

      NB_OP_EVICT_NOTICE: begin
        plan.send_rsp = 1'b1;
        plan.rsp_op   = NB_RSP_WB_ACK;
      end

      // The data pass of a line clean only writes memory
      NB_OP_DATA_WRITE: begin
        case (flow)
          4'd0: begin
            plan_ok         = rec_op != NB_OP_MAINT_LINE;
            plan.bank_write = 1'b1;
            plan.own_llc    = 1'b1;
          end
          4'd1: plan.mem_write = 1'b1;
          4'd5: plan.repass = 1'b1;
          default: plan_ok = 1'b0;
        endcase
      end

      // Cleanup and anything else: no further work
      default: ;
    endcase
    return '{ok: plan_ok, plan: plan};
  endfunction

  // Record operation of the tracker at P4
  nb_pipe_opcode_e p4_rec_op;

  always_comb begin
    p4_rec_op = NB_OP_READ_SHARED;
    for (int t = 0; t < NT; t++) begin
      if (p4_q.trk == nb_trk_t'(t)) p4_rec_op = u_dut.u_table.op_q[t];
    end
  end

  always_comb begin
    plan_row_t row;
    row     = plan_row(p4_q.op, p4_rec_op, any_flow, any_source, targets, owner_mask, p4_q.fwd,
                       p4_q.fwd_wbb);
    plan    = row.plan;
    plan_ok = row.ok;
  end

  function automatic nb_trk_plan_t victim_plan_of(logic back_inval, nb_core_mask_t row_targets);
    nb_trk_plan_t plan;
    plan = '0;
    if (back_inval) begin
      plan.snoop_targets      = row_targets;
      plan.snoop_op           = NB_SNP_INVALIDATE;
      plan.data_pass_if_dirty = 1'b1;
    end else begin
      plan.bank_read = 1'b1;
      plan.mem_write = 1'b1;
    end
    return plan;
  endfunction

  // A spare becomes a dirty LLC victim or a back-invalidation of another
  // line in the same set, never of a line whose live tracker owns the way
  always_comb begin
    victim_line = line_of(any_victim_line);
    victim_rec          = '0;
    victim_rec.line     = victim_line;
    victim_rec.op       = any_back_inval ? NB_OP_DATA_WRITE : NB_OP_WRITE_BACK;
    victim_rec.src      = NB_SRC_TRACKER;
    victim_plan         = victim_plan_of(any_back_inval, targets);
  end

  logic victim_ok;
  always_comb begin
    victim_ok = set_of(victim_line) == set_of(p4_q.line) && victim_line != p4_q.line;
    if (any_back_inval) victim_ok = victim_ok && targets != '0;
    for (int t = 0; t < NT; t++) begin
      if (busy_q[t] && line_q[t] == victim_line) begin
        if (any_back_inval && live[t]) victim_ok = 1'b0;
        if (!any_back_inval && owns_llc_q[t]) victim_ok = 1'b0;
      end
    end
  end

  assign pipe_trk_upd_valid_p4     = p4_tracked;
  assign pipe_trk_upd_id_p4        = p4_q.trk;
  assign pipe_trk_upd_plan_p4      = plan;
  assign pipe_trk_alloc_valid_p4   = p4_q.valid && p4_q.spare && any_victim;
  assign pipe_trk_alloc_id_p4      = p4_q.spare_id;
  assign pipe_trk_alloc_rec_p4     = victim_rec;
  assign pipe_trk_alloc_plan_p4    = victim_plan;
  assign pipe_trk_spare_free_p4    = p4_q.valid && p4_q.spare && !any_victim;
  assign pipe_trk_spare_free_id_p4 = p4_q.spare_id;

  always_comb begin
    if (p4_tracked) begin
      assume (plan_ok);
      if (plan.mem_read) assume (!is_wbb(p4_q.trk));
    end
    if (pipe_trk_alloc_valid_p4) assume (victim_ok);
  end

  // ---------------------------------------------------------------------
  // Answers and completions, each only for work that was asked for

  nb_trk_t answer_trk;
  assign answer_trk = any_answer_trk;

  // The copy engine serves one copy at a time
  logic    copy_busy_q;
  nb_trk_t trk_copy_dst_q;

  assign ing_trk_snp_answer_valid        = rst_n && any_answer;
  assign ing_trk_snp_answer.trk          = answer_trk;
  assign ing_trk_snp_answer.core         = nb_core_t'(any_answer_core);
  assign ing_trk_snp_answer.final_shared = any_answer_shared;
  assign ing_trk_snp_answer.has_data     = any_answer_data;
  assign ing_trk_snp_answer.dirty        = any_answer_dirty;
  assign ing_trk_snp_answer.poison       = 1'b0;

  assign ing_trk_ack_valid = rst_n && any_ack;
  assign ing_trk_ack.trk   = any_ack_trk;
  assign ing_trk_ack.core  = any_ack_trk < nb_trk_t'(NT) ? u_dut.rec_core[any_ack_trk] : '0;

  always_comb begin
    for (int b = 0; b < NB_BANKS; b++) begin
      dat_trk_wr_done_valid[b] = 1'b0;
      dat_trk_wr_done_id[b]    = '0;
    end
    dat_trk_wr_done_valid[0] = rst_n && any_bank_write;
    dat_trk_wr_done_id[0]    = any_bank_write_trk;

    for (int k = 0; k < NB_LB_ARRAYS; k++) begin
      lb_trk_done_valid[k] = 1'b0;
      lb_trk_done[k]       = '0;
    end
    lb_trk_done_valid[0]  = rst_n && any_copy_done;
    lb_trk_done[0].trk    = trk_copy_dst_q;
    lb_trk_done[0].src    = NB_LB_SRC_COPY;
    lb_trk_done_valid[1]  = rst_n && any_bank_fill;
    lb_trk_done[1].trk    = any_bank_fill_trk;
    lb_trk_done[1].src    = NB_LB_SRC_BANK;
  end

  assign mem_trk_rd_done_valid  = rst_n && any_rd_done;
  assign mem_trk_rd_done_id     = any_rd_done_trk;
  assign mem_trk_wr_done_valid  = rst_n && any_wr_done;
  assign mem_trk_wr_done_id     = any_wr_done_trk;
  assign egr_trk_dat_done_valid = rst_n && any_dat_done;
  assign egr_trk_dat_done_id    = any_dat_done_trk;
  assign mod_trk_done_valid     = rst_n && any_mod_done;
  assign mod_trk_done_id        = any_mod_done_trk;

  always_comb begin
    if (any_answer) begin
      assume (answer_trk < nb_trk_t'(NT));
      assume (snp_out_q[answer_trk][any_answer_core]);
      if (snp_inv_q[answer_trk][any_answer_core]) assume (!any_answer_shared);
      if (!any_answer_data) assume (!any_answer_dirty);
    end
    if (any_ack) assume (any_ack_trk < nb_trk_t'(NT) && ack_due_q[any_ack_trk]);
    if (any_bank_fill) assume (any_bank_fill_trk < nb_trk_t'(NT) && fill_due_q[any_bank_fill_trk]);
    if (any_bank_write) begin
      assume (any_bank_write_trk < nb_trk_t'(NT) && write_due_q[any_bank_write_trk]);
    end
    if (any_copy_done) assume (copy_busy_q);
    if (any_rd_done) assume (any_rd_done_trk < nb_trk_t'(NT) && rd_out_q[any_rd_done_trk]);
    if (any_wr_done) assume (any_wr_done_trk < nb_trk_t'(NT) && wr_out_q[any_wr_done_trk]);
    if (any_dat_done) assume (any_dat_done_trk < nb_trk_t'(NT) && dat_out_q[any_dat_done_trk]);
    if (any_mod_done) assume (any_mod_done_trk < nb_trk_t'(NB_MSHRS) && mod_out_q[any_mod_done_trk]);
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (any_mod_load[m]) assume (trk_mod_want[m] && !mod_out_q[m]);
      if (any_io_done[m]) assume (trk_io_ready[m]);
    end
  end

  // ---------------------------------------------------------------------
  // Shadow updates

  logic dat_fire;
  logic rsp_fire;
  logic rd_fire;
  logic wr_fire;
  logic copy_fire;
  logic snp_fire;
  nb_trk_t rsp_trk;

  assign dat_fire  = trk_egr_dat_valid && any_dat_ready;
  assign rsp_fire  = trk_egr_rsp_valid && any_rsp_ready;
  assign rd_fire   = trk_mem_rd_valid && any_rd_ready;
  assign wr_fire   = trk_mem_wr_valid && any_wr_ready;
  assign copy_fire = trk_lb_copy_valid && any_copy_ready && !copy_busy_q;
  assign snp_fire  = slice_l2_snp_valid && any_snp_ready;
  assign rsp_trk   = u_dut.rsp_id;

  always_comb begin
    if (trk_lb_copy_valid && any_copy_ready) assume (!copy_busy_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_busy_q    <= 1'b0;
      trk_copy_dst_q <= '0;
      for (int t = 0; t < NT; t++) begin
        busy_q[t]      <= 1'b0;
        line_q[t]      <= '0;
        passed_q[t]    <= 1'b0;
        drain_q[t]     <= 1'b0;
        owns_llc_q[t]  <= 1'b0;
        wb_wait_q[t]   <= 1'b0;
        ack_due_q[t]   <= 1'b0;
        fill_due_q[t]  <= 1'b0;
        write_due_q[t] <= 1'b0;
        rd_out_q[t]    <= 1'b0;
        wr_out_q[t]    <= 1'b0;
        dat_out_q[t]   <= 1'b0;
        mod_out_q[t]   <= 1'b0;
        copy_out_q[t]  <= 1'b0;
        snp_out_q[t]   <= '0;
        snp_inv_q[t]   <= '0;
        upg_rsp_q[t]   <= 1'b0;
        want_ack_q[t]  <= 1'b0;
      end
    end else begin
      if (copy_fire) begin
        copy_busy_q    <= 1'b1;
        trk_copy_dst_q <= trk_lb_copy_dst;
      end else if (any_copy_done) begin
        copy_busy_q <= 1'b0;
      end

      for (int t = 0; t < NT; t++) begin
        logic upd;
        logic made;
        upd  = pipe_trk_upd_valid_p4 && pipe_trk_upd_id_p4 == nb_trk_t'(t);
        made = pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t);

        // Allocation
        if (arb_trk_alloc_p0 && arb_trk_alloc_id_p0 == nb_trk_t'(t)) begin
          busy_q[t] <= 1'b1;
          line_q[t] <= arb_trk_alloc_rec_p0.line;
        end
        if (ing_trk_wbb_alloc && trk_ing_wbb_id == nb_trk_t'(t)) begin
          busy_q[t]    <= 1'b1;
          line_q[t]    <= ing_trk_wbb_rec.line;
          wb_wait_q[t] <= 1'b1;
        end
        if (ing_trk_wbb_ready && ing_trk_wbb_ready_id == nb_trk_t'(t)) wb_wait_q[t] <= 1'b0;

        // Plans at P4
        if (made) begin
          busy_q[t]     <= 1'b1;
          line_q[t]     <= pipe_trk_alloc_rec_p4.line;
          passed_q[t]   <= 1'b1;
          drain_q[t]    <= !any_back_inval;
          owns_llc_q[t] <= 1'b0;
          fill_due_q[t] <= pipe_trk_alloc_plan_p4.bank_read;
        end
        if (upd && !pipe_trk_upd_plan_p4.repass) begin
          passed_q[t]    <= 1'b1;
          drain_q[t]     <= is_wbb(nb_trk_t'(t)) &&
                            (pipe_trk_upd_plan_p4.mem_write || pipe_trk_upd_plan_p4.bank_write) &&
                            pipe_trk_upd_plan_p4.snoop_targets == '0;
          owns_llc_q[t]  <= pipe_trk_upd_plan_p4.own_llc;
          if (pipe_trk_upd_plan_p4.bank_read) fill_due_q[t] <= 1'b1;
          if (pipe_trk_upd_plan_p4.bank_write) write_due_q[t] <= 1'b1;
          if (pipe_trk_upd_plan_p4.dat_by_hit && pipe_trk_upd_plan_p4.wait_compack) begin
            ack_due_q[t] <= 1'b1;
          end
          want_ack_q[t] <= pipe_trk_upd_plan_p4.wait_compack;
          upg_rsp_q[t] <= pipe_trk_upd_plan_p4.send_rsp &&
                          pipe_trk_upd_plan_p4.rsp_op == NB_RSP_UPGRADE_GRANT;
        end

        // Completions
        if (any_bank_fill && any_bank_fill_trk == nb_trk_t'(t)) fill_due_q[t] <= 1'b0;
        if (any_bank_write && any_bank_write_trk == nb_trk_t'(t)) write_due_q[t] <= 1'b0;
        if (rd_fire && trk_mem_rd.trk == nb_trk_t'(t)) rd_out_q[t] <= 1'b1;
        if (any_rd_done && any_rd_done_trk == nb_trk_t'(t)) rd_out_q[t] <= 1'b0;
        if (wr_fire && trk_mem_wr.trk == nb_trk_t'(t)) wr_out_q[t] <= 1'b1;
        if (any_wr_done && any_wr_done_trk == nb_trk_t'(t)) wr_out_q[t] <= 1'b0;
        if (dat_fire && trk_egr_dat_hdr.trk == nb_trk_t'(t)) dat_out_q[t] <= 1'b1;
        if (any_dat_done && any_dat_done_trk == nb_trk_t'(t)) begin
          dat_out_q[t] <= 1'b0;
          if (want_ack_q[t]) ack_due_q[t] <= 1'b1;
        end
        if (rsp_fire && rsp_trk == nb_trk_t'(t) && upg_rsp_q[t]) ack_due_q[t] <= 1'b1;
        if (any_ack && any_ack_trk == nb_trk_t'(t)) ack_due_q[t] <= 1'b0;
        if (t < NB_MSHRS) begin
          if (any_mod_load[t]) mod_out_q[t] <= 1'b1;
          if (any_mod_done && any_mod_done_trk == nb_trk_t'(t)) mod_out_q[t] <= 1'b0;
        end
        if (snp_fire && slice_l2_snp_msg.trk == nb_trk_t'(t) && slice_l2_snp_msg.core < 2) begin
          snp_out_q[t][slice_l2_snp_msg.core[0]] <= 1'b1;
          snp_inv_q[t][slice_l2_snp_msg.core[0]] <= slice_l2_snp_msg.op == NB_SNP_INVALIDATE;
        end
        if (any_answer && answer_trk == nb_trk_t'(t)) snp_out_q[t][any_answer_core] <= 1'b0;

        // Retirement
        if (retire[t]) begin
          busy_q[t]     <= 1'b0;
          passed_q[t]   <= 1'b0;
          drain_q[t]    <= 1'b0;
          owns_llc_q[t] <= 1'b0;
          ack_due_q[t]  <= 1'b0;
          upg_rsp_q[t]  <= 1'b0;
          want_ack_q[t] <= 1'b0;
        end
      end

      // Squashed core requests and unused spares go back to the pool
      if (p1_q.valid && p1_q.kind == IssueAlloc && p1_outcome == NB_P1_SQUASH) begin
        busy_q[p1_q.trk] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Cycles in a row in which a retirement candidate is held by a P1 lookup
  // of its line. Only a lookup that links or forwards holds it, and each of
  // those puts another tracker into the chain.

  logic [3:0] retire_hold_q[NT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) retire_hold_q[t] <= '0;
    end else begin
      for (int t = 0; t < NT; t++) begin
        if (u_dut.retire_ok[t] && u_dut.p1_match[t] && !u_dut.p1_squash) begin
          if (retire_hold_q[t] != '1) retire_hold_q[t] <= retire_hold_q[t] + 1'b1;
        end else begin
          retire_hold_q[t] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Reachability of the events the proofs rest on

`ifdef NB_COVER
  logic woke_q;
  logic snooped_retire_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      woke_q           <= 1'b0;
      snooped_retire_q <= 1'b0;
    end else begin
      if (u_dut.ev_unblock != '0) woke_q <= 1'b1;
      for (int t = 0; t < NT; t++) begin
        if (retire[t] && passed_q[t] && snp_inv_q[t] != '0) snooped_retire_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (p1_tracked && p1_outcome == NB_P1_LINK);
      cover (p1_fwd);
      cover (pipe_trk_alloc_valid_p4 && any_back_inval);
      cover (woke_q && snooped_retire_q);
      cover (live[0] && live[2] && line_q[0] != line_q[2] && set_of(line_q[0]) == set_of(line_q[2]));
      cover (retire_hold_q[0] == 4'd3);
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Line rule: at most one live tracker per line. The line proof asserts it
  // with the chain invariants below, and the other runs take all of them as
  // proved lemmas, in the same words.

`ifdef NB_PROVE_LINE
`define NB_LEMMA(expr) assert (expr)
`else
`define NB_LEMMA(expr) assume (expr)
`endif

  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int i = 0; i < NT; i++) begin
      for (int j = i + 1; j < NT; j++) begin
        if (live[i] && live[j] && line_q[i] == line_q[j]) line_shared = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) line_rule : `NB_LEMMA(!line_shared);
  end

  // Retirement hold, at most one cycle per other tracker
  for (genvar t = 0; t < NT; t++) begin : g_hold
    always_ff @(posedge clk) begin
      if (rst_n) retire_hold : `NB_LEMMA(retire_hold_q[t] < NT);
    end
  end

  // ---------------------------------------------------------------------
  // Chain invariants. The line rule is not inductive on its own, so these
  // describe the chains and the harness around them for k-induction.

  nb_trk_vec_t in_cam;
  nb_trk_vec_t blocked;
  nb_trk_vec_t succ_valid;
  nb_trk_vec_t dut_passed;
  nb_trk_vec_t trail;
  nb_trk_vec_t wbb_drains;

  assign in_cam     = u_dut.in_cam;
  assign blocked    = u_dut.blocked;
  assign succ_valid = u_dut.succ_valid;
  assign dut_passed = u_dut.passed;
  assign trail      = u_dut.trail;
  assign wbb_drains = u_dut.u_table.drain_q | (u_dut.u_table.drain_cond_q & u_dut.u_table.dirty_q);

  // Links as a matrix: link[p][s] when s follows p
  logic [NT-1:0] link [NT];
  logic [NT-1:0] ahead[NT];
  logic [2:0]    preds[NT];

  always_comb begin
    for (int p = 0; p < NT; p++) begin
      for (int s = 0; s < NT; s++) link[p][s] = succ_valid[p] && u_dut.succ[p] == nb_trk_t'(s);
    end
    for (int s = 0; s < NT; s++) begin
      preds[s] = '0;
      for (int p = 0; p < NT; p++) preds[s] += 3'(link[p][s]);
    end
    // ahead[i][j]: i is in front of j in the same chain, within NT links
    for (int i = 0; i < NT; i++) ahead[i] = link[i];
    for (int k = 1; k < NT; k++) begin
      for (int i = 0; i < NT; i++) begin
        for (int m = 0; m < NT; m++) if (ahead[i][m]) ahead[i] = ahead[i] | link[m];
      end
    end
  end

  // Other trackers in the chain of a tracker's line
  logic [2:0] others[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      others[t] = '0;
      for (int j = 0; j < NT; j++) begin
        if (j != t && in_cam[j] && u_dut.line[j] == u_dut.line[t]) others[t] += 3'd1;
      end
    end
  end

  // Operations between P1 and P4 that hold a tracker
  logic inflight[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      inflight[t] = (p2_q.valid && p2_q.kind != IssueSetway && p2_q.trk == nb_trk_t'(t)) ||
                    (p3_q.valid && p3_q.kind != IssueSetway && p3_q.trk == nb_trk_t'(t)) ||
                    (p4_q.valid && p4_q.kind != IssueSetway && p4_q.trk == nb_trk_t'(t));
    end
  end

  // Pipe stages that hold a tracker or a spare
  function automatic logic holds(stage_t stage, int t);
    return stage.valid && stage.kind != IssueSetway && stage.trk == nb_trk_t'(t);
  endfunction

  function automatic logic holds_spare(stage_t stage, int t);
    return stage.valid && stage.spare && stage.spare_id == nb_trk_t'(t);
  endfunction

  logic [2:0] stages_of[NT];
  logic [2:0] spares_of[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      stages_of[t] = 3'(holds(p1_q, t)) + 3'(holds(p2_q, t)) + 3'(holds(p3_q, t)) +
                     3'(holds(p4_q, t));
      spares_of[t] = 3'(holds_spare(p1_q, t)) + 3'(holds_spare(p2_q, t)) +
                     3'(holds_spare(p3_q, t)) + 3'(holds_spare(p4_q, t));
    end
  end

  function automatic logic sets_apart(stage_t a, stage_t b);
    return !(a.valid && b.valid && set_of(a.line) == set_of(b.line));
  endfunction

  function automatic logic stage_ids_ok(stage_t stage);
    if (!stage.valid) return 1'b1;
    if (stage.kind > IssueSetway) return 1'b0;
    if (stage.kind == IssueAlloc && stage.trk >= nb_trk_t'(NB_MSHRS)) return 1'b0;
    if (stage.kind == IssueGrant && stage.trk >= nb_trk_t'(NT)) return 1'b0;
    if (stage.spare && !is_wbb(stage.spare_id)) return 1'b0;
    return 1'b1;
  endfunction

  // Free WBB views of the allocator
  logic [2:0] wbbs_free;
  always_comb begin
    wbbs_free = '0;
    for (int t = NB_MSHRS; t < NT; t++) wbbs_free += 3'(!u_dut.busy[t]);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      inv_copy_owed : `NB_LEMMA(!copy_busy_q ||
                                (trk_copy_dst_q < nb_trk_t'(NB_MSHRS) &&
                                 u_dut.u_table.copy_need_q[trk_copy_dst_q] &&
                                 u_dut.u_table.copy_issued_q[trk_copy_dst_q] &&
                                 u_dut.fwd_hold[trk_copy_dst_q] &&
                                 !u_dut.in_pipe[trk_copy_dst_q]));
      inv_copy_slot : `NB_LEMMA(!trk_lb_copy_valid ||
                                (trk_lb_copy_dst < nb_trk_t'(NB_MSHRS) &&
                                 u_dut.u_table.copy_need_q[trk_lb_copy_dst] &&
                                 u_dut.u_table.copy_issued_q[trk_lb_copy_dst] &&
                                 u_dut.fwd_hold[trk_lb_copy_dst] &&
                                 !u_dut.in_pipe[trk_lb_copy_dst] &&
                                 !(copy_busy_q && trk_copy_dst_q == trk_lb_copy_dst)));
      inv_free_count : `NB_LEMMA(32'(u_dut.u_alloc.wbb_cnt_q) == 32'(wbbs_free));
      inv_ing_free : `NB_LEMMA(!trk_ing_wbb_avail ||
                               (is_wbb(trk_ing_wbb_id) && !u_dut.busy[trk_ing_wbb_id]));
      inv_spare_free : `NB_LEMMA(!trk_arb_spare_avail ||
                                 (is_wbb(trk_arb_spare_id) && !u_dut.busy[trk_arb_spare_id]));
      inv_ids_apart : `NB_LEMMA(!(trk_ing_wbb_avail && trk_arb_spare_avail) ||
                                trk_ing_wbb_id != trk_arb_spare_id);
      inv_ids_1 : `NB_LEMMA(stage_ids_ok(p1_q));
      inv_ids_2 : `NB_LEMMA(stage_ids_ok(p2_q));
      inv_ids_3 : `NB_LEMMA(stage_ids_ok(p3_q));
      inv_ids_4 : `NB_LEMMA(stage_ids_ok(p4_q));
      inv_sets_23 : `NB_LEMMA(sets_apart(p2_q, p3_q));
      inv_sets_24 : `NB_LEMMA(sets_apart(p2_q, p4_q));
      inv_sets_25 : `NB_LEMMA(sets_apart(p2_q, p5_q));
      inv_sets_34 : `NB_LEMMA(sets_apart(p3_q, p4_q));
      inv_sets_35 : `NB_LEMMA(sets_apart(p3_q, p5_q));
      inv_sets_45 : `NB_LEMMA(sets_apart(p4_q, p5_q));
    end
  end

  // Passed WBB whose data only drains
  logic drained[NT];
  logic active[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      drained[t] = busy_q[t] && passed_q[t] && drain_q[t];
      active[t]  = live[t] || inflight[t];
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_chain
    always_ff @(posedge clk) begin
      if (rst_n) begin
        inv_busy : `NB_LEMMA(busy_q[t] == (u_dut.busy[t] && !u_dut.spare[t]));
        inv_line : `NB_LEMMA(!busy_q[t] || line_q[t] == u_dut.line[t]);
        inv_cam_busy : `NB_LEMMA(!in_cam[t] || busy_q[t]);
        inv_passed_cam : `NB_LEMMA(!passed_q[t] || in_cam[t]);
        inv_dut_passed : `NB_LEMMA(!dut_passed[t] || passed_q[t]);
        inv_drain_wbb : `NB_LEMMA(!drain_q[t] || (passed_q[t] && is_wbb(nb_trk_t'(t))));
        inv_wbb_drain : `NB_LEMMA(!(is_wbb(nb_trk_t'(t)) && dut_passed[t]) ||
                                drain_q[t] == wbb_drains[t]);
        inv_succ : `NB_LEMMA(!succ_valid[t] || (in_cam[t] && u_dut.succ[t] < nb_trk_t'(NT) &&
                                                u_dut.succ[t] != nb_trk_t'(t)));
        inv_succ_same : `NB_LEMMA(!succ_valid[t] || u_dut.succ[t] >= nb_trk_t'(NT) ||
                                (in_cam[u_dut.succ[t]] && blocked[u_dut.succ[t]] &&
                                 u_dut.line[u_dut.succ[t]] == u_dut.line[t]));
        inv_blocked_pred : `NB_LEMMA(!blocked[t] || (in_cam[t] && preds[t] == 3'd1));
        inv_one_pred : `NB_LEMMA(preds[t] <= 3'd1);
        inv_acyclic : `NB_LEMMA(!ahead[t][t]);
        inv_in_pipe : `NB_LEMMA(stages_of[t] == (u_dut.in_pipe[t] ? 3'd1 : 3'd0));
        inv_spare : `NB_LEMMA(spares_of[t] == (u_dut.spare[t] ? 3'd1 : 3'd0));
        inv_spare_busy : `NB_LEMMA(!u_dut.spare[t] || (u_dut.busy[t] && is_wbb(nb_trk_t'(t))));
        inv_p1_repass : `NB_LEMMA(!holds(p1_q, t) || (busy_q[t] && p1_q.repass == in_cam[t] &&
                                                    p1_q.line == line_q[t]));
        inv_stage_line2 : `NB_LEMMA(!holds(p2_q, t) || p2_q.line == line_q[t]);
        inv_stage_line3 : `NB_LEMMA(!holds(p3_q, t) || p3_q.line == line_q[t]);
        inv_stage_line4 : `NB_LEMMA(!holds(p4_q, t) || p4_q.line == line_q[t]);
        inv_idle : `NB_LEMMA(busy_q[t] || !(u_dut.pass_req[t] || u_dut.waiting[t] || in_cam[t] ||
                                          blocked[t] || succ_valid[t] || u_dut.pinned[t] ||
                                          u_dut.fwd_hold[t] || u_dut.in_pipe[t] || trail[t] ||
                                          u_dut.u_table.retry_q[t] ||
                                          u_dut.u_table.data_wait_q[t] ||
                                          u_dut.u_table.planned_q[t] ||
                                          u_dut.u_table.cleanup_q[t] ||
                                          u_dut.u_table.dpass_need_q[t] ||
                                          u_dut.u_table.dpass_cond_q[t] ||
                                          u_dut.u_table.dirty_q[t]));
        inv_data_wait : `NB_LEMMA(!u_dut.u_table.data_wait_q[t] ||
                                (!in_cam[t] && !passed_q[t] && !u_dut.in_pipe[t] &&
                                 !u_dut.pass_req[t] && !u_dut.waiting[t] &&
                                 !u_dut.u_table.retry_q[t] && !u_dut.u_table.cleanup_q[t] &&
                                 !u_dut.u_table.dpass_need_q[t] &&
                                 !u_dut.u_table.dpass_cond_q[t] && !u_dut.u_table.dirty_q[t]));
        inv_wb_no_dpass : `NB_LEMMA(!(u_dut.pass_op[t] inside {NB_OP_WRITE_BACK, NB_OP_EVICT_NOTICE}) ||
                                    !(u_dut.u_table.dpass_need_q[t] ||
                                      u_dut.u_table.dpass_cond_q[t] ||
                                      u_dut.u_table.cleanup_q[t] ||
                                      u_dut.u_snoop.left_q[t] != '0 ||
                                      u_dut.u_table.snp_wait_q[t] != '0));
        inv_wbb_no_cleanup : `NB_LEMMA(!is_wbb(nb_trk_t'(t)) || !u_dut.u_table.cleanup_q[t]);
        inv_dpass_no_cleanup : `NB_LEMMA(!(u_dut.pass_req[t] || u_dut.waiting[t] ||
                                           u_dut.in_pipe[t] || u_dut.u_table.retry_q[t]) ||
                                         u_dut.pass_op[t] != NB_OP_DATA_WRITE ||
                                         !u_dut.u_table.cleanup_q[t]);
        inv_ask_no_snoop : `NB_LEMMA(!(u_dut.pass_req[t] || u_dut.waiting[t] ||
                                       u_dut.in_pipe[t] || u_dut.u_table.retry_q[t]) ||
                                     (u_dut.u_snoop.left_q[t] == '0 &&
                                      u_dut.u_table.snp_wait_q[t] == '0));
        inv_wbb_snoop_inv : `NB_LEMMA(!is_wbb(nb_trk_t'(t)) ||
                                      (u_dut.u_snoop.left_q[t] == '0 &&
                                       u_dut.u_table.snp_wait_q[t] == '0) ||
                                      u_dut.u_table.snoop_inv_q[t]);
        inv_copy_need : `NB_LEMMA(!u_dut.u_table.copy_need_q[t] ||
                                  (u_dut.fwd_hold[t] && !u_dut.in_pipe[t]));
        inv_trail_needed : `NB_LEMMA(!(succ_valid[t] && u_dut.succ[t] < nb_trk_t'(NT) &&
                                       dut_passed[u_dut.succ[t]] && !trail[u_dut.succ[t]]) ||
                                     trail[t]);
        inv_pinned_trail : `NB_LEMMA(!(u_dut.pinned[t] && succ_valid[t] &&
                                       u_dut.succ[t] < nb_trk_t'(NT) &&
                                       dut_passed[u_dut.succ[t]]) || trail[t]);
        inv_pinned_head : `NB_LEMMA(!u_dut.pinned[t] || (dut_passed[t] && drained[t] && !blocked[t]));
        inv_unpassed_clean : `NB_LEMMA(passed_q[t] ||
                                       !(u_dut.u_table.dpass_need_q[t] ||
                                         u_dut.u_table.dpass_cond_q[t] ||
                                         u_dut.u_table.cleanup_q[t] ||
                                         u_dut.u_table.dirty_q[t] ||
                                         u_dut.u_snoop.left_q[t] != '0 ||
                                         u_dut.u_table.snp_wait_q[t] != '0));
        inv_ask_out : `NB_LEMMA(!(u_dut.pass_req[t] || u_dut.waiting[t] ||
                                u_dut.u_table.retry_q[t]) || !u_dut.in_pipe[t]);
        inv_ask_one : `NB_LEMMA(!(u_dut.pass_req[t] && u_dut.waiting[t]) &&
                              !(u_dut.u_table.retry_q[t] &&
                                (u_dut.pass_req[t] || u_dut.waiting[t])));
        inv_waiting : `NB_LEMMA(!u_dut.waiting[t] || blocked[t]);
        inv_dpass_taken : `NB_LEMMA(!(u_dut.pass_req[t] || u_dut.waiting[t] || u_dut.in_pipe[t] ||
                                      u_dut.u_table.retry_q[t]) ||
                                    u_dut.pass_op[t] == NB_OP_CLEANUP ||
                                    !(u_dut.u_table.dpass_need_q[t] ||
                                      u_dut.u_table.dpass_cond_q[t]));
        inv_ask_head : `NB_LEMMA(!u_dut.pass_req[t] || !blocked[t]);
        inv_retry_cam : `NB_LEMMA(!u_dut.u_table.retry_q[t] || in_cam[t]);
        inv_snp_busy : `NB_LEMMA(u_dut.u_snoop.busy_q[t] == (u_dut.u_snoop.left_q[t] != '0));
        inv_snp_idle : `NB_LEMMA((busy_q[t] && !drained[t]) ||
                               (u_dut.u_snoop.left_q[t] == '0 && u_dut.u_table.snp_wait_q[t] == '0));
        inv_planned_cam : `NB_LEMMA(!u_dut.u_table.planned_q[t] || in_cam[t]);
        inv_fwd_2 : `NB_LEMMA(!holds(p2_q, t) || (p2_q.fwd == u_dut.fwd_hold[t] &&
                                                  (!p2_q.fwd || p2_q.fwd_wbb == u_dut.fwd_src[t])));
        inv_fwd_3 : `NB_LEMMA(!holds(p3_q, t) || (p3_q.fwd == u_dut.fwd_hold[t] &&
                                                  (!p3_q.fwd || p3_q.fwd_wbb == u_dut.fwd_src[t])));
        inv_fwd_4 : `NB_LEMMA(!holds(p4_q, t) || (p4_q.fwd == u_dut.fwd_hold[t] &&
                                                  (!p4_q.fwd || p4_q.fwd_wbb == u_dut.fwd_src[t])));
        inv_op_1 : `NB_LEMMA(!holds(p1_q, t) || p1_q.op == u_dut.pass_op[t]);
        inv_op_2 : `NB_LEMMA(!holds(p2_q, t) || p2_q.op == u_dut.pass_op[t]);
        inv_op_3 : `NB_LEMMA(!holds(p3_q, t) || p3_q.op == u_dut.pass_op[t]);
        inv_op_4 : `NB_LEMMA(!holds(p4_q, t) || p4_q.op == u_dut.pass_op[t]);
        inv_wbb_op : `NB_LEMMA(!(is_wbb(nb_trk_t'(t)) && busy_q[t]) ||
                             u_dut.pass_op[t] inside {NB_OP_WRITE_BACK, NB_OP_EVICT_NOTICE,
                                                      NB_OP_DATA_WRITE, NB_OP_CLEANUP});
        inv_wbb_cond : `NB_LEMMA(!is_wbb(nb_trk_t'(t)) || !u_dut.u_table.drain_cond_q[t]);
        inv_drained_quiet : `NB_LEMMA(!drained[t] ||
                                    !(u_dut.pass_req[t] || u_dut.waiting[t] || u_dut.in_pipe[t] ||
                                      u_dut.u_table.retry_q[t] || u_dut.u_table.cleanup_q[t] ||
                                      u_dut.u_table.dpass_need_q[t] ||
                                      u_dut.u_table.dpass_cond_q[t]));
        inv_inflight_blocked : `NB_LEMMA(!(inflight[t] && blocked[t]) || u_dut.fwd_hold[t]);
        inv_hold : `NB_LEMMA(retire_hold_q[t] <= 4'(others[t]));
        inv_trail : `NB_LEMMA(!trail[t] || (succ_valid[t] && u_dut.succ[t] < nb_trk_t'(NT) &&
                                          passed_q[u_dut.succ[t]]));
        inv_fwd_hold : `NB_LEMMA(!u_dut.fwd_hold[t] ||
                               (t < NB_MSHRS && in_cam[t] && blocked[t] &&
                                is_wbb(u_dut.fwd_src[t]) && u_dut.pinned[u_dut.fwd_src[t]] &&
                                link[u_dut.fwd_src[t]][t]));
        inv_pinned : `NB_LEMMA(!u_dut.pinned[t] || (is_wbb(nb_trk_t'(t)) && succ_valid[t] &&
                                                  u_dut.succ[t] < nb_trk_t'(NT) &&
                                                  u_dut.fwd_hold[u_dut.succ[t]] &&
                                                  u_dut.fwd_src[u_dut.succ[t]] == nb_trk_t'(t)));
        inv_inflight : `NB_LEMMA(!inflight[t] || (in_cam[t] && busy_q[t] && u_dut.in_pipe[t]));
        inv_passed_front : `NB_LEMMA(!(blocked[t] && (passed_q[t] || inflight[t])) ||
                                   (preds[t] == 3'd1 &&
                                    passed_q[nb_trk_encode(nb_trk_vec_t'(link_to(t)))]));
      end
    end
  end

  function automatic nb_trk_vec_t link_to(int s);
    nb_trk_vec_t v;
    for (int p = 0; p < NT; p++) v[p] = link[p][s];
    return v;
  endfunction

  for (genvar i = 0; i < NT; i++) begin : g_pair
    for (genvar j = 0; j < NT; j++) begin : g_with
      if (i != j) begin : g_other
        always_ff @(posedge clk) begin
          if (rst_n) begin
            inv_one_head : `NB_LEMMA(!(in_cam[i] && in_cam[j] && !blocked[i] && !blocked[j] &&
                                     u_dut.line[i] == u_dut.line[j]));
            inv_one_last : `NB_LEMMA(!(in_cam[i] && in_cam[j] && dut_passed[i] && !trail[i] &&
                                     dut_passed[j] && !trail[j] &&
                                     u_dut.line[i] == u_dut.line[j]));
            inv_last_front : `NB_LEMMA(!(ahead[i][j] && dut_passed[i] && !trail[i] &&
                                       dut_passed[j]) || trail[j]);
            inv_live_first : `NB_LEMMA(!(ahead[i][j] && active[j]) || drained[i]);
          end
        end
      end
    end
  end


  // ---------------------------------------------------------------------
  // Completion bound under a fair environment

`ifdef NB_PROVE_BOUND
  // Wait counters of the environment, each held below its limit
  logic [AgeW-1:0] pass_age_q [NT];
  logic [AgeW-1:0] work_age_q [NT];
  logic [AgeW-1:0] life_age_q [NT];
  logic [AgeW-1:0] ready_age_q;

  logic            env_owes   [NT];

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      env_owes[t] = snp_out_q[t] != '0 || rd_out_q[t] || wr_out_q[t] || dat_out_q[t] ||
                    mod_out_q[t] || ack_due_q[t] || fill_due_q[t] || write_due_q[t] ||
                    wb_wait_q[t] || (t < NB_MSHRS && trk_mod_want[t] && !mod_out_q[t]) ||
                    (t < NB_MSHRS && trk_io_ready[t]) ||
                    (trk_lb_copy_valid && trk_lb_copy_dst == nb_trk_t'(t)) ||
                    (copy_busy_q && trk_copy_dst_q == nb_trk_t'(t));
    end
  end

  // Anything the environment delivered to the tracker this cycle
  logic env_served[NT];
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      env_served[t] = (any_answer && answer_trk == nb_trk_t'(t)) ||
                      (any_ack && any_ack_trk == nb_trk_t'(t)) ||
                      (any_bank_fill && any_bank_fill_trk == nb_trk_t'(t)) ||
                      (any_bank_write && any_bank_write_trk == nb_trk_t'(t)) ||
                      (any_copy_done && trk_copy_dst_q == nb_trk_t'(t)) ||
                      (copy_fire && trk_lb_copy_dst == nb_trk_t'(t)) ||
                      (any_rd_done && any_rd_done_trk == nb_trk_t'(t)) ||
                      (any_wr_done && any_wr_done_trk == nb_trk_t'(t)) ||
                      (any_dat_done && any_dat_done_trk == nb_trk_t'(t)) ||
                      (any_mod_done && any_mod_done_trk == nb_trk_t'(t)) ||
                      (ing_trk_wbb_ready && ing_trk_wbb_ready_id == nb_trk_t'(t)) ||
                      (t < NB_MSHRS && (any_mod_load[t] || any_io_done[t]));
    end
  end

  logic ready_stall;
  assign ready_stall = (slice_l2_snp_valid && !any_snp_ready) ||
                       (trk_mem_rd_valid && !any_rd_ready) ||
                       (trk_mem_wr_valid && !any_wr_ready) ||
                       (trk_lb_copy_valid && !any_copy_ready) ||
                       (trk_egr_dat_valid && !any_dat_ready) ||
                       (trk_egr_rsp_valid && !any_rsp_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_age_q <= '0;
      for (int t = 0; t < NT; t++) begin
        pass_age_q[t] <= '0;
        work_age_q[t] <= '0;
        life_age_q[t] <= '0;
      end
    end else begin
      ready_age_q <= ready_stall ? ready_age_q + 1'b1 : '0;
      for (int t = 0; t < NT; t++) begin
        logic moved;
        moved = p1_q.valid && p1_q.kind != IssueSetway && p1_q.trk == nb_trk_t'(t) &&
                p1_outcome != NB_P1_SQUASH;
        pass_age_q[t] <= trk_arb_pass_req[t] && !moved ? pass_age_q[t] + 1'b1 : '0;
        work_age_q[t] <= env_owes[t] && !env_served[t] ? work_age_q[t] + 1'b1 : '0;
        life_age_q[t] <= busy_q[t] && !u_dut.blocked[t] && !retire[t] ? life_age_q[t] + 1'b1 : '0;
      end
    end
  end

  // The environment answers within its limits and issues a requested pass
  // within GRANT_MAX. A retry waits for another tracker's retirement, which
  // would nest one lifetime in another, so retries are left out here.
  always_comb begin
    assume (ready_age_q < RESP_MAX);
    for (int t = 0; t < NT; t++) begin
      assume (pass_age_q[t] < GRANT_MAX);
      assume (work_age_q[t] < RESP_MAX);
    end
    if (p4_tracked) assume (!plan.repass);
  end

  for (genvar t = 0; t < NT; t++) begin : g_bound
    always_ff @(posedge clk) begin
      if (rst_n) assert (life_age_q[t] < LIFE_MAX);
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Stages that each life enters, against the flows that trk_sum adds up

`ifdef NB_PROVE_LIFE
  nb_trk_flow_pkg::nb_life_t life_q   [NT];
  logic                      planned_q[NT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        life_q[t]    <= '0;
        planned_q[t] <= 1'b0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        logic pass_plan;
        logic made;
        logic fresh;
        pass_plan = u_dut.ev_upd[t] && !pipe_trk_upd_plan_p4.repass;
        made      = u_dut.ev_p4_alloc[t];
        fresh     = u_dut.ev_arb_alloc[t] || u_dut.ev_ing_alloc[t] || u_dut.ev_spare_take[t];
        life_q[t] <= nb_trk_flow_pkg::nb_life_step(
            life_q[t], planned_q[t], fresh,
            u_dut.ev_ing_alloc[t] && ing_trk_wbb_rec.op == NB_OP_WRITE_BACK, pass_plan, made,
            made ? pipe_trk_alloc_plan_p4 : pipe_trk_upd_plan_p4,
            u_dut.ev_rd_load[t] || u_dut.ev_copy_load[t], u_dut.ev_mod_load[t],
            u_dut.ev_dat_load[t], u_dut.ev_rsp_load[t],
            u_dut.rsp_msg[t].op == NB_RSP_UPGRADE_GRANT, u_dut.ev_wr_load[t], u_dut.ev_pin[t]);
        if (fresh) planned_q[t] <= 1'b0;
        else if (pass_plan || made) planned_q[t] <= 1'b1;
      end
    end
  end

  // Decision-table row of each plan of a life, the first and the later one
  typedef struct packed {
    logic            made;
    logic            back_inval;
    nb_pipe_opcode_e op;
    logic [3:0]      flow;
    logic [1:0]      source;
    logic [1:0]      targets;
    logic            owner;
    logic            fwd;
  } life_row_t;

  life_row_t row_q[NT][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        row_q[t][0] <= '0;
        row_q[t][1] <= '0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        life_row_t row;
        row            = '0;
        row.made       = u_dut.ev_p4_alloc[t];
        row.back_inval = any_back_inval;
        row.op         = p4_q.op;
        row.flow       = any_flow;
        row.source     = any_source;
        row.targets    = any_targets;
        row.owner      = any_owner_core;
        row.fwd        = p4_q.fwd;
        if (u_dut.ev_p4_alloc[t]) row_q[t][0] <= row;
        else if (u_dut.ev_upd[t] && !pipe_trk_upd_plan_p4.repass) row_q[t][planned_q[t]] <= row;
      end
    end
  end

  function automatic plan_row_t row_plan(life_row_t row, nb_pipe_opcode_e rec_op);
    if (row.made) begin
      return '{ok: !row.back_inval || row.targets != '0,
               plan: victim_plan_of(row.back_inval, nb_core_mask_t'(row.targets))};
    end
    return plan_row(row.op, rec_op, row.flow, row.source, nb_core_mask_t'(row.targets),
                    nb_core_mask_t'(1) << row.owner, row.fwd, '0);
  endfunction

  // Stages a plan can start, at most once each except the owed ones
  function automatic logic life_allowed(nb_trk_flow_pkg::nb_life_t life, logic half,
                                        nb_trk_plan_t plan, logic mshr, logic wb_data);
    logic [1:0] owed;
    logic       ok;
    owed = 2'(plan.bank_read) + 2'(plan.bank_write) + 2'(plan.io_read) + 2'(wb_data);
    ok   = 1'b1;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_SNOOPS] > 2'(plan.snoop_targets != '0)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_OWED] > owed) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_HIT_ACK] > 2'(plan.dat_by_hit)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_MEM_READ] >
        2'(plan.mem_read || plan.fwd_valid || (plan.snoop_owner && mshr))) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_MODIFY] > 2'(plan.modify && mshr)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_DAT_ACK] > 2'(plan.send_dat && mshr)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_RSP] >
        2'(plan.send_rsp && plan.rsp_op != NB_RSP_UPGRADE_GRANT)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_RSP_ACK] >
        2'(plan.send_rsp && plan.rsp_op == NB_RSP_UPGRADE_GRANT)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_MEM_WRITE] >
        2'(plan.mem_write || plan.mem_write_if_dirty)) ok = 1'b0;
    if (life[half][nb_trk_flow_pkg::NB_STAGE_PINNED] >
        2'(!mshr && (plan.mem_write || plan.bank_write))) ok = 1'b0;
    return ok;
  endfunction

  for (genvar t = 0; t < NT; t++) begin : g_life
    always_ff @(posedge clk) begin
      if (rst_n) life_fits : assert (nb_trk_flow_pkg::nb_life_fits(life_q[t]));
    end
  end

  // The record alone is not inductive, so we also assert that the life
  // still fits once every stage that the tracker table can still start has
  // been entered. An owner's answer brings either a memory read (no data)
  // or a memory write (dirty data), and a data pass brings either a bank
  // write or a memory write, so the four outcomes are checked apart.
  localparam nb_trk_flow_pkg::nb_stage_e StageLater = nb_trk_flow_pkg::NB_STAGE_LATER;

  nb_trk_flow_pkg::nb_life_t life_ahead[NT][4];

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      logic after;
      logic outstanding;
      logic owner_open;
      logic dirty_open;
      logic cleanup_open;
      logic dwrite_open;
      logic later_flight;
      logic dwrite_any;
      logic clean_line;
      logic pin_open;
      logic write_now;
      logic write_dirty;
      after        = life_q[t][0][StageLater] != 2'd0;
      outstanding  = u_dut.u_snoop.left_q[t] != '0 || u_dut.u_table.snp_wait_q[t] != '0;
      owner_open   = t < NB_MSHRS && u_dut.u_table.snoop_owner_q[t] && outstanding;
      dirty_open   = outstanding && u_dut.keep_data[t];
      cleanup_open = u_dut.u_table.cleanup_q[t] || (outstanding && !u_dut.u_table.snoop_inv_q[t]);
      later_flight = planned_q[t] && (u_dut.pass_req[t] || u_dut.waiting[t] || u_dut.in_pipe[t] ||
                                      u_dut.u_table.retry_q[t]);
      clean_line   = u_dut.u_table.op_q[t] == NB_OP_MAINT_LINE;
      pin_open     = is_wbb(nb_trk_t'(t)) && !succ_valid[t] && u_dut.u_table.drain_q[t];
      write_now    = (u_dut.u_table.wr_need_q[t] ||
                      (u_dut.u_table.wr_cond_q[t] && u_dut.u_table.dirty_q[t])) &&
                     !u_dut.u_table.wr_issued_q[t];
      write_dirty  = u_dut.u_table.wr_cond_q[t] && !u_dut.u_table.dirty_q[t] &&
                     !u_dut.u_table.wr_issued_q[t] && dirty_open;

      for (int outcome = 0; outcome < 4; outcome++) begin
        nb_trk_flow_pkg::nb_life_t ahead;
        // An owner that answers without data brings no dirty data
        dwrite_open = u_dut.u_table.dpass_need_q[t] ||
                      (u_dut.u_table.dpass_cond_q[t] &&
                       (u_dut.u_table.dirty_q[t] ||
                        (dirty_open && !(owner_open && outcome[0] == 1'b0))));
        dwrite_any  = dwrite_open || (later_flight && u_dut.pass_op[t] == NB_OP_DATA_WRITE);
        ahead = life_q[t];
        if (u_dut.u_table.rd_need_q[t] && !u_dut.u_table.rd_issued_q[t]) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_MEM_READ);
        end
        if (u_dut.u_table.copy_need_q[t] && !u_dut.u_table.copy_issued_q[t]) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_MEM_READ);
        end
        if (outcome[0] == 1'b0 && owner_open) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_MEM_READ);
        end
        if (u_dut.u_table.mod_need_q[t] && !u_dut.u_table.mod_issued_q[t]) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_MODIFY);
        end
        if (u_dut.u_table.dat_need_q[t] && !u_dut.u_table.dat_issued_q[t]) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_DAT_ACK);
        end
        if (u_dut.u_table.rsp_need_q[t] && !u_dut.u_table.rsp_issued_q[t]) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after,
                                               u_dut.rsp_msg[t].op == NB_RSP_UPGRADE_GRANT ?
                                               nb_trk_flow_pkg::NB_STAGE_RSP_ACK :
                                               nb_trk_flow_pkg::NB_STAGE_RSP);
        end
        if (write_now || (outcome[0] == 1'b1 && write_dirty)) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_MEM_WRITE);
        end
        if (pin_open) ahead = nb_trk_flow_pkg::nb_life_add(ahead, after, nb_trk_flow_pkg::NB_STAGE_PINNED);

        // Later passes and the plan a data pass brings
        if (later_flight) ahead = nb_trk_flow_pkg::nb_life_add(ahead, 1'b0, StageLater);
        if (cleanup_open) ahead = nb_trk_flow_pkg::nb_life_add(ahead, 1'b0, StageLater);
        if (dwrite_open) ahead = nb_trk_flow_pkg::nb_life_add(ahead, 1'b0, StageLater);
        if (dwrite_any) begin
          ahead = nb_trk_flow_pkg::nb_life_add(ahead, 1'b1, outcome[1] || clean_line ?
                                               nb_trk_flow_pkg::NB_STAGE_MEM_WRITE :
                                               nb_trk_flow_pkg::NB_STAGE_OWED);
          if (is_wbb(nb_trk_t'(t)) && !succ_valid[t]) begin
            ahead = nb_trk_flow_pkg::nb_life_add(ahead, 1'b1, nb_trk_flow_pkg::NB_STAGE_PINNED);
          end
        end
        life_ahead[t][outcome] = ahead;
      end
    end
  end

  // Stages other than a WriteBack's data need a plan
  function automatic logic life_empty(nb_trk_flow_pkg::nb_life_t life, int t);
    nb_trk_flow_pkg::nb_life_t rest;
    rest = life;
    rest[0][nb_trk_flow_pkg::NB_STAGE_OWED] = '0;
    return rest == '0 && life[0][nb_trk_flow_pkg::NB_STAGE_OWED] <=
                         2'(is_wbb(nb_trk_t'(t)) && u_dut.pass_op[t] == NB_OP_WRITE_BACK);
  endfunction

  function automatic logic life_pinned(nb_trk_flow_pkg::nb_life_t life);
    return life[0][nb_trk_flow_pkg::NB_STAGE_PINNED] != '0 ||
           life[1][nb_trk_flow_pkg::NB_STAGE_PINNED] != '0;
  endfunction

  logic      after_now[NT];
  logic      snoop_open[NT];
  logic      pass_open[NT];
  life_row_t row_now[NT];
  nb_trk_plan_t plan_now[NT];

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      after_now[t]  = life_q[t][0][StageLater] != '0;
      snoop_open[t] = u_dut.u_snoop.left_q[t] != '0 || u_dut.u_table.snp_wait_q[t] != '0;
      pass_open[t]  = u_dut.pass_req[t] || u_dut.waiting[t] || u_dut.in_pipe[t] ||
                      u_dut.u_table.retry_q[t];
      row_now[t]    = row_q[t][after_now[t]];
      plan_now[t]   = row_plan(row_now[t], u_dut.u_table.op_q[t]).plan;
    end
  end


  function automatic logic one_core(nb_core_mask_t cores);
    return (cores & (cores - 1'b1)) == '0;
  endfunction

  // The tracker file's own copy of P1 matches the pipe model
  always_ff @(posedge clk) begin
    if (rst_n) begin
      life_p1_alloc : assert (u_dut.p1_alloc_q == (p1_q.valid && p1_q.kind == IssueAlloc));
      life_p1_grant : assert (u_dut.p1_grant_q == (p1_q.valid && p1_q.kind == IssueGrant));
      life_p1_id : assert (!(u_dut.p1_alloc_q || u_dut.p1_grant_q) || u_dut.p1_id_q == p1_q.trk);
      life_p1_spare : assert (u_dut.p1_spare_q == (p1_q.valid && p1_q.spare) &&
                              (!u_dut.p1_spare_q || u_dut.p1_spare_id_q == p1_q.spare_id));
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_ahead
    always_ff @(posedge clk) begin
      if (rst_n) begin
        life_ahead_a_bank : assert (nb_trk_flow_pkg::nb_life_fits(life_ahead[t][0]));
        life_ahead_b_bank : assert (nb_trk_flow_pkg::nb_life_fits(life_ahead[t][1]));
        life_ahead_a_mem : assert (nb_trk_flow_pkg::nb_life_fits(life_ahead[t][2]));
        life_ahead_b_mem : assert (nb_trk_flow_pkg::nb_life_fits(life_ahead[t][3]));
        life_planned : assert (!busy_q[t] || planned_q[t] == passed_q[t]);
        life_unplanned : assert (planned_q[t] ||
                                 (life_empty(life_q[t], t) &&
                                  !(u_dut.u_table.rd_need_q[t] || u_dut.u_table.copy_need_q[t] ||
                                    u_dut.u_table.mod_need_q[t] || u_dut.u_table.dat_need_q[t] ||
                                    u_dut.u_table.rsp_need_q[t] || u_dut.u_table.wr_need_q[t] ||
                                    u_dut.u_table.wr_cond_q[t] || u_dut.u_table.drain_q[t] ||
                                    u_dut.u_table.snoop_owner_q[t])));
        life_first : assert (t >= NB_MSHRS ||
                             planned_q[t] == (life_q[t][0][nb_trk_flow_pkg::NB_STAGE_FIRST] != '0));
        life_halves : assert (life_q[t][1] == '0 || life_q[t][0][StageLater] != '0);
        life_write_cond : assert (!u_dut.u_table.wr_cond_q[t] || u_dut.u_table.drain_cond_q[t]);
        life_read_issued : assert (!u_dut.u_table.rd_issued_q[t] || u_dut.u_table.rd_need_q[t]);
        life_modify_issued : assert (!u_dut.u_table.mod_issued_q[t] || u_dut.u_table.mod_need_q[t]);
        life_row_first : assert (!planned_q[t] || row_plan(row_q[t][0], u_dut.u_table.op_q[t]).ok);
        life_row_later : assert (life_q[t][0][StageLater] == '0 || row_plan(row_q[t][1], u_dut.u_table.op_q[t]).ok);
        life_first_half : assert (!planned_q[t] ||
                                  life_allowed(life_q[t], 1'b0, row_plan(row_q[t][0], u_dut.u_table.op_q[t]).plan,
                                               t < NB_MSHRS,
                                               is_wbb(nb_trk_t'(t)) && !row_q[t][0].made &&
                                               row_q[t][0].op == NB_OP_WRITE_BACK));
        life_later_half : assert (life_q[t][0][StageLater] == '0 ||
                                  life_allowed(life_q[t], 1'b1, row_plan(row_q[t][1], u_dut.u_table.op_q[t]).plan,
                                               t < NB_MSHRS, 1'b0));
        life_flag_read : assert (!planned_q[t] || !(u_dut.u_table.rd_need_q[t] && !(plan_now[t].mem_read || plan_now[t].snoop_owner)));
        life_flag_copy : assert (!planned_q[t] || !(u_dut.u_table.copy_need_q[t] && !plan_now[t].fwd_valid));
        life_flag_modify : assert (!planned_q[t] || !(u_dut.u_table.mod_need_q[t] && !plan_now[t].modify));
        life_flag_dat : assert (!planned_q[t] || !(u_dut.u_table.dat_need_q[t] && !plan_now[t].send_dat));
        life_flag_rsp : assert (!planned_q[t] || !(u_dut.u_table.rsp_need_q[t] && !(plan_now[t].send_rsp && u_dut.rsp_msg[t].op == plan_now[t].rsp_op)));
        life_flag_write : assert (!planned_q[t] || !(u_dut.u_table.wr_need_q[t] && !plan_now[t].mem_write));
        life_flag_write_cond : assert (!planned_q[t] || !(u_dut.u_table.wr_cond_q[t] && !plan_now[t].mem_write_if_dirty));
        life_flag_owner : assert (!planned_q[t] || !(u_dut.u_table.snoop_owner_q[t] && !plan_now[t].snoop_owner));
        life_flag_snoop_targets : assert (!planned_q[t] || !(((u_dut.u_snoop.left_q[t] | u_dut.u_table.snp_wait_q[t]) & ~plan_now[t].snoop_targets) != '0));
        life_flag_snoop_kept : assert (!planned_q[t] || !(snoop_open[t] && !u_dut.u_table.snoop_inv_q[t] && plan_now[t].snoop_op == NB_SNP_INVALIDATE));
        life_flag_snoop_inv : assert (!planned_q[t] || !(snoop_open[t] && u_dut.u_table.snoop_inv_q[t] && plan_now[t].snoop_op != NB_SNP_INVALIDATE));
        life_flag_drain : assert (!planned_q[t] || !(u_dut.u_table.drain_q[t] && !(plan_now[t].mem_write || plan_now[t].bank_write)));
        life_flag_dpass : assert (!planned_q[t] || !(u_dut.u_table.dpass_need_q[t] && !plan_now[t].data_pass));
        life_flag_dpass_cond : assert (!planned_q[t] || !(u_dut.u_table.dpass_cond_q[t] && !plan_now[t].data_pass_if_dirty &&
                                                          !row_plan(row_q[t][0], u_dut.u_table.op_q[t]).plan.data_pass_if_dirty));
        life_flag_hit : assert (!planned_q[t] || !(u_dut.u_table.dat_by_hit_q[t] && !plan_now[t].dat_by_hit));
        life_owner_read : assert (!(u_dut.u_table.snoop_owner_q[t] &&
                                    (life_q[t][after_now[t]][nb_trk_flow_pkg::NB_STAGE_MEM_READ] != '0 ||
                                     u_dut.u_table.rd_need_q[t])) ||
                                  (!u_dut.u_table.dirty_q[t] && !snoop_open[t]));
        life_owner_dirty : assert (!(u_dut.u_table.snoop_owner_q[t] && u_dut.u_table.dirty_q[t]) ||
                                   !snoop_open[t]);
        life_owner_write : assert (!(u_dut.u_table.snoop_owner_q[t] &&
                                     life_q[t][after_now[t]][nb_trk_flow_pkg::NB_STAGE_MEM_WRITE] != '0) ||
                                   u_dut.u_table.dirty_q[t]);
        life_snoop_apart : assert ((u_dut.u_snoop.left_q[t] & u_dut.u_table.snp_wait_q[t]) == '0);
        life_flight_quiet : assert (!(planned_q[t] && (u_dut.pass_req[t] || u_dut.waiting[t] ||
                                                       u_dut.in_pipe[t] || u_dut.u_table.retry_q[t])) ||
                                    (!u_dut.u_table.cleanup_q[t] &&
                                     (u_dut.pass_op[t] == NB_OP_CLEANUP ||
                                      !(u_dut.u_table.dpass_need_q[t] ||
                                        u_dut.u_table.dpass_cond_q[t]))));
        life_planned_table : assert (!busy_q[t] || planned_q[t] == u_dut.u_table.planned_q[t] ||
                                     (planned_q[t] && pass_open[t]));
        life_pass_op : assert (!busy_q[t] || u_dut.pass_op[t] == u_dut.u_table.op_q[t] ||
                               (planned_q[t] &&
                                u_dut.pass_op[t] inside {NB_OP_CLEANUP, NB_OP_DATA_WRITE}));
        life_wbb_pass_op : assert (!is_wbb(nb_trk_t'(t)) || u_dut.pass_op[t] != NB_OP_CLEANUP);
        life_rec_op : assert (is_wbb(nb_trk_t'(t)) ?
                              (!busy_q[t] || u_dut.u_table.op_q[t] inside {NB_OP_WRITE_BACK,
                                                                         NB_OP_EVICT_NOTICE,
                                                                         NB_OP_DATA_WRITE}) :
                              u_dut.u_table.op_q[t] inside {NB_OP_READ_SHARED, NB_OP_READ_UNIQUE,
                                                            NB_OP_UPGRADE, NB_OP_ATOMIC,
                                                            NB_OP_IO_WRITE, NB_OP_IO_READ,
                                                            NB_OP_MAINT_LINE});
        life_row_op : assert (!planned_q[t] || row_q[t][0].made ||
                              row_q[t][0].op == u_dut.u_table.op_q[t]);
        life_row_made : assert (!(planned_q[t] && row_q[t][0].made) || is_wbb(nb_trk_t'(t)));
        life_row_later_op : assert (!after_now[t] ||
                                    (!row_q[t][1].made &&
                                     row_q[t][1].op inside {NB_OP_CLEANUP, NB_OP_DATA_WRITE}));
        life_second_pass : assert (!(planned_q[t] && after_now[t] && pass_open[t]) ||
                                   (u_dut.pass_op[t] == NB_OP_DATA_WRITE &&
                                    row_q[t][1].op == NB_OP_CLEANUP));
        life_later_two : assert (life_q[t][0][StageLater] <= 2'd1 ||
                                 (life_q[t][0][StageLater] == 2'd2 &&
                                  row_q[t][1].op == NB_OP_DATA_WRITE));
        life_cleanup_first : assert (!(u_dut.u_table.cleanup_q[t] || snoop_open[t]) ||
                                     !after_now[t]);
        life_dpass_first : assert (!u_dut.u_table.dpass_need_q[t] ||
                                   (!after_now[t] && !u_dut.u_table.cleanup_q[t] &&
                                    !(planned_q[t] && pass_open[t])));
        life_dpass_once : assert (!(u_dut.u_table.dpass_need_q[t] || u_dut.u_table.dpass_cond_q[t]) ||
                                  !((after_now[t] && row_q[t][1].op == NB_OP_DATA_WRITE) ||
                                    (planned_q[t] && pass_open[t] &&
                                     u_dut.pass_op[t] == NB_OP_DATA_WRITE)));
        life_spare : assert (!u_dut.spare[t] || (!planned_q[t] && life_q[t] == '0));
        life_pin_linked : assert (!u_dut.busy[t] || !life_pinned(life_q[t]) || succ_valid[t]);
        life_later_op : assert (!(planned_q[t] && (u_dut.pass_req[t] || u_dut.waiting[t] ||
                                                   u_dut.in_pipe[t] || u_dut.u_table.retry_q[t])) ||
                                u_dut.pass_op[t] inside {NB_OP_CLEANUP, NB_OP_DATA_WRITE});
        life_one_owner : assert (!(t < NB_MSHRS && u_dut.u_table.snoop_owner_q[t]) ||
                                 one_core(u_dut.u_snoop.left_q[t] | u_dut.u_table.snp_wait_q[t]));
      end
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Stages a tracker passes through, priced at the stage bounds that
  // trk_sum adds up

`ifdef NB_PROVE_FLOW
  // Stage bounds of doc/formal.rst, from the same limits as trk_sum
  localparam int unsigned SlotMshrMax = NB_MSHRS * RESP_MAX - 1;
  localparam int unsigned SlotAllMax  = NT * RESP_MAX - 1;
  localparam int unsigned RetireMax   = NB_MSHRS - 1;
  localparam int unsigned SnpMax      = 2 * NT * RESP_MAX;
  localparam int unsigned HoldMax     = NT - 1;

  localparam int unsigned CostFirst    = 4;
  localparam int unsigned CostSnoops   = SnpMax + 2 * RESP_MAX + 1;
  localparam int unsigned CostMemRead  = SlotMshrMax + 2 * RESP_MAX + 1;
  localparam int unsigned CostModify   = 2 * RESP_MAX;
  localparam int unsigned CostDatAck   = CostMemRead + RESP_MAX;
  localparam int unsigned CostRsp      = SlotAllMax + RESP_MAX + 1;
  localparam int unsigned CostRspAck   = CostRsp + RESP_MAX;
  localparam int unsigned CostMemWrite = SlotAllMax + 2 * RESP_MAX + 1;
  localparam int unsigned CostOwed     = RESP_MAX;
  localparam int unsigned CostLater    = GRANT_MAX + 4;
  localparam int unsigned CostPinned   = 3 + CostMemRead + 1;
  localparam int unsigned CostRetire   = 2 * HoldMax + RetireMax + 1;

  // The longest flow of trk_sum at these prices, in the order of nb_stage_e
  localparam nb_trk_flow_pkg::nb_stage_price_t StagePrice = '{
      0,
      CostFirst,
      CostSnoops,
      CostMemRead,
      CostModify,
      CostDatAck,
      CostRsp,
      CostRspAck,
      CostMemWrite,
      CostOwed,
      2 * CostOwed,
      CostLater,
      CostPinned,
      CostRetire
  };
  localparam int unsigned FlowMax = nb_trk_flow_pkg::nb_flow_max(StagePrice);

  logic [AgeW-1:0] budget_q [NT];
  logic            planned_once_q[NT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) begin
        budget_q[t]       <= '0;
        planned_once_q[t] <= 1'b0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        logic                upd;
        logic                made;
        nb_trk_plan_t        stage_plan;
        logic [AgeW-1:0]     cost;
        upd        = u_dut.ev_upd[t] && !pipe_trk_upd_plan_p4.repass;
        made       = u_dut.ev_p4_alloc[t];
        stage_plan = made ? pipe_trk_alloc_plan_p4 : pipe_trk_upd_plan_p4;
        cost       = '0;

        // Plans: the first pass of a tracker allocated at P0 or by
        // write-back intake, or a later pass. A retry is not priced, and the
        // pass after it counts as the one it repeats.
        if (upd || made) begin
          if (upd) cost += AgeW'(planned_once_q[t] ? CostLater : CostFirst);
          if (stage_plan.snoop_targets != '0) cost += AgeW'(CostSnoops);
          if (stage_plan.bank_read) cost += AgeW'(CostOwed);
          if (stage_plan.bank_write) cost += AgeW'(CostOwed);
          if (stage_plan.io_read) cost += AgeW'(CostOwed);
          if (stage_plan.dat_by_hit) cost += AgeW'(2 * CostOwed);
        end

        // Work loaded into the request slots and the modify step
        if (u_dut.ev_rd_load[t] || u_dut.ev_copy_load[t]) cost += AgeW'(CostMemRead);
        if (u_dut.ev_mod_load[t]) cost += AgeW'(CostModify);
        if (u_dut.ev_dat_load[t]) cost += AgeW'(CostDatAck);
        if (u_dut.ev_rsp_load[t]) begin
          cost += AgeW'(u_dut.rsp_msg[t].op == NB_RSP_UPGRADE_GRANT ? CostRspAck : CostRsp);
        end
        if (u_dut.ev_wr_load[t]) cost += AgeW'(CostMemWrite);
        if (u_dut.ev_pin[t]) cost += AgeW'(CostPinned);

        if (u_dut.ev_arb_alloc[t] || u_dut.ev_ing_alloc[t] || u_dut.ev_spare_take[t]) begin
          budget_q[t]       <= AgeW'(CostRetire) +
                               AgeW'(u_dut.ev_ing_alloc[t] && ing_trk_wbb_rec.op == NB_OP_WRITE_BACK ?
                                     CostOwed : 0);
          planned_once_q[t] <= 1'b0;
        end else begin
          budget_q[t] <= budget_q[t] + cost;
          if (upd || made) planned_once_q[t] <= 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_flow
    always_ff @(posedge clk) begin
      if (rst_n) flow_budget : assert (budget_q[t] <= AgeW'(FlowMax));
    end
  end
`endif

endmodule
