// Line ownership and completion bound of the tracker file, as proved at four trackers

module nb_trk_props_chk
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input nb_trk_vec_t   busy,
    input nb_trk_vec_t   blocked,
    input nb_trk_vec_t   retire,
    input nb_line_addr_t line                   [NB_TRACKERS],
    input nb_trk_vec_t   in_cam,
    input nb_trk_vec_t   succ_valid,
    input nb_trk_t       succ                   [NB_TRACKERS],
    input nb_trk_vec_t   p1_match,
    input logic          p1_squash,
    input logic          pipe_trk_upd_valid_p4,
    input nb_trk_t       pipe_trk_upd_id_p4,
    input nb_trk_plan_t  pipe_trk_upd_plan_p4,
    input logic          pipe_trk_alloc_valid_p4,
    input nb_trk_t       pipe_trk_alloc_id_p4,
    input nb_trk_plan_t  pipe_trk_alloc_plan_p4,

    // Step rules
    input nb_trk_vec_t    pass_req,
    input nb_trk_vec_t    waiting,
    input nb_trk_vec_t    ev_grant,
    input nb_trk_vec_t    ev_unblock,
    input nb_trk_vec_t    ev_release,
    input nb_trk_vec_t    ev_arb_alloc,
    input nb_trk_vec_t    ev_ing_alloc,
    input nb_trk_vec_t    ev_spare_take,
    input nb_trk_vec_t    ev_p1_link,
    input nb_trk_vec_t    ev_p1_fwd,
    input nb_trk_vec_t    ev_displace,
    input nb_trk_vec_t    ev_p4_block,
    input nb_trk_vec_t    ev_pin,
    input logic           p1_own,
    input nb_trk_t        p1_id_q,
    input nb_trk_vec_t    want_rd,
    input nb_trk_vec_t    want_copy,
    input nb_trk_vec_t    want_dat,
    input nb_trk_vec_t    want_rsp,
    input nb_trk_vec_t    want_wr,
    input nb_trk_vec_t    want_mod,
    input nb_trk_vec_t    io_ready,
    input nb_trk_vec_t    ev_rd_load,
    input nb_trk_vec_t    ev_copy_load,
    input nb_trk_vec_t    ev_dat_load,
    input nb_trk_vec_t    ev_rsp_load,
    input nb_trk_vec_t    ev_wr_load,
    input nb_trk_vec_t    ev_mod_load,
    input nb_trk_vec_t    ev_rd_done,
    input nb_trk_vec_t    ev_copy_done,
    input nb_trk_vec_t    ev_dat_done,
    input nb_trk_vec_t    ev_rsp_fire,
    input nb_trk_vec_t    ev_wr_done,
    input nb_trk_vec_t    ev_mod_done,
    input nb_trk_vec_t    ev_io_done,
    input nb_trk_vec_t    ev_upd,
    input nb_trk_vec_t    ev_p4_alloc,
    input nb_rsp_msg_t    rsp_msg                 [NB_TRACKERS],
    // Only the operation of a record from write-back intake is read
    /* verilator lint_off UNUSEDSIGNAL */
    input nb_trk_rec_t    ing_trk_wbb_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input nb_trk_vec_t    retire_ok,
    input nb_trk_vec_t    ack_expect,
    input nb_core_mask_t  snp_wait                [NB_TRACKERS],
    input nb_core_t       rec_core                [NB_TRACKERS],
    input logic           ing_trk_ack_valid,
    input nb_ack_msg_t    ing_trk_ack,
    input logic           ing_trk_snp_answer_valid,
    // Only the tracker and core of an answer are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input nb_snp_answer_t ing_trk_snp_answer
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A tracker is live from the pass that takes effect until it retires. A
  // WBB whose plan only moves its data to memory or the data array is not.
  nb_trk_vec_t passed_q;
  nb_trk_vec_t drain_q;
  nb_trk_vec_t live;

  function automatic logic drains(nb_trk_plan_t plan);
    return (plan.mem_write || plan.bank_write) && plan.snoop_targets == '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
      drain_q  <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        if (pipe_trk_upd_valid_p4 && pipe_trk_upd_id_p4 == nb_trk_t'(t) &&
            !pipe_trk_upd_plan_p4.repass) begin
          passed_q[t] <= 1'b1;
          drain_q[t]  <= t >= NB_MSHRS && drains(pipe_trk_upd_plan_p4);
        end
        if (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t)) begin
          passed_q[t] <= 1'b1;
          drain_q[t]  <= drains(pipe_trk_alloc_plan_p4);
        end
        if (retire[t]) begin
          passed_q[t] <= 1'b0;
          drain_q[t]  <= 1'b0;
        end
      end
    end
  end

  assign live = busy & passed_q & ~drain_q;

  // One live tracker per line
  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int i = 0; i < NB_TRACKERS; i++) begin
      for (int j = i + 1; j < NB_TRACKERS; j++) begin
        if (live[i] && live[j] && line[i] == line[j]) line_shared = 1'b1;
      end
    end
  end

  a_one_live_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_shared);

  // A live tracker that is blocked sits right behind a draining WBB, which
  // the line proof needs to close by induction
  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_behind
    nb_trk_vec_t ahead;

    always_comb begin
      for (int p = 0; p < NB_TRACKERS; p++) ahead[p] = succ_valid[p] && succ[p] == nb_trk_t'(t);
    end

    a_live_behind_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
      live[t] && blocked[t] |-> |(ahead & busy & passed_q & drain_q));
  end

  // A retirement candidate is held by P1 lookups of its line for at most one
  // cycle per other tracker in its chain, because each such lookup links or
  // forwards one more tracker into it
  localparam int unsigned HoldW = $clog2(NB_TRACKERS + 1);

  logic [HoldW-1:0] hold_q[NB_TRACKERS];
  logic [HoldW-1:0] others[NB_TRACKERS];

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) begin
      others[t] = '0;
      for (int j = 0; j < NB_TRACKERS; j++) begin
        if (j != t && in_cam[j] && line[j] == line[t]) others[t] += HoldW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) hold_q[t] <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        hold_q[t] <= retire_ok[t] && p1_match[t] && !p1_squash ? hold_q[t] + HoldW'(1) : '0;
      end
    end
  end

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_hold
    a_retire_hold :
    assert property (@(posedge clk) disable iff (!rst_n) hold_q[t] <= others[t]);
  end

  // Stages of each life, priced at the stage bounds of the completion proof,
  // add up to no more than its longest flow. The prices take the proof's
  // fair limits at the size of this build, so they rank the stages and do
  // not bound time in simulation. A retry is not priced, and the pass after
  // it counts as the one it repeats.
  localparam int unsigned RespMax  = 4;
  localparam int unsigned GrantMax = 24;

  localparam int unsigned CostFirst    = 4;
  localparam int unsigned CostSnoops   = 2 * NB_TRACKERS * RespMax + 2 * RespMax + 1;
  localparam int unsigned CostMemRead  = NB_MSHRS * RespMax - 1 + 2 * RespMax + 1;
  localparam int unsigned CostModify   = 2 * RespMax;
  localparam int unsigned CostDatAck   = CostMemRead + RespMax;
  localparam int unsigned CostRsp      = NB_TRACKERS * RespMax - 1 + RespMax + 1;
  localparam int unsigned CostRspAck   = CostRsp + RespMax;
  localparam int unsigned CostMemWrite = NB_TRACKERS * RespMax - 1 + 2 * RespMax + 1;
  localparam int unsigned CostOwed     = RespMax;
  localparam int unsigned CostLater    = GrantMax + 4;
  localparam int unsigned CostPinned   = 3 + CostMemRead + 1;
  localparam int unsigned CostRetire   = 2 * (NB_TRACKERS - 1) + NB_MSHRS - 1 + 1;

  // Prices in the order of nb_stage_e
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

  localparam int unsigned BudgetW = $clog2(2 * FlowMax + 1);

  logic [BudgetW-1:0] budget_q      [NB_TRACKERS];
  nb_trk_vec_t        planned_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) budget_q[t] <= '0;
      planned_once_q <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        logic               upd;
        logic               made;
        nb_trk_plan_t       plan;
        logic [BudgetW-1:0] cost;
        upd  = ev_upd[t] && !pipe_trk_upd_plan_p4.repass;
        made = ev_p4_alloc[t];
        plan = made ? pipe_trk_alloc_plan_p4 : pipe_trk_upd_plan_p4;
        cost = '0;

        // Plans
        if (upd || made) begin
          if (upd) cost += BudgetW'(planned_once_q[t] ? CostLater : CostFirst);
          if (plan.snoop_targets != '0) cost += BudgetW'(CostSnoops);
          if (plan.bank_read) cost += BudgetW'(CostOwed);
          if (plan.bank_write) cost += BudgetW'(CostOwed);
          if (plan.io_read) cost += BudgetW'(CostOwed);
          if (plan.dat_by_hit) cost += BudgetW'(2 * CostOwed);
        end

        // Slots and the modify step
        if (ev_rd_load[t] || ev_copy_load[t]) cost += BudgetW'(CostMemRead);
        if (ev_mod_load[t]) cost += BudgetW'(CostModify);
        if (ev_dat_load[t]) cost += BudgetW'(CostDatAck);
        if (ev_rsp_load[t]) begin
          cost += BudgetW'(rsp_msg[t].op == NB_RSP_UPGRADE_GRANT ? CostRspAck : CostRsp);
        end
        if (ev_wr_load[t]) cost += BudgetW'(CostMemWrite);
        if (ev_pin[t]) cost += BudgetW'(CostPinned);

        if (ev_arb_alloc[t] || ev_ing_alloc[t] || ev_spare_take[t]) begin
          budget_q[t] <= BudgetW'(CostRetire) +
                         BudgetW'(ev_ing_alloc[t] && ing_trk_wbb_rec.op == NB_OP_WRITE_BACK ?
                                  CostOwed : 0);
          planned_once_q[t] <= 1'b0;
        end else begin
          if (budget_q[t] <= BudgetW'(FlowMax)) budget_q[t] <= budget_q[t] + cost;
          if (upd || made) planned_once_q[t] <= 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_flow
    a_flow_budget :
    assert property (@(posedge clk) disable iff (!rst_n) budget_q[t] <= BudgetW'(FlowMax));
  end

  // Step rules of the stage bounds. A tracker keeps asking for a pass, a
  // request slot or retirement until it is served, gets a new plan, passes
  // P1 or is put behind another tracker, and an expected CompAck or snoop
  // answer clears what waits for it.
  nb_trk_vec_t plan_now;
  nb_trk_vec_t p1_now;
  nb_trk_vec_t quiet;
  nb_core_t    answer_core_q;
  nb_trk_vec_t ack_now;
  nb_trk_vec_t answer_now;

  always_comb begin
    plan_now = '0;
    if (pipe_trk_upd_valid_p4) plan_now |= nb_trk_decode(1'b1, pipe_trk_upd_id_p4);
    if (pipe_trk_alloc_valid_p4) plan_now |= nb_trk_decode(1'b1, pipe_trk_alloc_id_p4);
    for (int t = 0; t < NB_TRACKERS; t++) begin
      ack_now[t]    = ing_trk_ack_valid && ing_trk_ack.trk == nb_trk_t'(t) && ack_expect[t] &&
                      rec_core[t] == ing_trk_ack.core;
      answer_now[t] = ing_trk_snp_answer_valid && ing_trk_snp_answer.trk == nb_trk_t'(t) &&
                      snp_wait[t][ing_trk_snp_answer.core];
    end
  end

  assign quiet = ~plan_now & ~ev_release & ~ev_arb_alloc & ~ev_ing_alloc & ~ev_spare_take &
                 ~ev_p1_link & ~ev_p1_fwd & ~ev_displace & ~ev_p4_block & ~p1_now;
  assign p1_now = nb_trk_decode(p1_own, p1_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_core_q <= '0;
    else answer_core_q <= ing_trk_snp_answer.core;
  end

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_step
    a_pass_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      pass_req[t] && !ev_grant[t] && !ev_release[t] && !ev_arb_alloc[t] && !ev_ing_alloc[t] &&
      !ev_spare_take[t] |=> pass_req[t] || waiting[t]);

    a_wake_asks :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting[t] && ev_unblock[t] && quiet[t] |=> pass_req[t]);

    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      want_rd[t] && !ev_rd_load[t] && !ev_rd_done[t] && quiet[t] |=> want_rd[t]);

    a_copy_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      want_copy[t] && !ev_copy_load[t] && !ev_copy_done[t] && quiet[t] |=> want_copy[t]);

    a_dat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      want_dat[t] && !ev_dat_load[t] && !ev_dat_done[t] && quiet[t] |=> want_dat[t]);

    a_rsp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      want_rsp[t] && !ev_rsp_load[t] && !ev_rsp_fire[t] && quiet[t] |=> want_rsp[t]);

    a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      want_wr[t] && !ev_wr_load[t] && !ev_wr_done[t] && quiet[t] |=> want_wr[t]);

    a_mod_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      want_mod[t] && !ev_mod_load[t] && !ev_mod_done[t] && quiet[t] |=> want_mod[t]);

    a_io_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      io_ready[t] && !ev_io_done[t] && quiet[t] |=> io_ready[t]);

    a_retire_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire_ok[t] && !retire[t] && !ev_grant[t] && !ev_pin[t] && quiet[t] |=> retire_ok[t]);

    a_ack_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      ack_now[t] && !plan_now[t] |=> !ack_expect[t]);

    a_answer_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer_now[t] && !plan_now[t] |=> !snp_wait[t][answer_core_q]);
  end

endmodule

bind nb_trackers nb_trk_props_chk u_props_chk (.*);
