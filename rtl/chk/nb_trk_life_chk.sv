// Stages of each tracker's life against the flows of the completion bound

module nb_trk_life_chk
  import nb_pkg::*;
  import nb_trk_pkg::*;
  import nb_trk_flow_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input nb_trk_vec_t  ev_upd,
    input nb_trk_vec_t  ev_p4_alloc,
    input nb_trk_vec_t  ev_arb_alloc,
    input nb_trk_vec_t  ev_ing_alloc,
    input nb_trk_vec_t  ev_spare_take,
    input nb_trk_plan_t pipe_trk_upd_plan_p4,
    input nb_trk_plan_t pipe_trk_alloc_plan_p4,
    // Only the operation of a record from write-back intake is read
    /* verilator lint_off UNUSEDSIGNAL */
    input nb_trk_rec_t  ing_trk_wbb_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input nb_trk_vec_t  ev_rd_load,
    input nb_trk_vec_t  ev_copy_load,
    input nb_trk_vec_t  ev_mod_load,
    input nb_trk_vec_t  ev_dat_load,
    input nb_trk_vec_t  ev_rsp_load,
    input nb_rsp_msg_t  rsp_msg               [NB_TRACKERS],
    input nb_trk_vec_t  ev_wr_load,
    input nb_trk_vec_t  ev_pin
);

  nb_life_t    life_q   [NB_TRACKERS];
  nb_trk_vec_t planned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) life_q[t] <= '0;
      planned_q <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        logic pass_plan;
        logic fresh;
        pass_plan = ev_upd[t] && !pipe_trk_upd_plan_p4.repass;
        fresh     = ev_arb_alloc[t] || ev_ing_alloc[t] || ev_spare_take[t];
        life_q[t] <= nb_life_step(
            life_q[t],
            planned_q[t],
            fresh,
            ev_ing_alloc[t] && ing_trk_wbb_rec.op == NB_OP_WRITE_BACK,
            pass_plan,
            ev_p4_alloc[t],
            ev_p4_alloc[t] ? pipe_trk_alloc_plan_p4 : pipe_trk_upd_plan_p4,
            ev_rd_load[t] || ev_copy_load[t],
            ev_mod_load[t],
            ev_dat_load[t],
            ev_rsp_load[t],
            rsp_msg[t].op == NB_RSP_UPGRADE_GRANT,
            ev_wr_load[t],
            ev_pin[t]
        );
        if (fresh) planned_q[t] <= 1'b0;
        else if (pass_plan || ev_p4_alloc[t]) planned_q[t] <= 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_life
    a_life_fits :
    assert property (@(posedge clk) disable iff (!rst_n) nb_life_fits(life_q[t]));
  end

endmodule

bind nb_trackers nb_trk_life_chk u_life_chk (.*);
