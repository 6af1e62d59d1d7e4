// Assertions on the tracker file, attached to nb_trackers with bind

module nb_trackers_chk
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                 trk_ing_wbb_avail,
    input nb_trk_t              trk_ing_wbb_id,
    input logic                 ing_trk_wbb_alloc,
    input logic                 ing_trk_wbb_ready,
    input nb_trk_t              ing_trk_wbb_ready_id,
    input logic                 trk_arb_mshr_free        [    NB_MSHRS],
    input logic           [6:0] trk_arb_mshr_free_cnt,
    input logic                 trk_arb_core_busy        [    NB_CORES],
    input logic                 trk_arb_spare_avail,
    input nb_trk_t              trk_arb_spare_id,
    input logic                 arb_trk_pass_grant_p0,
    input nb_trk_t              arb_trk_pass_id_p0,
    input logic                 arb_trk_alloc_p0,
    input nb_trk_t              arb_trk_alloc_id_p0,
    input nb_trk_rec_t          arb_trk_alloc_rec_p0,
    input logic                 arb_trk_spare_take_p0,
    input nb_trk_t              arb_trk_spare_id_p0,
    input logic                 pipe_all_p1_valid,
    input nb_p1_result_t        pipe_all_p1_result,
    input logic                 pipe_trk_upd_valid_p4,
    input nb_trk_t              pipe_trk_upd_id_p4,
    input nb_trk_plan_t         pipe_trk_upd_plan_p4,
    input logic                 pipe_trk_alloc_valid_p4,
    input nb_trk_t              pipe_trk_alloc_id_p4,
    input nb_trk_rec_t          pipe_trk_alloc_rec_p4,
    input nb_trk_plan_t         pipe_trk_alloc_plan_p4,
    input logic                 pipe_trk_spare_free_p4,
    input nb_trk_t              pipe_trk_spare_free_id_p4,
    input logic                 lb_trk_done_valid        [NB_LB_ARRAYS],
    input nb_lb_done_t          lb_trk_done              [NB_LB_ARRAYS],
    input logic                 trk_lb_copy_valid,
    input logic                 lb_trk_copy_ready,
    input nb_trk_t              trk_lb_copy_src,
    input nb_trk_t              trk_lb_copy_dst,
    input logic                 trk_mem_rd_valid,
    input logic                 mem_trk_rd_ready,
    input nb_mem_req_t          trk_mem_rd,
    input logic                 mem_trk_rd_done_valid,
    input nb_trk_t              mem_trk_rd_done_id,
    input logic                 trk_mem_wr_valid,
    input logic                 mem_trk_wr_ready,
    input nb_mem_req_t          trk_mem_wr,
    input logic                 mem_trk_wr_done_valid,
    input nb_trk_t              mem_trk_wr_done_id,
    input logic                 trk_egr_dat_valid,
    input logic                 egr_trk_dat_ready,
    input nb_dat_hdr_t          trk_egr_dat_hdr,
    input logic                 trk_egr_dat_poison,
    input logic                 egr_trk_dat_done_valid,
    input nb_trk_t              egr_trk_dat_done_id,
    input logic                 trk_egr_rsp_valid,
    input logic                 egr_trk_rsp_ready,
    input nb_rsp_msg_t          trk_egr_rsp,
    input logic                 slice_l2_snp_valid,
    input logic                 l2_slice_snp_ready,
    input nb_snp_msg_t          slice_l2_snp_msg,
    input logic                 ing_trk_snp_answer_valid,
    input nb_snp_answer_t       ing_trk_snp_answer,
    input logic                 ing_trk_ack_valid,
    input nb_ack_msg_t          ing_trk_ack,
    input logic                 trk_reg_err_valid        [NB_TRK_ERR_SOURCES],

    // Internal state
    input nb_trk_vec_t   busy,
    input nb_trk_vec_t   spare,
    input nb_trk_vec_t   in_pipe,
    input nb_trk_vec_t   in_cam,
    input nb_trk_vec_t   blocked,
    input nb_trk_vec_t   waiting,
    input nb_trk_vec_t   succ_valid,
    input nb_trk_t       succ      [NB_TRACKERS],
    input nb_trk_vec_t   pinned,
    input nb_trk_vec_t   fwd_hold,
    input nb_trk_t       fwd_src   [NB_TRACKERS],
    input nb_pipe_opcode_e rec_op  [NB_TRACKERS],
    input nb_core_t      rec_core  [NB_TRACKERS],
    input nb_trk_vec_t   ack_expect,
    input nb_core_mask_t snp_wait  [NB_TRACKERS],
    input nb_trk_mshr_view_t mshr_rec [NB_MSHRS],
    input nb_line_addr_t line      [NB_TRACKERS],
    input nb_trk_vec_t   pass_req,
    input nb_trk_vec_t   retire,
    input nb_trk_vec_t   data_ready,
    input nb_trk_vec_t   passed,
    input nb_trk_own_t   own       [NB_TRACKERS],
    input logic          p1_alloc_q,
    input logic          p1_grant_q,
    input nb_trk_t       p1_id_q,
    input logic          p1_fwd,
    input nb_trk_t       rsp_id,
    input nb_trk_vec_t   trail
);

  // ---------------------------------------------------------------------
  // Shadows built from port handshakes, so that work outstanding at
  // retirement is judged apart from the design's own flags

  nb_trk_vec_t         dat_exp_q;
  nb_trk_vec_t         rsp_exp_q;
  nb_trk_vec_t         wr_exp_q;
  nb_trk_vec_t         rd_ok_q;
  nb_trk_vec_t         copy_exp_q;
  nb_trk_vec_t         owner_q;
  nb_trk_vec_t         dat_out_q;
  nb_trk_vec_t         wr_out_q;
  nb_trk_vec_t         rd_out_q;
  nb_trk_vec_t         copy_out_q;
  nb_trk_vec_t         fwd_wait_q;
  nb_trk_t             fwd_of_q     [NB_TRACKERS];
  nb_trk_vec_t         created_p4_q;
  nb_trk_vec_t         drains_q;
  nb_core_mask_t       snp_left_q   [NB_TRACKERS];
  nb_core_mask_t       snp_out_q    [NB_TRACKERS];
  logic          [3:0] pipe_age_q   [NB_TRACKERS];

  logic                dat_fire;
  logic                rsp_fire;
  logic                wr_fire;
  logic                rd_fire;
  logic                copy_fire;
  logic                snp_fire;
  nb_trk_t             rsp_trk;

  assign dat_fire  = trk_egr_dat_valid && egr_trk_dat_ready;
  assign rsp_fire  = trk_egr_rsp_valid && egr_trk_rsp_ready;
  assign wr_fire   = trk_mem_wr_valid && mem_trk_wr_ready;
  assign rd_fire   = trk_mem_rd_valid && mem_trk_rd_ready;
  assign copy_fire = trk_lb_copy_valid && lb_trk_copy_ready;
  assign snp_fire  = slice_l2_snp_valid && l2_slice_snp_ready;

  // RSP carries a tracker ID only for UpgradeGrant, so the slot's own ID is
  // used to find the tracker.
  assign rsp_trk   = rsp_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_exp_q    <= '0;
      rsp_exp_q    <= '0;
      wr_exp_q     <= '0;
      rd_ok_q      <= '0;
      copy_exp_q   <= '0;
      owner_q      <= '0;
      dat_out_q    <= '0;
      wr_out_q     <= '0;
      rd_out_q     <= '0;
      copy_out_q   <= '0;
      fwd_wait_q   <= '0;
      created_p4_q <= '0;
      drains_q     <= '0;
      for (int t = 0; t < NB_TRACKERS; t++) begin
        fwd_of_q[t]   <= '0;
        snp_left_q[t] <= '0;
        snp_out_q[t]  <= '0;
        pipe_age_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        logic         upd_hit;
        logic         alloc_hit;
        nb_trk_plan_t plan;
        upd_hit   = pipe_trk_upd_valid_p4 && pipe_trk_upd_id_p4 == nb_trk_t'(t);
        alloc_hit = pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t);
        plan      = alloc_hit ? pipe_trk_alloc_plan_p4 : pipe_trk_upd_plan_p4;
        if (upd_hit || alloc_hit) begin
          dat_exp_q[t]  <= plan.send_dat;
          rsp_exp_q[t]  <= plan.send_rsp;
          wr_exp_q[t]   <= plan.mem_write || plan.mem_write_if_dirty;
          rd_ok_q[t]    <= plan.mem_read;
          copy_exp_q[t] <= plan.fwd_valid;
          owner_q[t]    <= plan.snoop_owner;
          snp_left_q[t] <= plan.snoop_targets;
          drains_q[t]   <= plan.mem_write || plan.bank_write || plan.mem_write_if_dirty;
        end
        if (alloc_hit) created_p4_q[t] <= 1'b1;
        if (dat_fire && trk_egr_dat_hdr.trk == nb_trk_t'(t)) begin
          dat_exp_q[t] <= 1'b0;
          dat_out_q[t] <= 1'b1;
        end
        if (egr_trk_dat_done_valid && egr_trk_dat_done_id == nb_trk_t'(t)) dat_out_q[t] <= 1'b0;
        if (rsp_fire && rsp_trk == nb_trk_t'(t)) rsp_exp_q[t] <= 1'b0;
        if (wr_fire && trk_mem_wr.trk == nb_trk_t'(t)) begin
          wr_exp_q[t] <= 1'b0;
          wr_out_q[t] <= 1'b1;
        end
        if (mem_trk_wr_done_valid && mem_trk_wr_done_id == nb_trk_t'(t)) wr_out_q[t] <= 1'b0;
        if (ing_trk_snp_answer_valid && ing_trk_snp_answer.trk == nb_trk_t'(t) &&
            snp_out_q[t][ing_trk_snp_answer.core]) begin
          snp_out_q[t][ing_trk_snp_answer.core] <= 1'b0;
          if (owner_q[t] && !ing_trk_snp_answer.has_data) rd_ok_q[t] <= 1'b1;
        end
        if (rd_fire && trk_mem_rd.trk == nb_trk_t'(t)) begin
          rd_ok_q[t]  <= 1'b0;
          rd_out_q[t] <= 1'b1;
        end
        if (mem_trk_rd_done_valid && mem_trk_rd_done_id == nb_trk_t'(t)) rd_out_q[t] <= 1'b0;
        if (copy_fire && trk_lb_copy_dst == nb_trk_t'(t)) begin
          copy_exp_q[t] <= 1'b0;
          copy_out_q[t] <= 1'b1;
        end
        for (int k = 0; k < NB_LB_ARRAYS; k++) begin
          if (lb_trk_done_valid[k] && lb_trk_done[k].src == NB_LB_SRC_COPY &&
              lb_trk_done[k].trk == nb_trk_t'(t)) begin
            copy_out_q[t] <= 1'b0;
          end
        end
        if (snp_fire && slice_l2_snp_msg.trk == nb_trk_t'(t)) begin
          snp_left_q[t][slice_l2_snp_msg.core] <= 1'b0;
          snp_out_q[t][slice_l2_snp_msg.core]  <= 1'b1;
        end
        if (p1_fwd && p1_id_q == nb_trk_t'(t)) begin
          fwd_wait_q[t] <= 1'b1;
          fwd_of_q[t]   <= pipe_all_p1_result.fwd_wbb;
        end
        if (fwd_wait_q[t] && retire[fwd_of_q[t]]) fwd_wait_q[t] <= 1'b0;
        pipe_age_q[t] <= in_pipe[t] ? pipe_age_q[t] + 4'd1 : 4'd0;
        if (retire[t]) begin
          created_p4_q[t] <= 1'b0;
          drains_q[t]     <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Line rule and chains. Among the trackers in the CAM for one line exactly
  // one is unblocked (the head), and every other one is blocked behind a
  // predecessor on that line. Two of them may both be working (neither
  // waiting for a pass) only when one is a WBB that is pinned as a forwarding
  // source, drains its data to memory or the data array, or was created at P4
  // and put at the head.

  logic line_rule_ok;
  logic chain_ok;
  logic head_ok;

  always_comb begin
    line_rule_ok = 1'b1;
    chain_ok     = 1'b1;
    head_ok      = 1'b1;
    for (int i = 0; i < NB_TRACKERS; i++) begin
      logic has_pred;
      logic work_i;
      logic work_j;
      logic exempt;
      has_pred = 1'b0;
      work_i   = 1'b0;
      work_j   = 1'b0;
      exempt   = 1'b0;
      for (int j = 0; j < NB_TRACKERS; j++) begin
        if (i != j && in_cam[i] && in_cam[j] && line[i] == line[j]) begin
          work_i = !waiting[i] && !pass_req[i];
          work_j = !waiting[j] && !pass_req[j];
          exempt = (j >= NB_MSHRS) && (pinned[j] || drains_q[j] || created_p4_q[j]);
          exempt = exempt || ((i >= NB_MSHRS) && (pinned[i] || drains_q[i] || created_p4_q[i]));
          if (work_i && work_j && !exempt) line_rule_ok = 1'b0;
          if (!blocked[i] && !blocked[j]) head_ok = 1'b0;
          if (succ_valid[j] && succ[j] == nb_trk_t'(i)) has_pred = 1'b1;
          if (succ_valid[i] && succ_valid[j] && succ[i] == succ[j]) chain_ok = 1'b0;
        end
      end
      if (busy[i] && blocked[i] != has_pred) chain_ok = 1'b0;
      if (waiting[i] && !blocked[i]) chain_ok = 1'b0;
      if (succ_valid[i] && busy[i] &&
          !(busy[succ[i]] && in_cam[succ[i]] && blocked[succ[i]] && line[succ[i]] == line[i])) begin
        chain_ok = 1'b0;
      end
    end
  end

  a_line_rule :
  assert property (@(posedge clk) disable iff (!rst_n) line_rule_ok);

  // ---------------------------------------------------------------------
  // Order inside a chain. Trackers that made their pass (live or draining)
  // form the front of their chain, so none waits to pass ahead of one that
  // did. A tracker created at P4 goes behind all of them, so right after its
  // creation it has no passed successor.

  logic    front_ok;
  logic    p4_new_q;
  nb_trk_t p4_new_id_q;

  always_comb begin
    front_ok = 1'b1;
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (busy[t] && in_cam[t] && succ_valid[t] && passed[succ[t]] && !passed[t]) front_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_new_q    <= 1'b0;
      p4_new_id_q <= '0;
    end else begin
      p4_new_q    <= pipe_trk_alloc_valid_p4;
      p4_new_id_q <= pipe_trk_alloc_id_p4;
    end
  end

  a_passed_in_front :
  assert property (@(posedge clk) disable iff (!rst_n) front_ok);
  a_p4_behind_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    p4_new_q && succ_valid[p4_new_id_q] |-> !passed[succ[p4_new_id_q]]);

  // A re-pass proceeds from P1 only while its tracker heads its chain
  a_repass_heads :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_all_p1_valid && p1_grant_q && in_cam[p1_id_q] &&
    pipe_all_p1_result.outcome == NB_P1_PROCEED |-> !blocked[p1_id_q]);

  // Memory writes of a line leave in chain order: a request reaches the
  // memory port only from the head of its chain, and the port keeps the
  // order of one line's writes. Reads wait the same way.
  a_mem_write_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_wr_valid |-> !blocked[trk_mem_wr.trk]);
  a_mem_read_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_rd_valid |-> !blocked[trk_mem_rd.trk]);

  // A read that drops its forward releases the WBB with that plan
  nb_trk_t     fwd_drop_wbb_q;
  logic        fwd_drop_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_drop_valid_q <= 1'b0;
      fwd_drop_wbb_q   <= '0;
    end else begin
      fwd_drop_valid_q <= pipe_trk_upd_valid_p4 && fwd_hold[pipe_trk_upd_id_p4] &&
                          !pipe_trk_upd_plan_p4.fwd_valid;
      fwd_drop_wbb_q   <= fwd_src[pipe_trk_upd_id_p4];
    end
  end

  a_fwd_drop_unpins :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_drop_valid_q |-> !pinned[fwd_drop_wbb_q]);

  // Forwarding only from the tail WBB of the line, its pass done and its
  // data in place
  a_fwd_from_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    p1_fwd |-> !succ_valid[pipe_all_p1_result.fwd_wbb] && passed[pipe_all_p1_result.fwd_wbb] &&
               data_ready[pipe_all_p1_result.fwd_wbb] && !in_pipe[pipe_all_p1_result.fwd_wbb]);

  // A way is busy only while a live tracker that made its pass records it
  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_own
    a_own_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      own[t].own_llc || own[t].own_sf |-> busy[t] && !spare[t] && passed[t]);
  end
  a_chain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_ok);
  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok);

  // ---------------------------------------------------------------------
  // Chain invariants of the line proof. Links go forward to a blocked
  // member of the same line, every chain is one list from its head, a WBB is
  // pinned by exactly the read that forwards from it, and one passed member
  // per line has no passed successor, which is where P4 inserts.

  logic    list_ok;
  logic    last_ok;
  nb_trk_t walk;
  int      walked;
  int      members;

  always_comb begin
    list_ok = 1'b1;
    last_ok = 1'b1;
    walk    = '0;
    walked  = 0;
    members = 0;
    for (int h = 0; h < NB_TRACKERS; h++) begin
      if (in_cam[h] && !blocked[h]) begin
        members = 0;
        for (int t = 0; t < NB_TRACKERS; t++) if (in_cam[t] && line[t] == line[h]) members++;
        walk   = nb_trk_t'(h);
        walked = 1;
        for (int k = 1; k < NB_TRACKERS; k++) begin
          if (succ_valid[walk] && walked < members) begin
            walk = succ[walk];
            walked++;
          end
        end
        if (walked != members || succ_valid[walk]) list_ok = 1'b0;
      end
      for (int j = h + 1; j < NB_TRACKERS; j++) begin
        if (in_cam[h] && in_cam[j] && line[h] == line[j] && passed[h] && !trail[h] &&
            passed[j] && !trail[j]) begin
          last_ok = 1'b0;
        end
      end
    end
  end

  a_chain_list :
  assert property (@(posedge clk) disable iff (!rst_n) list_ok);
  a_one_last_passed :
  assert property (@(posedge clk) disable iff (!rst_n) last_ok);

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_links
    a_succ_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
      succ_valid[t] |-> in_cam[t] && succ[t] < nb_trk_t'(NB_TRACKERS) &&
                        succ[t] != nb_trk_t'(t) && in_cam[succ[t]] && blocked[succ[t]] &&
                        line[succ[t]] == line[t]);
    a_trail_linked :
    assert property (@(posedge clk) disable iff (!rst_n) trail[t] |-> succ_valid[t]);
    a_fwd_hold_linked :
    assert property (@(posedge clk) disable iff (!rst_n)
      fwd_hold[t] |-> in_cam[t] && blocked[t] &&
                      fwd_src[t] >= nb_trk_t'(NB_MSHRS) && pinned[fwd_src[t]] &&
                      succ_valid[fwd_src[t]] && succ[fwd_src[t]] == nb_trk_t'(t));
    a_pinned_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      pinned[t] |-> t >= NB_MSHRS && succ_valid[t] && fwd_hold[succ[t]] &&
                    fwd_src[succ[t]] == nb_trk_t'(t));
    a_idle_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      !busy[t] || spare[t] |-> !(pass_req[t] || waiting[t] || in_cam[t] || blocked[t] ||
                                 succ_valid[t] || pinned[t] || fwd_hold[t] || in_pipe[t] ||
                                 trail[t]));
    a_ask_outside_pipe :
    assert property (@(posedge clk) disable iff (!rst_n)
      pass_req[t] || waiting[t] |-> !in_pipe[t] && !(pass_req[t] && waiting[t]));
  end

  // ---------------------------------------------------------------------
  // Retirement with nothing outstanding

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_retire
    a_retire_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire[t] |-> busy[t] && !spare[t] && in_cam[t] && !blocked[t] && !pinned[t] &&
                    !fwd_hold[t] && !in_pipe[t] && !pass_req[t] && !waiting[t] &&
                    !dat_exp_q[t] && !dat_out_q[t] && !rsp_exp_q[t] && !wr_out_q[t] &&
                    !rd_out_q[t] && !copy_exp_q[t] && !copy_out_q[t] &&
                    snp_left_q[t] == '0 && snp_out_q[t] == '0 && !fwd_wait_q[t]);
    a_pass_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) pipe_age_q[t] <= 4'd5);
  end

  // ---------------------------------------------------------------------
  // Pools and views

  int unsigned mshr_free_pop;
  int unsigned wbb_free_pop;
  logic        view_ok;

  always_comb begin
    logic                   lowest_found;
    nb_trk_t                lowest;
    nb_trk_t                highest;
    logic    [NB_CORES-1:0] core_use;
    mshr_free_pop = 0;
    wbb_free_pop  = 0;
    view_ok       = 1'b1;
    lowest_found  = 1'b0;
    lowest        = '0;
    highest       = '0;
    core_use      = '0;
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (trk_arb_mshr_free[m]) mshr_free_pop++;
      if (trk_arb_mshr_free[m] == busy[m]) view_ok = 1'b0;
      if (busy[m] && mshr_rec[m].of_core) core_use[rec_core[m]] = 1'b1;
    end
    for (int w = NB_MSHRS; w < NB_TRACKERS; w++) begin
      if (!busy[w]) begin
        wbb_free_pop++;
        if (!lowest_found) lowest = nb_trk_t'(w);
        lowest_found = 1'b1;
        highest = nb_trk_t'(w);
      end
    end
    if (trk_arb_mshr_free_cnt != 7'(mshr_free_pop)) view_ok = 1'b0;
    for (int c = 0; c < NB_CORES; c++) if (trk_arb_core_busy[c] != core_use[c]) view_ok = 1'b0;
    if (trk_ing_wbb_avail != (wbb_free_pop > NB_WBB_RESERVE)) view_ok = 1'b0;
    if (trk_arb_spare_avail != (wbb_free_pop > 0)) view_ok = 1'b0;
    if (trk_ing_wbb_avail && trk_ing_wbb_id != lowest) view_ok = 1'b0;
    if (trk_arb_spare_avail && trk_arb_spare_id != highest) view_ok = 1'b0;
  end

  a_views :
  assert property (@(posedge clk) disable iff (!rst_n) view_ok);
  a_ids_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ing_wbb_avail && trk_arb_spare_avail |-> trk_ing_wbb_id != trk_arb_spare_id);

  // ---------------------------------------------------------------------
  // Inputs from the other units

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_alloc_p0 |-> arb_trk_alloc_id_p0 < nb_trk_t'(NB_MSHRS) &&
                         !busy[arb_trk_alloc_id_p0]);
  a_ing_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_wbb_alloc |-> trk_ing_wbb_avail);
  a_ing_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wbb_ready |-> busy[ing_trk_wbb_ready_id] && !spare[ing_trk_wbb_ready_id]);
  a_spare_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_spare_take_p0 |-> trk_arb_spare_avail && arb_trk_spare_id_p0 == trk_arb_spare_id &&
                              !(ing_trk_wbb_alloc && trk_ing_wbb_id == arb_trk_spare_id_p0));
  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_pass_grant_p0 |-> pass_req[arb_trk_pass_id_p0] && !arb_trk_alloc_p0);
  a_p1_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    (p1_alloc_q || p1_grant_q) |-> pipe_all_p1_valid && pipe_all_p1_result.op.trk == p1_id_q);
  a_p1_no_fwd_repass :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_all_p1_valid && p1_grant_q && in_cam[p1_id_q] |->
      !(pipe_all_p1_result.outcome == NB_P1_PROCEED && pipe_all_p1_result.fwd));
  a_fwd_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    p1_fwd |-> pipe_all_p1_result.fwd_wbb >= nb_trk_t'(NB_MSHRS) &&
               in_cam[pipe_all_p1_result.fwd_wbb] && !pinned[pipe_all_p1_result.fwd_wbb]);
  a_upd_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_upd_valid_p4 |-> in_pipe[pipe_trk_upd_id_p4]);
  a_upd_fwd :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.fwd_valid |->
      fwd_hold[pipe_trk_upd_id_p4] &&
      fwd_src[pipe_trk_upd_id_p4] == pipe_trk_upd_plan_p4.fwd_wbb);
  a_p4_alloc_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p4 |-> spare[pipe_trk_alloc_id_p4]);
  a_p4_free_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_spare_free_p4 |-> spare[pipe_trk_spare_free_id_p4] &&
      !(pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == pipe_trk_spare_free_id_p4));
  // An operation at P1 on the line of a tracker created at P4 in the same
  // cycle must be squashed, because that tracker is not in the CAM yet
  a_p4_line_squashed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_all_p1_valid && pipe_trk_alloc_valid_p4 &&
    pipe_all_p1_result.outcome != NB_P1_SQUASH |->
      pipe_all_p1_result.op.line != pipe_trk_alloc_rec_p4.line);
  a_p4_plan_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p4 |-> !pipe_trk_alloc_plan_p4.snoop_owner);

  // ---------------------------------------------------------------------
  // Consumers: only a tracker that asks, and the usual handshake rules

  a_dat_asks :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_fire |-> dat_exp_q[trk_egr_dat_hdr.trk] && data_ready[trk_egr_dat_hdr.trk]);
  a_rsp_asks :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> rsp_exp_q[rsp_trk]);
  a_wr_asks :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_fire |-> wr_exp_q[trk_mem_wr.trk] && data_ready[trk_mem_wr.trk]);
  a_rd_asks :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_fire |-> rd_ok_q[trk_mem_rd.trk] && trk_mem_rd.trk < nb_trk_t'(NB_MSHRS));
  a_copy_asks :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_fire |-> copy_exp_q[trk_lb_copy_dst] && pinned[trk_lb_copy_src]);
  a_snp_asks :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_fire |-> snp_left_q[slice_l2_snp_msg.trk][slice_l2_snp_msg.core] &&
                 busy[slice_l2_snp_msg.trk] &&
                 slice_l2_snp_msg.line == line[slice_l2_snp_msg.trk]);

  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_egr_dat_valid && !egr_trk_dat_ready |=>
      trk_egr_dat_valid && $stable(
      trk_egr_dat_hdr
  ) && $stable(
      trk_egr_dat_poison
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_egr_rsp_valid && !egr_trk_rsp_ready |=> trk_egr_rsp_valid && $stable(
      trk_egr_rsp
  ));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mem_rd_valid && !mem_trk_rd_ready |=> trk_mem_rd_valid && $stable(
      trk_mem_rd
  ));
  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_lb_copy_valid && !lb_trk_copy_ready |=>
      trk_lb_copy_valid && $stable(
      trk_lb_copy_src
  ) && $stable(
      trk_lb_copy_dst
  ));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_l2_snp_valid && !l2_slice_snp_ready |=>
      slice_l2_snp_valid && $stable(
      slice_l2_snp_msg
  ));

  // ---------------------------------------------------------------------
  // Cover points

  function automatic logic chained(nb_pipe_opcode_e first, nb_pipe_opcode_e second);
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (busy[t] && succ_valid[t] && (rec_op[t] == first) && (rec_op[succ[t]] == second))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned waiters();
    int unsigned count = 0;
    for (int t = 0; t < NB_TRACKERS; t++) count += 32'(busy[t] && blocked[t]);
    return count;
  endfunction

  // ---------------------------------------------------------------------
  // Protocol error lines. A CompAck from a core that its tracker expects no
  // CompAck from, or a snoop answer from a core that its tracker waits for
  // no answer from, raises its own line in the next cycle, and nothing else
  // raises either line.
  localparam int unsigned AckSource = 0;
  localparam int unsigned AnswerSource = 1;

  logic ack_expected;
  logic answer_expected;
  logic ack_error;
  logic answer_error;
  logic ack_error_q;
  logic answer_error_q;

  assign ack_expected = ing_trk_ack.trk < nb_trk_t'(NB_TRACKERS) ?
      ack_expect[ing_trk_ack.trk] && rec_core[ing_trk_ack.trk] == ing_trk_ack.core : 1'b0;
  assign answer_expected = ing_trk_snp_answer.trk < nb_trk_t'(NB_TRACKERS) ?
      snp_wait[ing_trk_snp_answer.trk][ing_trk_snp_answer.core] : 1'b0;
  assign ack_error = ing_trk_ack_valid && !ack_expected;
  assign answer_error = ing_trk_snp_answer_valid && !answer_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_error_q    <= 1'b0;
      answer_error_q <= 1'b0;
    end else begin
      ack_error_q    <= ack_error;
      answer_error_q <= answer_error;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) trk_reg_err_valid[AckSource] == ack_error_q)
  else
    $error(
        "%m: CompAck error line %0d, unexpected CompAck %0d",
        trk_reg_err_valid[AckSource],
        ack_error_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_reg_err_valid[AnswerSource] == answer_error_q)
  else
    $error(
        "%m: snoop answer error line %0d, unexpected answer %0d",
        trk_reg_err_valid[AnswerSource],
        answer_error_q
    );

  cp_atomic_ahead_of_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n) chained(NB_OP_ATOMIC, NB_OP_UPGRADE));
  cp_upgrade_ahead_of_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) chained(NB_OP_UPGRADE, NB_OP_ATOMIC));
  // The table keeps no stash bit of its own, so we note it at allocation
  nb_mshr_vec_t stash_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_q <= '0;
    end else if (arb_trk_alloc_p0 && arb_trk_alloc_id_p0 < nb_trk_t'(NB_MSHRS)) begin
      stash_q[arb_trk_alloc_id_p0[NB_MSHR_W-1:0]] <= arb_trk_alloc_rec_p0.stash;
    end
  end

  cp_stash_to_modified_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    ing_trk_snp_answer_valid && ing_trk_snp_answer.has_data && ing_trk_snp_answer.dirty &&
      (rec_op[ing_trk_snp_answer.trk] == NB_OP_IO_WRITE) &&
      ing_trk_snp_answer.trk < nb_trk_t'(NB_MSHRS) &&
      stash_q[ing_trk_snp_answer.trk[NB_MSHR_W-1:0]]);
  cp_snoop_answer_from_eviction_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
    ing_trk_snp_answer_valid && ing_trk_snp_answer.has_data && !ing_trk_snp_answer.final_shared &&
      (rec_op[ing_trk_snp_answer.trk] == NB_OP_READ_SHARED));
  cp_four_trackers_wait_on_lines :
  cover property (@(posedge clk) disable iff (!rst_n) waiters() >= 4);
  cp_all_mshrs_taken :
  cover property (@(posedge clk) disable iff (!rst_n) trk_arb_mshr_free_cnt == '0);

  // The first term needs rst_n high, so the random start values before the
  // power-on reset cannot hit it
  cp_reset_with_mshrs_nearly_full :
  cover property (@(posedge clk) (rst_n && (trk_arb_mshr_free_cnt <= 7'd8)) ##1 !rst_n);

endmodule

bind nb_trackers nb_trackers_chk u_chk (.*);
