// Records of the tracker file against our own copy of every allocation

module nb_trk_rec_chk
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation ports
    input logic        arb_trk_alloc_p0,
    input nb_trk_t     arb_trk_alloc_id_p0,
    input nb_trk_rec_t arb_trk_alloc_rec_p0,
    input logic        ing_trk_wbb_alloc,
    input nb_trk_t     trk_ing_wbb_id,
    input nb_trk_rec_t ing_trk_wbb_rec,
    input logic        pipe_trk_alloc_valid_p4,
    input nb_trk_t     pipe_trk_alloc_id_p4,
    input nb_trk_rec_t pipe_trk_alloc_rec_p4,

    // Passes, plans and snoop answers
    input logic           arb_trk_pass_grant_p0,
    input nb_trk_t        arb_trk_pass_id_p0,
    input logic           pipe_trk_upd_valid_p4,
    input nb_trk_t        pipe_trk_upd_id_p4,
    input nb_trk_plan_t   pipe_trk_upd_plan_p4,
    input nb_trk_plan_t   pipe_trk_alloc_plan_p4,
    input nb_trk_vec_t    ev_answer,
    input nb_snp_answer_t ing_trk_snp_answer,

    // P1 and the state of the table
    input logic          pipe_all_p1_valid,
    input nb_p1_result_t pipe_all_p1_result,
    input logic          p1_alloc_q,
    input logic          p1_grant_q,
    input nb_trk_t       p1_id_q,
    input nb_pipe_rec_t  trk_pipe_rec_p1,
    input nb_trk_vec_t   busy,
    input nb_trk_vec_t   pass_req
);

  // ---------------------------------------------------------------------
  // Copy of each record. cleanup_core comes from no allocation port: it
  // starts at zero and follows the SnpShared answers without final_shared
  // that the table accepts.

  nb_trk_rec_t copy_q      [NB_TRACKERS];
  nb_core_t    cleanup_q   [NB_TRACKERS];
  nb_trk_vec_t snoop_inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_inv_q <= '0;
      for (int t = 0; t < NB_TRACKERS; t++) begin
        copy_q[t]    <= '0;
        cleanup_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        logic taken;
        taken = (arb_trk_alloc_p0 && arb_trk_alloc_id_p0 == nb_trk_t'(t)) ||
                (ing_trk_wbb_alloc && trk_ing_wbb_id == nb_trk_t'(t)) ||
                (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t));
        if (arb_trk_alloc_p0 && arb_trk_alloc_id_p0 == nb_trk_t'(t)) begin
          copy_q[t] <= arb_trk_alloc_rec_p0;
        end else if (ing_trk_wbb_alloc && trk_ing_wbb_id == nb_trk_t'(t)) begin
          copy_q[t] <= ing_trk_wbb_rec;
        end else if (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t)) begin
          copy_q[t] <= pipe_trk_alloc_rec_p4;
        end
        if (taken) begin
          cleanup_q[t] <= '0;
        end else if (ev_answer[t] && !snoop_inv_q[t] && !ing_trk_snp_answer.final_shared) begin
          cleanup_q[t] <= ing_trk_snp_answer.core;
        end
        if (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t)) begin
          snoop_inv_q[t] <= pipe_trk_alloc_plan_p4.snoop_op == NB_SNP_INVALIDATE;
        end else if (pipe_trk_upd_valid_p4 && pipe_trk_upd_id_p4 == nb_trk_t'(t)) begin
          snoop_inv_q[t] <= pipe_trk_upd_plan_p4.snoop_op == NB_SNP_INVALIDATE;
        end else if (taken) begin
          snoop_inv_q[t] <= 1'b0;
        end
      end
    end
  end

  // What the pipe must read at P1 for a tracker
  function automatic nb_pipe_rec_t expected(nb_trk_t id);
    nb_pipe_rec_t want;
    nb_trk_rec_t  copy;
    copy                = copy_q[id];
    want.op             = copy.op;
    want.core           = copy.core;
    want.txn            = copy.txn;
    want.part           = copy.part;
    want.cls            = copy.cls;
    want.dead           = copy.dead;
    want.dirty          = copy.dirty;
    want.stash          = copy.stash;
    want.maint          = copy.maint;
    want.maint_inval    = copy.maint_inval;
    want.amo_reserved   = copy.amo_reserved;
    want.amo_misaligned = copy.amo_misaligned;
    want.cleanup_core   = nb_is_mshr(id) ? cleanup_q[id] : '0;
    return want;
  endfunction

  logic p1_own;

  assign p1_own = pipe_all_p1_valid && (p1_alloc_q || p1_grant_q) &&
                  p1_id_q < nb_trk_t'(NB_TRACKERS);

  a_p1_record :
  assert property (@(posedge clk) disable iff (!rst_n) p1_own |-> trk_pipe_rec_p1 == expected(
      p1_id_q
  ));
  // The line that the pipe carries (and logs with a reserved atomic at P4)
  // is the line of the operation's tracker
  a_p1_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    p1_own |-> pipe_all_p1_result.op.line == copy_q[p1_id_q].line);
  a_p1_record_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(p1_alloc_q || p1_grant_q) |-> trk_pipe_rec_p1 == '0);

  // ---------------------------------------------------------------------
  // Allocation records. The atomic flags belong to atomics alone, an MSHR's
  // maint bit is its operation, and a WBB carries nothing the request store
  // would hold.

  a_amo_flags_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_alloc_p0 &&
      (arb_trk_alloc_rec_p0.amo_reserved || arb_trk_alloc_rec_p0.amo_misaligned ||
       arb_trk_alloc_rec_p0.amo_beat) |-> arb_trk_alloc_rec_p0.op == NB_OP_ATOMIC);
  a_mshr_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_trk_alloc_p0 |->
      arb_trk_alloc_rec_p0.maint == (arb_trk_alloc_rec_p0.op == NB_OP_MAINT_LINE) &&
      arb_trk_alloc_rec_p0.cls == NB_CLASS_C0 && !arb_trk_alloc_rec_p0.dead &&
      !arb_trk_alloc_rec_p0.dirty);
  a_wbb_no_request_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wbb_alloc |-> !ing_trk_wbb_rec.stash && !ing_trk_wbb_rec.maint_inval &&
                          !ing_trk_wbb_rec.amo_reserved && !ing_trk_wbb_rec.amo_misaligned &&
                          !ing_trk_wbb_rec.amo_beat);

  // ---------------------------------------------------------------------
  // Request store: a write for every MSHR taken, reads only for a busy MSHR
  // that asked for its pass

  for (genvar m = 0; m < NB_MSHRS; m++) begin : g_store
    a_store_written :
    assert property (@(posedge clk) disable iff (!rst_n) busy[m] && !$past(
        busy[m]
    ) |-> $past(
        u_req_store.store_we
    ) && $past(
        u_req_store.store_waddr
    ) == m);
  end

  a_store_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_req_store.store_re |->
      arb_trk_pass_grant_p0 && nb_is_mshr(
      arb_trk_pass_id_p0
  ) && busy[arb_trk_pass_id_p0] && pass_req[arb_trk_pass_id_p0]);

endmodule

bind nb_trackers nb_trk_rec_chk u_rec_chk (.*);
