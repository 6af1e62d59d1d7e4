// State of all 80 trackers: records, plan progress and chain positions
//
// Each tracker keeps what its latest plan still asks for as pending flags,
// one bit per tracker in a vector, and clears them as completions come in.
// A tracker asks for a pass when its data is in, when it is woken, or when a
// retry, cleanup or data pass is due, and holds the request as waiting while
// a predecessor on its line is in the CAM. It offers itself for retirement
// once nothing is pending and nothing is ahead of it.

module nb_trk_table
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation and release
    input nb_trk_vec_t arb_alloc,
    input nb_trk_rec_t arb_rec,
    input nb_trk_vec_t ing_alloc,
    input nb_trk_rec_t ing_rec,
    input nb_trk_vec_t ing_ready,
    input nb_trk_vec_t spare_take,
    input nb_trk_vec_t release_now,

    // Passes and chains
    input nb_trk_vec_t  grant,
    input nb_trk_vec_t  p1_rearm,
    input nb_trk_vec_t  p1_link,
    input nb_trk_vec_t  p1_enter,
    input nb_trk_vec_t  p1_fwd,
    input nb_trk_t      p1_fwd_wbb,
    input nb_trk_vec_t  succ_p1,
    input nb_trk_t      succ_p1_id,
    input nb_trk_vec_t  succ_p4,
    input nb_trk_t      succ_p4_id,
    input nb_trk_vec_t  pin,
    input nb_trk_vec_t  unpin,
    input nb_trk_vec_t  upd,
    input nb_trk_plan_t upd_plan,
    input nb_trk_vec_t  p4_alloc,
    input nb_trk_rec_t  p4_rec,
    input nb_trk_plan_t p4_plan,
    input nb_trk_vec_t  displace,
    input nb_trk_vec_t  p4_block,
    input nb_trk_vec_t  succ_ins,
    input nb_trk_t      succ_ins_id,
    input nb_trk_vec_t  trail_set,
    input nb_trk_vec_t  trail_clr,
    input nb_trk_vec_t  unblock,
    input logic         retire_any,
    input logic         retire_recent,

    // Snoops and CompAck
    input nb_trk_vec_t    snp_sent,
    input nb_core_t       snp_sent_core,
    input nb_trk_vec_t    snp_busy,
    input nb_trk_vec_t    answer,
    input nb_snp_answer_t answer_msg,
    input nb_trk_vec_t    ack,

    // Consumers
    input nb_trk_vec_t rd_load,
    input nb_trk_vec_t rd_done,
    input nb_trk_vec_t bank_rd_done,
    input nb_trk_vec_t copy_load,
    input nb_trk_vec_t copy_done,
    input nb_trk_vec_t dat_load,
    input nb_trk_vec_t dat_done,
    input nb_trk_vec_t rsp_load,
    input nb_trk_vec_t rsp_fire,
    input nb_trk_vec_t wr_load,
    input nb_trk_vec_t wr_done,
    input nb_trk_vec_t bank_wr_done,

    // Modify step and I/O port
    input nb_trk_vec_t mod_load,
    input nb_trk_vec_t mod_done,
    input nb_trk_vec_t io_done,

    // State seen by the tracker file
    output nb_trk_vec_t       busy,
    output nb_trk_vec_t       spare,
    output nb_trk_vec_t       in_pipe,
    output nb_trk_vec_t       in_cam,
    output nb_trk_vec_t       blocked,
    output nb_trk_vec_t       waiting,
    output nb_trk_vec_t       succ_valid,
    output nb_trk_t           succ       [NB_TRACKERS],
    output nb_trk_vec_t       pinned,
    output nb_trk_vec_t       fwd_hold,
    output nb_trk_t           fwd_src    [NB_TRACKERS],
    output nb_trk_vec_t       fwd_release,
    output nb_trk_vec_t       passed,
    output nb_trk_vec_t       trail,
    output nb_pipe_opcode_e   rec_op     [NB_TRACKERS],
    output nb_core_t          rec_core   [NB_TRACKERS],
    output nb_txn_t           rec_txn    [NB_TRACKERS],
    output nb_line_addr_t     line       [NB_TRACKERS],
    output nb_trk_mshr_view_t mshr_rec   [   NB_MSHRS],
    output nb_trk_wbb_view_t  wbb_rec    [    NB_WBBS],
    output nb_trk_vec_t       pass_req,
    output nb_pipe_opcode_e   pass_op    [NB_TRACKERS],
    output nb_trk_own_t       own        [NB_TRACKERS],
    output nb_trk_vec_t       retire_ok,
    output nb_trk_vec_t       fwd_ok,
    output nb_trk_vec_t       snoops_done,
    output nb_trk_vec_t       data_ready,
    output nb_core_mask_t     snp_wait   [NB_TRACKERS],
    output nb_trk_vec_t       keep_data,
    output nb_trk_vec_t       ack_expect,
    output nb_trk_vec_t       want_rd,
    output nb_trk_vec_t       want_copy,
    output nb_trk_vec_t       want_dat,
    output nb_trk_vec_t       want_rsp,
    output nb_trk_vec_t       want_wr,
    output nb_trk_vec_t       want_mod,
    output nb_trk_vec_t       io_ready,
    output nb_trk_t           copy_src   [NB_TRACKERS],
    output nb_dat_hdr_t       dat_hdr    [NB_TRACKERS],
    output nb_trk_vec_t       dat_poison,
    output nb_rsp_msg_t       rsp_msg    [NB_TRACKERS]
);

  localparam nb_trk_vec_t Mshr = nb_trk_vec_t'({NB_MSHRS{1'b1}});

  // Control state, one bit per tracker
  nb_trk_vec_t       busy_q;
  nb_trk_vec_t       spare_q;
  nb_trk_vec_t       in_pipe_q;
  nb_trk_vec_t       pass_req_q;
  nb_trk_vec_t       waiting_q;
  nb_trk_vec_t       data_wait_q;
  nb_trk_vec_t       in_cam_q;
  nb_trk_vec_t       blocked_q;
  nb_trk_vec_t       succ_valid_q;
  nb_trk_vec_t       pinned_q;
  nb_trk_vec_t       fwd_hold_q;
  nb_trk_vec_t       planned_q;
  nb_trk_vec_t       retry_q;
  nb_trk_vec_t       trail_q;

  // Plan fields still needed after the plan arrives
  nb_trk_vec_t       snoop_inv_q;
  nb_trk_vec_t       snoop_owner_q;
  nb_trk_vec_t       grant_m_q;
  nb_trk_vec_t       grant_c4_q;
  nb_trk_vec_t       poison_q;
  nb_trk_vec_t       dat_by_hit_q;
  nb_trk_vec_t       rsp_dirty_q;
  nb_trk_vec_t       drain_q;
  nb_trk_vec_t       drain_cond_q;

  // Pending work
  nb_trk_vec_t       rd_need_q;
  nb_trk_vec_t       rd_issued_q;
  nb_trk_vec_t       bank_rd_q;
  nb_trk_vec_t       copy_need_q;
  nb_trk_vec_t       copy_issued_q;
  nb_trk_vec_t       dat_need_q;
  nb_trk_vec_t       dat_issued_q;
  nb_trk_vec_t       rsp_need_q;
  nb_trk_vec_t       rsp_issued_q;
  nb_trk_vec_t       ack_need_q;
  nb_trk_vec_t       wr_need_q;
  nb_trk_vec_t       wr_cond_q;
  nb_trk_vec_t       wr_issued_q;
  nb_trk_vec_t       bank_wr_q;
  nb_trk_vec_t       dpass_need_q;
  nb_trk_vec_t       dpass_cond_q;
  nb_trk_vec_t       cleanup_q;
  nb_trk_vec_t       dirty_q;
  nb_trk_vec_t       mod_need_q;
  nb_trk_vec_t       mod_issued_q;
  nb_trk_vec_t       io_need_q;

  // Fields per tracker
  nb_trk_t           succ_q         [NB_TRACKERS];
  nb_trk_t           fwd_src_q      [NB_TRACKERS];
  nb_trk_t           fwd_wbb_q      [NB_TRACKERS];
  nb_pipe_opcode_e   pass_op_q      [NB_TRACKERS];
  nb_mesi_e          grant_q        [NB_TRACKERS];
  nb_rsp_op_e        rsp_op_q       [NB_TRACKERS];
  nb_core_mask_t     snp_wait_q     [NB_TRACKERS];
  nb_trk_own_t       own_q          [NB_TRACKERS];

  // Record fields. Every tracker keeps its operation, core, transaction and
  // line, and each kind keeps only its own view of the rest.
  nb_pipe_opcode_e   op_q           [NB_TRACKERS];
  nb_core_t          core_q         [NB_TRACKERS];
  nb_txn_t           txn_q          [NB_TRACKERS];
  nb_line_addr_t     line_q         [NB_TRACKERS];
  nb_trk_mshr_view_t mshr_q         [   NB_MSHRS];
  nb_trk_wbb_view_t  wbb_q          [    NB_WBBS];

  // Derived vectors
  nb_trk_vec_t       live;
  nb_trk_vec_t       fresh;
  nb_trk_vec_t       clear;
  nb_trk_vec_t       plan_load;
  nb_trk_vec_t       snp_any;
  nb_trk_vec_t       wr_pend;
  nb_trk_vec_t       dpass_pend;
  nb_trk_vec_t       work_done;
  nb_trk_vec_t       cleanup_go;
  nb_trk_vec_t       dpass_go;
  nb_trk_vec_t       want_pass;
  nb_trk_vec_t       pend_d;
  nb_trk_vec_t       blocked_d;
  nb_trk_vec_t       owner_miss;
  nb_trk_vec_t       answer_dirty;
  nb_trk_vec_t       answer_cleanup;
  nb_trk_vec_t       ing_notice;
  nb_trk_vec_t       upgrade_grant;
  nb_trk_vec_t       gathered;

  // A plan field as a vector over the two P4 ports
  function automatic nb_trk_vec_t plan_vec(logic upd_field, logic alloc_field);
    return (upd & {NB_TRACKERS{upd_field}}) | (p4_alloc & {NB_TRACKERS{alloc_field}});
  endfunction

  // Flags of the arriving plans, as vectors over the two P4 ports
  nb_trk_vec_t new_bank_read;
  nb_trk_vec_t new_bank_write;
  nb_trk_vec_t new_dat_by_hit;
  nb_trk_vec_t new_data_pass;
  nb_trk_vec_t new_data_pass_cond;
  nb_trk_vec_t new_fwd_valid;
  nb_trk_vec_t new_grant_c4;
  nb_trk_vec_t new_grant_m;
  nb_trk_vec_t new_mem_read;
  nb_trk_vec_t new_mem_write;
  nb_trk_vec_t new_mem_write_cond;
  nb_trk_vec_t new_poison;
  nb_trk_vec_t new_repass;
  nb_trk_vec_t new_rsp_dirty;
  nb_trk_vec_t new_send_dat;
  nb_trk_vec_t new_send_rsp;
  nb_trk_vec_t new_snoop_owner;
  nb_trk_vec_t new_wait_compack;
  nb_trk_vec_t new_snoop_inv;
  nb_trk_vec_t new_modify;
  nb_trk_vec_t new_io_read;

  assign new_repass = plan_vec(upd_plan.repass, p4_plan.repass);
  assign new_snoop_owner = plan_vec(upd_plan.snoop_owner, p4_plan.snoop_owner);
  assign new_grant_m = plan_vec(upd_plan.grant_m_if_dirty, p4_plan.grant_m_if_dirty);
  assign new_grant_c4 = plan_vec(upd_plan.grant_c4, p4_plan.grant_c4);
  assign new_poison = plan_vec(upd_plan.force_poison, p4_plan.force_poison);
  assign new_dat_by_hit = plan_vec(upd_plan.dat_by_hit, p4_plan.dat_by_hit);
  assign new_rsp_dirty = plan_vec(upd_plan.rsp_dirty, p4_plan.rsp_dirty);
  assign new_mem_write_cond = plan_vec(upd_plan.mem_write_if_dirty, p4_plan.mem_write_if_dirty);
  assign new_mem_read = plan_vec(upd_plan.mem_read, p4_plan.mem_read);
  assign new_bank_read = plan_vec(upd_plan.bank_read, p4_plan.bank_read);
  assign new_fwd_valid = plan_vec(upd_plan.fwd_valid, p4_plan.fwd_valid);
  assign new_send_dat = plan_vec(upd_plan.send_dat, p4_plan.send_dat);
  assign new_send_rsp = plan_vec(upd_plan.send_rsp, p4_plan.send_rsp);
  assign new_wait_compack = plan_vec(upd_plan.wait_compack, p4_plan.wait_compack);
  assign new_mem_write = plan_vec(upd_plan.mem_write, p4_plan.mem_write);
  assign new_bank_write = plan_vec(upd_plan.bank_write, p4_plan.bank_write);
  assign new_data_pass = plan_vec(upd_plan.data_pass, p4_plan.data_pass);
  assign new_data_pass_cond = plan_vec(upd_plan.data_pass_if_dirty, p4_plan.data_pass_if_dirty);
  assign new_modify = plan_vec(upd_plan.modify, p4_plan.modify);
  assign new_io_read = plan_vec(upd_plan.io_read, p4_plan.io_read);
  assign new_snoop_inv = plan_vec(
      upd_plan.snoop_op == NB_SNP_INVALIDATE, p4_plan.snoop_op == NB_SNP_INVALIDATE
  );

  assign live = busy_q & ~spare_q;
  assign fresh = arb_alloc | ing_alloc | spare_take;
  assign clear = release_now | fresh;
  assign plan_load = upd | p4_alloc;
  assign ing_notice = ing_alloc & {NB_TRACKERS{ing_rec.op == NB_OP_EVICT_NOTICE}};

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) begin
      snp_any[t]       = |snp_wait_q[t];
      upgrade_grant[t] = rsp_op_q[t] == NB_RSP_UPGRADE_GRANT;
    end
  end

  // Progress
  assign snoops_done = ~snp_busy & ~snp_any;
  // An atomic or I/O write has its data only once the modify step is done
  assign gathered = snoops_done & ~rd_need_q & ~bank_rd_q & ~copy_need_q;
  assign data_ready = gathered & ~mod_need_q;
  assign wr_pend = wr_need_q | (wr_cond_q & dirty_q);
  assign dpass_pend = dpass_need_q | (dpass_cond_q & dirty_q);
  assign work_done   = ~in_pipe_q & ~pass_req_q & ~waiting_q & ~retry_q & ~data_wait_q &
                       data_ready & ~dat_need_q & ~rsp_need_q & ~ack_need_q & ~wr_pend &
                       ~bank_wr_q & ~io_need_q;

  // A cleanup or data pass goes last, once everything else is done, because
  // its plan replaces the current one.
  assign cleanup_go = live & in_cam_q & work_done & cleanup_q;
  assign dpass_go = live & in_cam_q & work_done & ~cleanup_q & dpass_pend;
  assign retire_ok  = live & in_cam_q & work_done & ~cleanup_q & ~dpass_pend & ~blocked_q &
                      ~pinned_q & ~fwd_hold_q;

  // A WBB can forward once it heads its line, its pass is done and its data
  // sits in the buffer on the way to memory or the data array.
  assign fwd_ok = ~Mshr & live & in_cam_q & planned_q & ~blocked_q & ~in_pipe_q & ~pass_req_q &
                  ~waiting_q & ~retry_q & ~pinned_q & data_ready & ~dpass_pend &
                  (drain_q | (drain_cond_q & dirty_q));

  // Pass requests, held as waiting while blocked. A ready report for an
  // EvictNotice is ignored, because its pass was requested at allocation.
  assign want_pass = (ing_ready & data_wait_q) | p1_rearm | (retry_q & {NB_TRACKERS{retire_any}}) |
                     (new_repass & {NB_TRACKERS{retire_recent}}) | cleanup_go | dpass_go;
  assign pend_d = (pass_req_q & ~grant) | waiting_q | want_pass | p1_link;
  assign blocked_d = (blocked_q & ~unblock) | p1_link | p1_fwd | displace | p4_block;

  // Snoop answers
  assign keep_data = snoop_owner_q | ~Mshr;
  assign answer_dirty = answer & keep_data & {NB_TRACKERS{answer_msg.has_data && answer_msg.dirty}};
  assign answer_cleanup = answer & ~snoop_inv_q & {NB_TRACKERS{!answer_msg.final_shared}};
  assign owner_miss = answer & snoop_owner_q & Mshr & {NB_TRACKERS{!answer_msg.has_data}};

  // Consumers
  // Memory reads and writes wait until the tracker heads its chain, so a
  // line's writes leave in chain order and a read never passes a write of
  // a tracker ahead of it
  assign want_rd = Mshr & live & rd_need_q & ~rd_issued_q & ~blocked_q;
  assign want_copy = Mshr & live & copy_need_q & ~copy_issued_q;
  assign want_dat = Mshr & live & dat_need_q & ~dat_issued_q & data_ready;
  assign want_rsp = live & rsp_need_q & ~rsp_issued_q & data_ready;
  assign want_wr = live & wr_pend & ~wr_issued_q & data_ready & ~blocked_q;
  assign want_mod = Mshr & live & mod_need_q & ~mod_issued_q & gathered;
  assign io_ready = Mshr & live & io_need_q & data_ready;
  assign ack_expect = live & ack_need_q & (dat_by_hit_q | dat_issued_q |
                                           (rsp_issued_q & upgrade_grant));

  // A plan that does not forward, a retry included, lets the WBB go. The
  // read stays behind it, so a retry never waits on a pinned predecessor.
  assign fwd_release = fwd_hold_q & (copy_done | (plan_load & ~new_fwd_valid));

  // ---------------------------------------------------------------------
  // Flags

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= '0;
      spare_q       <= '0;
      in_pipe_q     <= '0;
      pass_req_q    <= '0;
      waiting_q     <= '0;
      data_wait_q   <= '0;
      in_cam_q      <= '0;
      blocked_q     <= '0;
      succ_valid_q  <= '0;
      pinned_q      <= '0;
      fwd_hold_q    <= '0;
      planned_q     <= '0;
      retry_q       <= '0;
      trail_q       <= '0;
      snoop_inv_q   <= '0;
      snoop_owner_q <= '0;
      grant_m_q     <= '0;
      grant_c4_q    <= '0;
      poison_q      <= '0;
      dat_by_hit_q  <= '0;
      rsp_dirty_q   <= '0;
      drain_q       <= '0;
      drain_cond_q  <= '0;
      rd_need_q     <= '0;
      rd_issued_q   <= '0;
      bank_rd_q     <= '0;
      copy_need_q   <= '0;
      copy_issued_q <= '0;
      dat_need_q    <= '0;
      dat_issued_q  <= '0;
      rsp_need_q    <= '0;
      rsp_issued_q  <= '0;
      ack_need_q    <= '0;
      wr_need_q     <= '0;
      wr_cond_q     <= '0;
      wr_issued_q   <= '0;
      bank_wr_q     <= '0;
      dpass_need_q  <= '0;
      dpass_cond_q  <= '0;
      cleanup_q     <= '0;
      dirty_q       <= '0;
      mod_need_q    <= '0;
      mod_issued_q  <= '0;
      io_need_q     <= '0;
    end else begin
      // Passes and chain position; a free or freshly taken tracker starts
      // with every flag clear
      busy_q <= (busy_q & ~release_now) | fresh;
      spare_q <= (spare_q & ~p4_alloc & ~clear) | spare_take;
      in_pipe_q <= ((in_pipe_q | grant) & ~(p1_rearm | p1_link | upd) & ~clear) | arb_alloc;
      pass_req_q <= (pend_d & ~blocked_d & ~clear) | ing_notice;
      waiting_q <= pend_d & blocked_d & ~clear;
      blocked_q <= blocked_d & ~clear;
      data_wait_q <= (data_wait_q & ~ing_ready & ~clear) | (ing_alloc & ~ing_notice);
      in_cam_q <= (in_cam_q | p1_enter | p4_alloc) & ~clear;
      succ_valid_q <= (succ_valid_q | succ_p1 | succ_p4 | succ_ins) & ~clear;
      trail_q <= ((trail_q & ~trail_clr) | trail_set) & ~clear;
      pinned_q <= (pin | (pinned_q & ~unpin)) & ~clear;
      fwd_hold_q <= (p1_fwd | (fwd_hold_q & ~fwd_release)) & ~clear;
      planned_q <= ((planned_q & ~plan_load) | (plan_load & ~new_repass)) & ~clear;
      retry_q <= ((retry_q & ~{NB_TRACKERS{retire_any}} & ~plan_load) | (new_repass & ~{NB_TRACKERS{retire_recent}})) & ~clear;

      // Plan fields
      snoop_inv_q <= ((snoop_inv_q & ~plan_load) | new_snoop_inv) & ~clear;
      snoop_owner_q <= ((snoop_owner_q & ~plan_load) | new_snoop_owner) & ~clear;
      grant_m_q <= ((grant_m_q & ~plan_load) | new_grant_m) & ~clear;
      grant_c4_q <= ((grant_c4_q & ~plan_load) | new_grant_c4) & ~clear;
      poison_q <= ((poison_q & ~plan_load) | new_poison) & ~clear;
      dat_by_hit_q <= ((dat_by_hit_q & ~plan_load) | new_dat_by_hit) & ~clear;
      rsp_dirty_q <= ((rsp_dirty_q & ~plan_load) | new_rsp_dirty) & ~clear;
      drain_q <= ((drain_q & ~plan_load) | (new_mem_write | new_bank_write)) & ~clear;
      drain_cond_q <= ((drain_cond_q & ~plan_load) | new_mem_write_cond) & ~clear;

      // Data sources; an owner that answers without data sends us to memory
      rd_need_q <= ((rd_need_q & ~rd_done & ~plan_load) | owner_miss | (Mshr & new_mem_read)) & ~clear;
      rd_issued_q <= ((rd_issued_q | rd_load) & ~rd_done & ~owner_miss & ~plan_load) & ~clear;
      bank_rd_q <= ((bank_rd_q & ~bank_rd_done & ~plan_load) | new_bank_read) & ~clear;
      copy_need_q <= ((copy_need_q & ~copy_done & ~plan_load) | (Mshr & new_fwd_valid)) & ~clear;
      copy_issued_q <= ((copy_issued_q | copy_load) & ~plan_load) & ~clear;

      // Answers and writes
      dat_need_q <= ((dat_need_q & ~dat_done & ~plan_load) | (Mshr & new_send_dat)) & ~clear;
      dat_issued_q <= ((dat_issued_q | dat_load) & ~plan_load) & ~clear;
      rsp_need_q <= ((rsp_need_q & ~rsp_fire & ~plan_load) | new_send_rsp) & ~clear;
      rsp_issued_q <= ((rsp_issued_q | rsp_load) & ~plan_load) & ~clear;
      ack_need_q <= ((ack_need_q & ~ack & ~plan_load) | new_wait_compack) & ~clear;
      wr_need_q <= ((wr_need_q & ~wr_done & ~plan_load) | new_mem_write) & ~clear;
      wr_cond_q <= ((wr_cond_q & ~wr_done & ~plan_load) | new_mem_write_cond) & ~clear;
      wr_issued_q <= ((wr_issued_q | wr_load) & ~plan_load) & ~clear;
      bank_wr_q <= ((bank_wr_q & ~bank_wr_done & ~plan_load) | new_bank_write) & ~clear;

      // Later passes: data passes gather across plans, cleanups come from
      // answers, and dirty data stays known until retirement
      dpass_need_q <= ((dpass_need_q & ~dpass_go) | new_data_pass) & ~clear;
      dpass_cond_q <= ((dpass_cond_q & ~dpass_go) | new_data_pass_cond) & ~clear;
      cleanup_q <= ((cleanup_q & ~cleanup_go) | answer_cleanup) & ~clear;
      dirty_q <= (dirty_q | answer_dirty) & ~clear;

      // Modify step and I/O port hold
      mod_need_q <= ((mod_need_q & ~mod_done & ~plan_load) | (Mshr & new_modify)) & ~clear;
      mod_issued_q <= ((mod_issued_q | mod_load) & ~mod_done & ~plan_load) & ~clear;
      io_need_q <= ((io_need_q & ~io_done & ~plan_load) | (Mshr & new_io_read)) & ~clear;
    end
  end

  // ---------------------------------------------------------------------
  // Fields per tracker

  nb_core_mask_t sent_core;
  nb_core_mask_t answer_core;

  assign sent_core   = nb_core_decode(1'b1, snp_sent_core);
  assign answer_core = nb_core_decode(1'b1, answer_msg.core);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        succ_q[t]     <= '0;
        fwd_src_q[t]  <= '0;
        fwd_wbb_q[t]  <= '0;
        pass_op_q[t]  <= NB_OP_READ_SHARED;
        grant_q[t]    <= NB_MESI_I;
        rsp_op_q[t]   <= NB_RSP_WB_ACK;
        snp_wait_q[t] <= '0;
        own_q[t]      <= '0;
      end
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        // Chain and pins
        if (succ_p4[t]) succ_q[t] <= succ_p4_id;
        else if (succ_ins[t]) succ_q[t] <= succ_ins_id;
        else if (succ_p1[t]) succ_q[t] <= succ_p1_id;
        if (p1_fwd[t]) fwd_src_q[t] <= p1_fwd_wbb;

        // Operation of the next pass
        if (arb_alloc[t]) pass_op_q[t] <= arb_rec.op;
        else if (ing_alloc[t]) pass_op_q[t] <= ing_rec.op;
        else if (p4_alloc[t]) pass_op_q[t] <= p4_rec.op;
        else if (cleanup_go[t]) pass_op_q[t] <= NB_OP_CLEANUP;
        else if (dpass_go[t]) pass_op_q[t] <= NB_OP_DATA_WRITE;

        // Plan fields; ownership only grows until retirement, so a later
        // plan never frees a way early
        if (p4_alloc[t]) begin
          fwd_wbb_q[t] <= p4_plan.fwd_wbb;
          grant_q[t]   <= p4_plan.grant;
          rsp_op_q[t]  <= p4_plan.rsp_op;
        end else if (upd[t]) begin
          fwd_wbb_q[t] <= upd_plan.fwd_wbb;
          grant_q[t]   <= upd_plan.grant;
          rsp_op_q[t]  <= upd_plan.rsp_op;
        end
        if (p4_alloc[t] && p4_plan.own_llc) begin
          own_q[t].own_llc <= 1'b1;
          own_q[t].llc_set <= p4_plan.llc_set;
          own_q[t].llc_way <= p4_plan.llc_way;
        end else if (upd[t] && upd_plan.own_llc) begin
          own_q[t].own_llc <= 1'b1;
          own_q[t].llc_set <= upd_plan.llc_set;
          own_q[t].llc_way <= upd_plan.llc_way;
        end
        if (p4_alloc[t] && p4_plan.own_sf) begin
          own_q[t].own_sf <= 1'b1;
          own_q[t].sf_set <= p4_plan.sf_set;
          own_q[t].sf_way <= p4_plan.sf_way;
        end else if (upd[t] && upd_plan.own_sf) begin
          own_q[t].own_sf <= 1'b1;
          own_q[t].sf_set <= upd_plan.sf_set;
          own_q[t].sf_way <= upd_plan.sf_way;
        end
        if (clear[t]) own_q[t] <= '0;

        // Snoops: a SNP sets its core, the answer clears it
        if (clear[t] || plan_load[t]) begin
          snp_wait_q[t] <= '0;
        end else begin
          snp_wait_q[t] <= (snp_wait_q[t] | (snp_sent[t] ? sent_core : '0)) &
                           ~(answer[t] ? answer_core : '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Records. Only the arbiter takes MSHRs, and only WB intake and P4 take
  // WBBs, so each kind has its own writers.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        op_q[t]   <= NB_OP_READ_SHARED;
        core_q[t] <= '0;
        txn_q[t]  <= '0;
        line_q[t] <= '0;
      end
      for (int m = 0; m < NB_MSHRS; m++) mshr_q[m] <= '0;
      for (int w = 0; w < NB_WBBS; w++) wbb_q[w] <= '0;
    end else begin
      for (int m = 0; m < NB_MSHRS; m++) begin
        if (arb_alloc[m]) begin
          op_q[m]                <= arb_rec.op;
          core_q[m]              <= arb_rec.core;
          txn_q[m]               <= arb_rec.txn;
          line_q[m]              <= arb_rec.line;
          mshr_q[m].of_core      <= arb_rec.src == NB_SRC_CORE;
          mshr_q[m].amo_beat     <= arb_rec.amo_beat;
          mshr_q[m].cleanup_core <= '0;
        end else if (answer_cleanup[m]) begin
          mshr_q[m].cleanup_core <= answer_msg.core;
        end
      end
      for (int w = 0; w < NB_WBBS; w++) begin
        if (ing_alloc[NB_MSHRS+w]) begin
          op_q[NB_MSHRS+w] <= ing_rec.op;
          core_q[NB_MSHRS+w] <= ing_rec.core;
          txn_q[NB_MSHRS+w] <= ing_rec.txn;
          line_q[NB_MSHRS+w] <= ing_rec.line;
          wbb_q[w] <= '{
              part: ing_rec.part,
              cls: ing_rec.cls,
              dead: ing_rec.dead,
              dirty: ing_rec.dirty,
              maint: ing_rec.maint
          };
        end else if (p4_alloc[NB_MSHRS+w]) begin
          op_q[NB_MSHRS+w] <= p4_rec.op;
          core_q[NB_MSHRS+w] <= p4_rec.core;
          txn_q[NB_MSHRS+w] <= p4_rec.txn;
          line_q[NB_MSHRS+w] <= p4_rec.line;
          wbb_q[w] <= '{
              part: p4_rec.part,
              cls: p4_rec.cls,
              dead: p4_rec.dead,
              dirty: p4_rec.dirty,
              maint: p4_rec.maint
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Outputs

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) begin
      rec_op[t]        = op_q[t];
      rec_core[t]      = core_q[t];
      rec_txn[t]       = txn_q[t];
      line[t]          = line_q[t];

      dat_hdr[t]       = '0;
      dat_hdr[t].core  = core_q[t];
      dat_hdr[t].txn   = txn_q[t];
      dat_hdr[t].trk   = nb_trk_t'(t);
      dat_hdr[t].op    = (op_q[t] == NB_OP_ATOMIC) ? NB_DAT_ATOMIC : NB_DAT_READ;
      dat_hdr[t].state = (grant_m_q[t] && dirty_q[t]) ? NB_MESI_M : grant_q[t];
      dat_hdr[t].c4    = grant_c4_q[t];

      rsp_msg[t]       = '0;
      rsp_msg[t].core  = core_q[t];
      rsp_msg[t].txn   = txn_q[t];
      rsp_msg[t].op    = rsp_op_q[t];
      if (upgrade_grant[t]) begin
        rsp_msg[t].trk   = nb_trk_t'(t);
        rsp_msg[t].dirty = rsp_dirty_q[t];
      end

      copy_src[t] = fwd_wbb_q[t];
      succ[t]     = succ_q[t];
      fwd_src[t]  = fwd_src_q[t];
      pass_op[t]  = pass_op_q[t];
      own[t]      = own_q[t];
      snp_wait[t] = snp_wait_q[t];
    end
    for (int m = 0; m < NB_MSHRS; m++) mshr_rec[m] = mshr_q[m];
    for (int w = 0; w < NB_WBBS; w++) wbb_rec[w] = wbb_q[w];
  end

  assign dat_poison = poison_q;
  assign busy       = busy_q;
  assign spare      = spare_q;
  assign in_pipe    = in_pipe_q;
  assign in_cam     = in_cam_q;
  assign blocked    = blocked_q;
  assign waiting    = waiting_q;
  assign succ_valid = succ_valid_q;
  assign pinned     = pinned_q;
  assign fwd_hold   = fwd_hold_q;
  assign pass_req   = pass_req_q;
  assign passed     = in_cam_q & planned_q;
  assign trail      = trail_q;

endmodule
