// Tracker file: 48 MSHRs, 32 WBBs, the hazard CAM, chains and completion
//
// The tracker table holds the record fields that control reads every cycle,
// each tracker's pending work and its place in the chain of its line. The
// rest of an MSHR's request waits in the request store, and an atomic's
// operands in the modify step's operand store. This module turns the unit
// interfaces into per-tracker events, links and wakes chains, retires one
// MSHR and one WBB per cycle, and hands the requests of all trackers to
// registered round-robin slots. The snoop engine sends the SNPs of all plans.

module nb_trackers
  import nb_pkg::*;
  import nb_trk_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress
    output logic           trk_ing_wbb_avail,
    output nb_trk_t        trk_ing_wbb_id,
    input  logic           ing_trk_wbb_alloc,
    input  nb_trk_rec_t    ing_trk_wbb_rec,
    input  logic           ing_trk_wbb_ready,
    input  nb_trk_t        ing_trk_wbb_ready_id,
    input  logic           ing_trk_snp_answer_valid,
    input  nb_snp_answer_t ing_trk_snp_answer,
    input  logic           ing_trk_ack_valid,
    input  nb_ack_msg_t    ing_trk_ack,
    input  nb_trk_t        ing_trk_snp_query_trk,
    input  nb_core_t       ing_trk_snp_query_core,
    output logic           trk_ing_snp_query_expected,
    output logic           trk_ing_snp_query_data,

    // Arbiter
    output logic               trk_arb_pass_req     [NB_TRACKERS],
    output nb_trk_pass_t       trk_arb_pass         [NB_TRACKERS],
    input  logic               arb_trk_pass_grant_p0,
    input  nb_trk_t            arb_trk_pass_id_p0,
    output logic               trk_arb_mshr_free    [   NB_MSHRS],
    output logic         [6:0] trk_arb_mshr_free_cnt,
    output logic               trk_arb_core_busy    [   NB_CORES],
    output logic               trk_arb_spare_avail,
    output nb_trk_t            trk_arb_spare_id,
    input  logic               arb_trk_alloc_p0,
    input  nb_trk_t            arb_trk_alloc_id_p0,
    input  nb_trk_rec_t        arb_trk_alloc_rec_p0,
    input  logic               arb_trk_spare_take_p0,
    input  nb_trk_t            arb_trk_spare_id_p0,

    // Pipe
    input  logic          pipe_all_p1_valid,
    input  nb_p1_result_t pipe_all_p1_result,
    input  logic          pipe_trk_cam_valid_p1,
    input  nb_line_addr_t pipe_trk_cam_line_p1,
    input  nb_trk_t       pipe_trk_cam_id_p1,
    output logic          trk_pipe_cam_hit_p1,
    output nb_trk_t       trk_pipe_cam_tail_p1,
    output logic          trk_pipe_cam_fwd_p1,
    output logic          trk_pipe_stale_p1,
    output nb_pipe_rec_t  trk_pipe_rec_p1,
    output nb_trk_own_t   trk_pipe_own             [NB_TRACKERS],
    input  logic          pipe_trk_upd_valid_p4,
    input  nb_trk_t       pipe_trk_upd_id_p4,
    input  nb_trk_plan_t  pipe_trk_upd_plan_p4,
    input  logic          pipe_trk_alloc_valid_p4,
    input  nb_trk_t       pipe_trk_alloc_id_p4,
    input  nb_trk_rec_t   pipe_trk_alloc_rec_p4,
    input  nb_trk_plan_t  pipe_trk_alloc_plan_p4,
    input  logic          pipe_trk_spare_free_p4,
    input  nb_trk_t       pipe_trk_spare_free_id_p4,

    // Data array and line buffer
    input  logic        dat_trk_wr_done_valid[    NB_BANKS],
    input  nb_trk_t     dat_trk_wr_done_id   [    NB_BANKS],
    input  logic        lb_trk_done_valid    [NB_LB_ARRAYS],
    input  nb_lb_done_t lb_trk_done          [NB_LB_ARRAYS],
    output logic        trk_lb_copy_valid,
    input  logic        lb_trk_copy_ready,
    output nb_trk_t     trk_lb_copy_src,
    output nb_trk_t     trk_lb_copy_dst,

    // Memory port
    output logic        trk_mem_rd_valid,
    input  logic        mem_trk_rd_ready,
    output nb_mem_req_t trk_mem_rd,
    input  logic        mem_trk_rd_done_valid,
    input  nb_trk_t     mem_trk_rd_done_id,
    input  logic        mem_trk_rd_done_err,
    output logic        trk_mem_wr_valid,
    input  logic        mem_trk_wr_ready,
    output nb_mem_req_t trk_mem_wr,
    input  logic        mem_trk_wr_done_valid,
    input  nb_trk_t     mem_trk_wr_done_id,

    // Egress
    output logic        trk_egr_dat_valid,
    input  logic        egr_trk_dat_ready,
    output nb_dat_hdr_t trk_egr_dat_hdr,
    output logic        trk_egr_dat_poison,
    input  logic        egr_trk_dat_done_valid,
    input  nb_trk_t     egr_trk_dat_done_id,
    output logic        trk_egr_rsp_valid,
    input  logic        egr_trk_rsp_ready,
    output nb_rsp_msg_t trk_egr_rsp,

    // SNP channel
    output logic        slice_l2_snp_valid,
    input  logic        l2_slice_snp_ready,
    output nb_snp_msg_t slice_l2_snp_msg,

    // Registers
    output logic        trk_reg_err_valid[NB_TRK_ERR_SOURCES],
    output nb_err_evt_t trk_reg_err      [NB_TRK_ERR_SOURCES],

    // Maintenance drain
    output nb_trk_vec_t trk_maint_busy,

    // Modify step
    output nb_mshr_vec_t trk_mod_want,
    output nb_mod_ctl_t  trk_mod_payload   [NB_MSHRS],
    input  nb_mshr_vec_t mod_trk_load,
    input  logic         mod_trk_done_valid,
    input  nb_trk_t      mod_trk_done_id,

    // I/O port
    output nb_mshr_vec_t trk_io_ready,
    output nb_mshr_vec_t trk_io_poison,
    input  nb_mshr_vec_t  io_trk_done,
    output nb_mshr_vec_t trk_io_retire
);


  // Tracker state from the table
  nb_trk_vec_t     busy;
  nb_trk_vec_t     spare;
  nb_trk_vec_t     in_pipe;
  nb_trk_vec_t     in_cam;
  nb_trk_vec_t     blocked;
  nb_trk_vec_t     waiting;
  nb_trk_vec_t     succ_valid;
  nb_trk_t         succ            [NB_TRACKERS];
  nb_trk_vec_t     pinned;
  nb_trk_vec_t     fwd_hold;
  nb_trk_t         fwd_src         [NB_TRACKERS];
  nb_trk_vec_t     fwd_release;
  nb_trk_vec_t     passed;
  nb_trk_vec_t     trail;
  nb_pipe_opcode_e rec_op          [NB_TRACKERS];
  nb_core_t        rec_core        [NB_TRACKERS];
  nb_txn_t         rec_txn         [NB_TRACKERS];
  nb_line_addr_t   line            [NB_TRACKERS];
  nb_trk_mshr_view_t mshr_rec      [NB_MSHRS];
  nb_trk_wbb_view_t  wbb_rec       [NB_WBBS];
  nb_trk_vec_t     pass_req;
  nb_pipe_opcode_e pass_op         [NB_TRACKERS];
  nb_trk_own_t     own             [NB_TRACKERS];
  nb_trk_vec_t     retire_ok;
  nb_trk_vec_t     fwd_ok;
  nb_trk_vec_t     snoops_done;
  nb_trk_vec_t     data_ready;
  nb_core_mask_t   snp_wait        [NB_TRACKERS];
  nb_trk_vec_t     keep_data;
  nb_trk_vec_t     ack_expect;
  nb_trk_vec_t     want_rd;
  nb_trk_vec_t     want_copy;
  nb_trk_vec_t     want_dat;
  nb_trk_vec_t     want_rsp;
  nb_trk_vec_t     want_wr;
  nb_trk_t         copy_src        [NB_TRACKERS];
  nb_dat_hdr_t     dat_hdr         [NB_TRACKERS];
  nb_trk_vec_t     dat_poison;
  nb_rsp_msg_t     rsp_msg         [NB_TRACKERS];

  // Events toward the table, one bit per tracker
  nb_trk_vec_t     ev_arb_alloc;
  nb_trk_vec_t     ev_ing_alloc;
  nb_trk_vec_t     ev_ing_ready;
  nb_trk_vec_t     ev_spare_take;
  nb_trk_vec_t     ev_release;
  nb_trk_vec_t     ev_grant;
  nb_trk_vec_t     ev_p1_rearm;
  nb_trk_vec_t     ev_p1_link;
  nb_trk_vec_t     ev_p1_enter;
  nb_trk_vec_t     ev_p1_fwd;
  nb_trk_vec_t     ev_succ_p1;
  nb_trk_vec_t     ev_succ_p4;
  nb_trk_vec_t     ev_pin;
  nb_trk_vec_t     ev_unpin;
  nb_trk_vec_t     ev_upd;
  nb_trk_vec_t     ev_p4_alloc;
  nb_trk_vec_t     ev_displace;
  nb_trk_vec_t     ev_p4_block;
  nb_trk_vec_t     ev_succ_ins;
  nb_trk_vec_t     ev_trail_set;
  nb_trk_vec_t     ev_trail_clr;
  nb_trk_vec_t     ev_unblock;
  nb_trk_vec_t     ev_snp_sent;
  nb_trk_vec_t     ev_answer;
  nb_trk_vec_t     ev_ack;
  nb_trk_vec_t     ev_rd_done;
  nb_trk_vec_t     ev_bank_rd_done;
  nb_trk_vec_t     ev_copy_done;
  nb_trk_vec_t     ev_dat_done;
  nb_trk_vec_t     ev_rsp_fire;
  nb_trk_vec_t     ev_wr_done;
  nb_trk_vec_t     ev_bank_wr_done;
  nb_trk_vec_t     ev_rd_load;
  nb_trk_vec_t     ev_copy_load;
  nb_trk_vec_t     ev_dat_load;
  nb_trk_vec_t     ev_rsp_load;
  nb_trk_vec_t     ev_wr_load;
  nb_trk_t         rsp_id;
  nb_trk_vec_t     want_mod;
  nb_trk_vec_t     io_ready;
  nb_trk_vec_t     ev_mod_load;
  nb_trk_vec_t     ev_mod_done;
  nb_trk_vec_t     ev_io_done;

  // ---------------------------------------------------------------------
  // P0 to P1: which tracker and spare the issued operation holds

  logic            p1_alloc_q;
  logic            p1_grant_q;
  nb_trk_t         p1_id_q;
  logic            p1_spare_q;
  nb_trk_t         p1_spare_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_alloc_q    <= 1'b0;
      p1_grant_q    <= 1'b0;
      p1_id_q       <= '0;
      p1_spare_q    <= 1'b0;
      p1_spare_id_q <= '0;
    end else begin
      p1_alloc_q    <= arb_trk_alloc_p0;
      p1_grant_q    <= arb_trk_pass_grant_p0;
      p1_id_q       <= arb_trk_alloc_p0 ? arb_trk_alloc_id_p0 : arb_trk_pass_id_p0;
      p1_spare_q    <= arb_trk_spare_take_p0;
      p1_spare_id_q <= arb_trk_spare_id_p0;
    end
  end

  // ---------------------------------------------------------------------
  // Hazard CAM

  nb_trk_vec_t p1_match;
  nb_trk_vec_t p4_match;

  nb_trk_cam u_cam (
      .in_cam    (in_cam),
      .succ_valid(succ_valid),
      .fwd_ok    (fwd_ok),
      .line      (line),
      .p1_valid  (pipe_trk_cam_valid_p1),
      .p1_line   (pipe_trk_cam_line_p1),
      .p1_id     (pipe_trk_cam_id_p1),
      .p1_hit    (trk_pipe_cam_hit_p1),
      .p1_tail   (trk_pipe_cam_tail_p1),
      .p1_fwd    (trk_pipe_cam_fwd_p1),
      .p1_match  (p1_match),
      .p4_valid  (pipe_trk_alloc_valid_p4),
      .p4_line   (pipe_trk_alloc_rec_p4.line),
      .p4_id     (pipe_trk_alloc_id_p4),
      .p4_match  (p4_match)
  );

  // ---------------------------------------------------------------------
  // P1 outcome

  logic    p1_own;
  logic    p1_repass;
  logic    p1_squash;
  logic    p1_link;
  logic    p1_proceed;
  logic    p1_free;
  logic    p1_rearm;
  logic    p1_link_new;
  logic    p1_enter;
  logic    p1_fwd;
  logic    p1_spare_release;
  nb_trk_t p1_tail;
  nb_trk_t p1_fwd_wbb;

  // Operations that hold no tracker of ours (scrub, set/way) are ignored
  assign p1_own           = pipe_all_p1_valid && (p1_alloc_q || p1_grant_q);
  assign p1_repass        = p1_grant_q && in_cam[p1_id_q];
  assign p1_squash        = pipe_all_p1_result.outcome == NB_P1_SQUASH;
  assign p1_link          = pipe_all_p1_result.outcome == NB_P1_LINK;
  assign p1_proceed       = pipe_all_p1_result.outcome == NB_P1_PROCEED;
  assign p1_tail          = pipe_all_p1_result.tail;
  assign p1_fwd_wbb       = pipe_all_p1_result.fwd_wbb;

  // A squashed core request gives its MSHR back. A squashed pass asks again,
  // and so does a re-pass that comes back linked, since it is already in its
  // chain.
  assign p1_free          = p1_own && p1_alloc_q && p1_squash;
  assign p1_rearm         = p1_own && p1_grant_q && (p1_squash || (p1_link && p1_repass));
  assign p1_link_new      = p1_own && p1_link && !p1_repass;
  assign p1_enter         = p1_own && !p1_squash && !p1_repass;
  assign p1_fwd           = p1_own && p1_proceed && pipe_all_p1_result.fwd && !p1_repass;

  // A linked operation never reaches P4, so its spare is freed here
  assign p1_spare_release = pipe_all_p1_valid && p1_spare_q && (p1_squash || p1_link);

  assign ev_p1_rearm      = nb_trk_decode(p1_rearm, p1_id_q);
  assign ev_p1_link       = nb_trk_decode(p1_link_new, p1_id_q);
  assign ev_p1_enter      = nb_trk_decode(p1_enter, p1_id_q);
  assign ev_p1_fwd        = nb_trk_decode(p1_fwd, p1_id_q);
  assign ev_pin           = nb_trk_decode(p1_fwd, p1_fwd_wbb);
  assign ev_succ_p1       = nb_trk_decode(p1_link_new, p1_tail) | ev_pin;

  // A re-pass must still head its chain, else P1 turns it into a bubble
  assign trk_pipe_stale_p1 = p1_grant_q && blocked[p1_id_q];

  // ---------------------------------------------------------------------
  // Retirement: one MSHR and one WBB per cycle. A tracker whose line is
  // looked up at P1 waits one cycle, so a chain never gains a member behind
  // a tracker that is leaving. A squashed lookup joins no chain and does not
  // hold it, because squashed requests come back and would otherwise keep a
  // tracker from retiring for as long as its set stays busy.

  nb_trk_vec_t        retire_held;
  nb_mshr_vec_t       retire_mshr;
  nb_wbb_vec_t        retire_wbb;
  logic               retire_mshr_any;
  logic               retire_wbb_any;
  nb_trk_vec_t        retire;
  logic               retire_any;
  logic         [1:0] retire_hist_q;
  logic               retire_recent;

  // The P1 squash arrives late from the pipe, so it only picks between a
  // pick that leaves P1's line out and one that takes every candidate.
  assign retire_held = retire_ok & ~p1_match;

  nb_trk_rr_pick_late #(
      .N(NB_MSHRS)
  ) u_retire_mshr (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_held(retire_held[NB_MSHRS-1:0]),
      .req_all (retire_ok[NB_MSHRS-1:0]),
      .take_all(p1_squash),
      .grant   (retire_mshr),
      .any     (retire_mshr_any)
  );

  nb_trk_rr_pick_late #(
      .N(NB_WBBS)
  ) u_retire_wbb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_held(retire_held[NB_TRACKERS-1:NB_MSHRS]),
      .req_all (retire_ok[NB_TRACKERS-1:NB_MSHRS]),
      .take_all(p1_squash),
      .grant   (retire_wbb),
      .any     (retire_wbb_any)
  );

  assign retire     = {retire_wbb, retire_mshr};
  assign retire_any = retire_mshr_any || retire_wbb_any;

  // A retry re-arms on any retirement from the cycle its pass read the busy
  // ways (P2) onward, which is two cycles before its plan arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_hist_q <= '0;
    end else begin
      retire_hist_q <= {retire_hist_q[0], retire_any};
    end
  end

  assign retire_recent = retire_any || (|retire_hist_q);

  // Wake the successors of the retiring trackers
  logic    wake_mshr_valid;
  logic    wake_wbb_valid;
  nb_trk_t wake_mshr;
  nb_trk_t wake_wbb;

  assign wake_mshr_valid = |(retire_mshr & succ_valid[NB_MSHRS-1:0]);
  assign wake_wbb_valid = |(retire_wbb & succ_valid[NB_TRACKERS-1:NB_MSHRS]);
  assign wake_mshr = succ[nb_trk_encode(nb_trk_vec_t'(retire_mshr))];
  assign wake_wbb = succ[nb_trk_encode({retire_wbb, {NB_MSHRS{1'b0}}})];
  assign ev_unblock = nb_trk_decode(
      wake_mshr_valid, wake_mshr
  ) | nb_trk_decode(
      wake_wbb_valid, wake_wbb
  );

  // ---------------------------------------------------------------------
  // Allocation, P4 and release

  nb_trk_vec_t p4_head_vec;
  logic        p4_head_valid;
  nb_trk_t     p4_head;
  logic        p4_head_retires;
  logic        p4_head_succ_valid;
  nb_trk_t     p4_head_succ;
  nb_trk_vec_t p4_head_next;
  logic        p4_front_valid;
  nb_trk_t     p4_front;

  assign ev_arb_alloc = nb_trk_decode(arb_trk_alloc_p0, arb_trk_alloc_id_p0);
  assign ev_ing_alloc = nb_trk_decode(ing_trk_wbb_alloc, trk_ing_wbb_id);
  assign ev_ing_ready = nb_trk_decode(ing_trk_wbb_ready, ing_trk_wbb_ready_id);
  assign ev_spare_take = nb_trk_decode(arb_trk_spare_take_p0, arb_trk_spare_id_p0);
  assign ev_grant = nb_trk_decode(arb_trk_pass_grant_p0, arb_trk_pass_id_p0);
  assign ev_upd = nb_trk_decode(pipe_trk_upd_valid_p4, pipe_trk_upd_id_p4);
  assign ev_p4_alloc = nb_trk_decode(pipe_trk_alloc_valid_p4, pipe_trk_alloc_id_p4);

  // A tracker created at P4 goes behind the members of its line's chain that
  // have made their pass (live or draining), and in front of the first one
  // that has not. Passed members always form the front of a chain, and the
  // last of them is the one without a passed successor. With none left, it
  // goes in front of the head, or in front of the head's successor when the
  // head retires in this very cycle, and that successor then stays blocked.
  nb_trk_vec_t p4_last_vec;
  logic        p4_last_valid;
  nb_trk_t     p4_last;
  logic        p4_after;

  assign p4_last_vec = p4_match & passed & ~trail & ~retire;
  assign p4_last_valid = |p4_last_vec;
  assign p4_last = nb_trk_encode(p4_last_vec);
  assign p4_after = pipe_trk_alloc_valid_p4 && p4_last_valid;

  // The head is the match that is not blocked. P4's line arrives late, so the
  // head stays one-hot and its retirement and successor are read with AND-OR
  // selects. Only the successor ID for the new tracker needs its encode.
  assign p4_head_vec = p4_match & ~blocked;
  assign p4_head_valid = |p4_head_vec;
  assign p4_head_retires = |(p4_head_vec & retire);
  assign p4_head_succ_valid = |(p4_head_vec & succ_valid);

  always_comb begin
    p4_head_succ = '0;
    for (int t = 0; t < NB_TRACKERS; t++) begin
      p4_head_succ |= succ[t] & {NB_TRK_W{p4_head_vec[t]}};
    end
  end

  assign p4_front_valid = p4_after ? succ_valid[p4_last] :
                                     p4_head_valid && (!p4_head_retires || p4_head_succ_valid);
  assign p4_head = nb_trk_encode(p4_head_vec);
  assign p4_head_next = nb_trk_decode(p4_head_retires && p4_head_succ_valid, p4_head_succ);
  assign p4_front = p4_after ? succ[p4_last] : p4_head_retires ? p4_head_succ : p4_head;
  assign ev_displace = p4_after ? '0 : (p4_head_vec & ~retire) | p4_head_next;
  assign ev_succ_p4 = p4_front_valid ? ev_p4_alloc : '0;
  assign ev_succ_ins = nb_trk_decode(p4_after, p4_last);
  assign ev_p4_block = p4_after ? ev_p4_alloc : '0;

  // A forwarding read's first plan tells its WBB whether a passed tracker
  // now follows it
  logic upd_behind_fwd;

  assign upd_behind_fwd = pipe_trk_upd_valid_p4 && fwd_hold[pipe_trk_upd_id_p4];
  assign ev_trail_set = ev_succ_ins | nb_trk_decode(
      upd_behind_fwd && !pipe_trk_upd_plan_p4.repass, fwd_src[pipe_trk_upd_id_p4]
  );
  assign ev_trail_clr = nb_trk_decode(
      upd_behind_fwd && pipe_trk_upd_plan_p4.repass, fwd_src[pipe_trk_upd_id_p4]
  );

  assign ev_release = retire | nb_trk_decode(
      p1_free, p1_id_q
  ) | nb_trk_decode(
      p1_spare_release, p1_spare_id_q
  ) | nb_trk_decode(
      pipe_trk_spare_free_p4, pipe_trk_spare_free_id_p4
  );

  // ---------------------------------------------------------------------
  // Completion reports and pins. A forwarding read releases its WBB once
  // the copy has read both beats, or when its plan does not forward after
  // all. Copies complete on the MSHR array only, but every report is looked
  // at.

  nb_trk_t     release_id[NB_LB_ARRAYS+1];
  logic        release_ev[NB_LB_ARRAYS+1];
  nb_trk_vec_t unpin_part[NB_LB_ARRAYS+1];

  always_comb begin
    ev_bank_rd_done = '0;
    ev_copy_done    = '0;
    ev_bank_wr_done = '0;
    for (int k = 0; k < NB_LB_ARRAYS; k++) begin
      logic bank_fill;
      logic copy;
      bank_fill = lb_trk_done_valid[k] && lb_trk_done[k].src == NB_LB_SRC_BANK;
      copy      = lb_trk_done_valid[k] && lb_trk_done[k].src == NB_LB_SRC_COPY;
      ev_bank_rd_done |= nb_trk_decode(bank_fill, lb_trk_done[k].trk);
      ev_copy_done |= nb_trk_decode(copy, lb_trk_done[k].trk);
      release_id[k] = lb_trk_done[k].trk;
      release_ev[k] = copy;
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      ev_bank_wr_done |= nb_trk_decode(dat_trk_wr_done_valid[b], dat_trk_wr_done_id[b]);
    end
    release_id[NB_LB_ARRAYS] = pipe_trk_upd_id_p4;
    release_ev[NB_LB_ARRAYS] = pipe_trk_upd_valid_p4;
  end

  always_comb begin
    ev_unpin = '0;
    for (int k = 0; k <= NB_LB_ARRAYS; k++) begin
      logic holder;
      holder        = release_ev[k] && release_id[k] < nb_trk_t'(NB_TRACKERS) &&
                      fwd_release[release_id[k]];
      unpin_part[k] = nb_trk_decode(holder, fwd_src[release_id[k]]);
      ev_unpin |= unpin_part[k];
    end
  end

  assign ev_rd_done  = nb_trk_decode(mem_trk_rd_done_valid, mem_trk_rd_done_id);
  assign ev_wr_done  = nb_trk_decode(mem_trk_wr_done_valid, mem_trk_wr_done_id);
  assign ev_dat_done = nb_trk_decode(egr_trk_dat_done_valid, egr_trk_dat_done_id);
  assign ev_rsp_fire = nb_trk_decode(trk_egr_rsp_valid && egr_trk_rsp_ready, rsp_id);

  // ---------------------------------------------------------------------
  // CompAck and snoop answers, checked against what the tracker expects

  logic          ack_in_range;
  logic          ack_ok;
  logic          answer_in_range;
  logic          answer_ok;
  nb_core_mask_t answer_wait;
  logic          query_in_range;
  nb_core_mask_t query_wait;

  assign ack_in_range = ing_trk_ack.trk < nb_trk_t'(NB_TRACKERS);
  assign ack_ok       = ack_in_range && ack_expect[ing_trk_ack.trk] &&
                        rec_core[ing_trk_ack.trk] == ing_trk_ack.core;
  assign ev_ack = nb_trk_decode(ing_trk_ack_valid && ack_ok, ing_trk_ack.trk);

  assign answer_in_range = ing_trk_snp_answer.trk < nb_trk_t'(NB_TRACKERS);
  assign answer_wait = answer_in_range ? snp_wait[ing_trk_snp_answer.trk] : '0;
  assign answer_ok = answer_wait[ing_trk_snp_answer.core];
  assign ev_answer = nb_trk_decode(ing_trk_snp_answer_valid && answer_ok, ing_trk_snp_answer.trk);

  // Same-cycle query for the ingress before it writes snoop data
  assign query_in_range = ing_trk_snp_query_trk < nb_trk_t'(NB_TRACKERS);
  assign query_wait = query_in_range ? snp_wait[ing_trk_snp_query_trk] : '0;
  assign trk_ing_snp_query_expected = query_wait[ing_trk_snp_query_core];
  assign trk_ing_snp_query_data = trk_ing_snp_query_expected && keep_data[ing_trk_snp_query_trk];

  nb_trk_errors u_errors (
      .clk              (clk),
      .rst_n            (rst_n),
      .ack_err          (ing_trk_ack_valid && !ack_ok),
      .answer_err       (ing_trk_snp_answer_valid && !answer_ok),
      .trk_reg_err_valid(trk_reg_err_valid),
      .trk_reg_err      (trk_reg_err)
  );

  // ---------------------------------------------------------------------
  // Snoop engine, loaded by both P4 ports

  logic          snp_load_valid  [2];
  nb_trk_t       snp_load_id     [2];
  nb_core_mask_t snp_load_targets[2];
  nb_snp_op_e    snp_load_op     [2];
  nb_trk_vec_t   snp_busy;
  logic          snp_sent_valid;
  nb_trk_t       snp_sent_id;
  nb_core_t      snp_sent_core;

  assign snp_load_valid[0]   = pipe_trk_upd_valid_p4;
  assign snp_load_id[0]      = pipe_trk_upd_id_p4;
  assign snp_load_targets[0] = pipe_trk_upd_plan_p4.snoop_targets;
  assign snp_load_op[0]      = pipe_trk_upd_plan_p4.snoop_op;
  assign snp_load_valid[1]   = pipe_trk_alloc_valid_p4;
  assign snp_load_id[1]      = pipe_trk_alloc_id_p4;
  assign snp_load_targets[1] = pipe_trk_alloc_plan_p4.snoop_targets;
  assign snp_load_op[1]      = pipe_trk_alloc_plan_p4.snoop_op;

  nb_snoop_engine u_snoop (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_snp_load_valid  (snp_load_valid),
      .trk_snp_load_id     (snp_load_id),
      .trk_snp_load_targets(snp_load_targets),
      .trk_snp_load_op     (snp_load_op),
      .trk_snp_line        (line),
      .snp_trk_busy        (snp_busy),
      .snp_trk_sent_valid  (snp_sent_valid),
      .snp_trk_sent_id     (snp_sent_id),
      .snp_trk_sent_core   (snp_sent_core),
      .slice_l2_snp_valid  (slice_l2_snp_valid),
      .l2_slice_snp_ready  (l2_slice_snp_ready),
      .slice_l2_snp_msg    (slice_l2_snp_msg)
  );

  assign ev_snp_sent = nb_trk_decode(snp_sent_valid, snp_sent_id);

  // ---------------------------------------------------------------------
  // Tracker table

  nb_trk_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .arb_alloc    (ev_arb_alloc),
      .arb_rec      (arb_trk_alloc_rec_p0),
      .ing_alloc    (ev_ing_alloc),
      .ing_rec      (ing_trk_wbb_rec),
      .ing_ready    (ev_ing_ready),
      .spare_take   (ev_spare_take),
      .release_now  (ev_release),
      .grant        (ev_grant),
      .p1_rearm     (ev_p1_rearm),
      .p1_link      (ev_p1_link),
      .p1_enter     (ev_p1_enter),
      .p1_fwd       (ev_p1_fwd),
      .p1_fwd_wbb   (p1_fwd_wbb),
      .succ_p1      (ev_succ_p1),
      .succ_p1_id   (p1_id_q),
      .succ_p4      (ev_succ_p4),
      .succ_p4_id   (p4_front),
      .pin          (ev_pin),
      .unpin        (ev_unpin),
      .upd          (ev_upd),
      .upd_plan     (pipe_trk_upd_plan_p4),
      .p4_alloc     (ev_p4_alloc),
      .p4_rec       (pipe_trk_alloc_rec_p4),
      .p4_plan      (pipe_trk_alloc_plan_p4),
      .displace     (ev_displace),
      .p4_block     (ev_p4_block),
      .succ_ins     (ev_succ_ins),
      .succ_ins_id  (pipe_trk_alloc_id_p4),
      .trail_set    (ev_trail_set),
      .trail_clr    (ev_trail_clr),
      .unblock      (ev_unblock),
      .retire_any   (retire_any),
      .retire_recent(retire_recent),
      .snp_sent     (ev_snp_sent),
      .snp_sent_core(snp_sent_core),
      .snp_busy     (snp_busy),
      .answer       (ev_answer),
      .answer_msg   (ing_trk_snp_answer),
      .ack          (ev_ack),
      .rd_load      (ev_rd_load),
      .rd_done      (ev_rd_done),
      .bank_rd_done (ev_bank_rd_done),
      .copy_load    (ev_copy_load),
      .copy_done    (ev_copy_done),
      .dat_load     (ev_dat_load),
      .dat_done     (ev_dat_done),
      .rsp_load     (ev_rsp_load),
      .rsp_fire     (ev_rsp_fire),
      .wr_load      (ev_wr_load),
      .wr_done      (ev_wr_done),
      .bank_wr_done (ev_bank_wr_done),
      .mod_load     (ev_mod_load),
      .mod_done     (ev_mod_done),
      .io_done      (ev_io_done),
      .busy         (busy),
      .spare        (spare),
      .in_pipe      (in_pipe),
      .in_cam       (in_cam),
      .blocked      (blocked),
      .waiting      (waiting),
      .succ_valid   (succ_valid),
      .succ         (succ),
      .pinned       (pinned),
      .fwd_hold     (fwd_hold),
      .fwd_src      (fwd_src),
      .fwd_release  (fwd_release),
      .passed       (passed),
      .trail        (trail),
      .rec_op       (rec_op),
      .rec_core     (rec_core),
      .rec_txn      (rec_txn),
      .line         (line),
      .mshr_rec     (mshr_rec),
      .wbb_rec      (wbb_rec),
      .pass_req     (pass_req),
      .pass_op      (pass_op),
      .own          (own),
      .retire_ok    (retire_ok),
      .fwd_ok       (fwd_ok),
      .snoops_done  (snoops_done),
      .data_ready   (data_ready),
      .snp_wait     (snp_wait),
      .keep_data    (keep_data),
      .ack_expect   (ack_expect),
      .want_rd      (want_rd),
      .want_copy    (want_copy),
      .want_dat     (want_dat),
      .want_rsp     (want_rsp),
      .want_wr      (want_wr),
      .want_mod     (want_mod),
      .io_ready     (io_ready),
      .copy_src     (copy_src),
      .dat_hdr      (dat_hdr),
      .dat_poison   (dat_poison),
      .rsp_msg      (rsp_msg)
  );

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) begin
      trk_arb_pass_req[t]    = pass_req[t];
      trk_arb_pass[t].op     = pass_op[t];
      trk_arb_pass[t].line   = line[t];
      trk_arb_pass[t].in_cam = in_cam[t];
      trk_pipe_own[t]        = own[t];
    end
  end

  // ---------------------------------------------------------------------
  // Modify step and I/O port

  assign ev_mod_load = nb_trk_vec_t'(mod_trk_load);
  assign ev_mod_done = nb_trk_decode(mod_trk_done_valid, mod_trk_done_id);
  assign ev_io_done  = nb_trk_vec_t'(io_trk_done);

  // The operands wait in the modify step's own store
  always_comb begin
    for (int m = 0; m < NB_MSHRS; m++) begin
      trk_mod_payload[m].kind         = (rec_op[m] == NB_OP_IO_WRITE) ? NB_MOD_MERGE : NB_MOD_ATOMIC;
      trk_mod_payload[m].full         = (rec_op[m] == NB_OP_IO_WRITE) &&
                                        nb_io_txn_full(rec_txn[m]);
      trk_mod_payload[m].force_poison = dat_poison[m];
      trk_mod_payload[m].beat         = mshr_rec[m].amo_beat;
      trk_mod_payload[m].slot         = nb_io_txn_slot(rec_txn[m]);
    end
  end

  assign trk_mod_want  = want_mod[NB_MSHRS-1:0];
  assign trk_io_ready  = io_ready[NB_MSHRS-1:0];
  assign trk_io_poison = dat_poison[NB_MSHRS-1:0];
  assign trk_io_retire = retire[NB_MSHRS-1:0];

  // ---------------------------------------------------------------------
  // Consumers

  nb_trk_complete u_complete (
      .clk               (clk),
      .rst_n             (rst_n),
      .want_rd           (want_rd),
      .want_copy         (want_copy),
      .want_dat          (want_dat),
      .want_rsp          (want_rsp),
      .want_wr           (want_wr),
      .line              (line),
      .copy_src          (copy_src),
      .dat_hdr           (dat_hdr),
      .dat_poison        (dat_poison),
      .rsp_msg           (rsp_msg),
      .rd_load           (ev_rd_load),
      .copy_load         (ev_copy_load),
      .dat_load          (ev_dat_load),
      .rsp_load          (ev_rsp_load),
      .wr_load           (ev_wr_load),
      .rsp_id            (rsp_id),
      .trk_mem_rd_valid  (trk_mem_rd_valid),
      .mem_trk_rd_ready  (mem_trk_rd_ready),
      .trk_mem_rd        (trk_mem_rd),
      .trk_mem_wr_valid  (trk_mem_wr_valid),
      .mem_trk_wr_ready  (mem_trk_wr_ready),
      .trk_mem_wr        (trk_mem_wr),
      .trk_lb_copy_valid (trk_lb_copy_valid),
      .lb_trk_copy_ready (lb_trk_copy_ready),
      .trk_lb_copy_src   (trk_lb_copy_src),
      .trk_lb_copy_dst   (trk_lb_copy_dst),
      .trk_egr_dat_valid (trk_egr_dat_valid),
      .egr_trk_dat_ready (egr_trk_dat_ready),
      .trk_egr_dat_hdr   (trk_egr_dat_hdr),
      .trk_egr_dat_poison(trk_egr_dat_poison),
      .trk_egr_rsp_valid (trk_egr_rsp_valid),
      .egr_trk_rsp_ready (egr_trk_rsp_ready),
      .trk_egr_rsp       (trk_egr_rsp)
  );

  // ---------------------------------------------------------------------
  // Allocation views

  nb_core_t            mshr_core       [NB_MSHRS];
  nb_mshr_vec_t        mshr_of_core;
  nb_core_mask_t       take_core;
  logic          [1:0] mshr_free_count;
  logic          [1:0] wbb_take_count;
  logic          [1:0] wbb_free_count;
  nb_core_mask_t       core_busy;

  always_comb begin
    for (int m = 0; m < NB_MSHRS; m++) begin
      mshr_core[m]    = rec_core[m];
      mshr_of_core[m] = mshr_rec[m].of_core;
    end
  end

  assign take_core = nb_core_decode(
      arb_trk_alloc_p0 && arb_trk_alloc_rec_p0.src == NB_SRC_CORE, arb_trk_alloc_rec_p0.core
  );
  assign mshr_free_count = 2'(retire_mshr_any) + 2'(p1_free);
  assign wbb_take_count = 2'(ing_trk_wbb_alloc) + 2'(arb_trk_spare_take_p0);
  assign wbb_free_count = 2'(retire_wbb_any) + 2'(p1_spare_release) + 2'(pipe_trk_spare_free_p4);

  nb_trk_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_busy(busy[NB_MSHRS-1:0]),
      .mshr_take(ev_arb_alloc[NB_MSHRS-1:0]),
      .mshr_free(ev_release[NB_MSHRS-1:0]),
      .mshr_free_count(mshr_free_count),
      .mshr_of_core(mshr_of_core),
      .mshr_core(mshr_core),
      .take_core(take_core),
      .wbb_busy(busy[NB_TRACKERS-1:NB_MSHRS]),
      .wbb_take(ev_ing_alloc[NB_TRACKERS-1:NB_MSHRS] | ev_spare_take[NB_TRACKERS-1:NB_MSHRS]),
      .wbb_free(ev_release[NB_TRACKERS-1:NB_MSHRS]),
      .wbb_take_count(wbb_take_count),
      .wbb_free_count(wbb_free_count),
      .mshr_free_cnt(trk_arb_mshr_free_cnt),
      .core_busy(core_busy),
      .ing_avail(trk_ing_wbb_avail),
      .ing_id(trk_ing_wbb_id),
      .spare_avail(trk_arb_spare_avail),
      .spare_id(trk_arb_spare_id)
  );

  assign trk_maint_busy = busy;

  always_comb begin
    for (int m = 0; m < NB_MSHRS; m++) trk_arb_mshr_free[m] = !busy[m];
    for (int c = 0; c < NB_CORES; c++) trk_arb_core_busy[c] = core_busy[c];
  end

  // ---------------------------------------------------------------------
  // Request store and the pipe's record

  nb_core_t cleanup_core[NB_MSHRS];

  always_comb begin
    for (int m = 0; m < NB_MSHRS; m++) cleanup_core[m] = mshr_rec[m].cleanup_core;
  end

  nb_trk_req_store u_req_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arb_trk_alloc_p0     (arb_trk_alloc_p0),
      .arb_trk_alloc_id_p0  (arb_trk_alloc_id_p0),
      .arb_trk_alloc_rec_p0 (arb_trk_alloc_rec_p0),
      .arb_trk_pass_grant_p0(arb_trk_pass_grant_p0),
      .arb_trk_pass_id_p0   (arb_trk_pass_id_p0),
      .p1_alloc_q           (p1_alloc_q),
      .p1_grant_q           (p1_grant_q),
      .p1_id_q              (p1_id_q),
      .rec_op               (rec_op),
      .rec_core             (rec_core),
      .rec_txn              (rec_txn),
      .cleanup_core         (cleanup_core),
      .wbb_rec              (wbb_rec),
      .trk_pipe_rec_p1      (trk_pipe_rec_p1)
  );

endmodule
