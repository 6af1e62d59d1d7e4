// Assertions for nb_tag_pipe

module nb_tag_pipe_chk
  import nb_pkg::*;
  import nb_tag_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input logic               clk,
  input logic               rst_n,
  input logic               arb_pipe_valid_p0,
  input nb_pipe_op_t        arb_pipe_op_p0,
  input logic               pipe_all_init_done,
  input logic               pipe_all_p1_valid,
  input nb_p1_result_t      pipe_all_p1_result,
  input logic               trk_pipe_stale_p1,
  input logic               pipe_arb_port_busy      [NB_BANKS],
  input logic               p2_valid_q,
  input logic               p3_valid_q,
  input logic               p4_valid_q,
  input logic               p5_valid_q,
  input nb_llc_set_t        p2_set,
  input nb_llc_set_t        p3_set,
  input nb_llc_set_t        p4_set,
  input nb_llc_set_t        p5_set_q,
  input nb_tag_look_t       p3_look,
  input nb_llc_ways_t       p3_llc_busy_q,
  input nb_sf_ways_t        p3_sf_busy_q,
  input nb_pipe_op_t        p4_op_q,
  input nb_pipe_rec_t       p4_rec_q,
  input nb_tag_look_t       p4_look_q,
  input nb_llc_row_t        p4_llc_q,
  input nb_sf_row_t         p4_sf_q,
  input nb_llc_row_t        dec_llc_next,
  input nb_sf_row_t         dec_sf_next,
  input logic               pipe_trk_upd_valid_p4,
  input nb_trk_plan_t       pipe_trk_upd_plan_p4,
  input logic               pipe_trk_alloc_valid_p4,
  input nb_trk_rec_t        pipe_trk_alloc_rec_p4,
  input nb_trk_plan_t       pipe_trk_alloc_plan_p4,
  input logic               pipe_trk_spare_free_p4,
  input logic               pipe_dat_req_valid_p4   [       2],
  input nb_bank_req_t       pipe_dat_req_p4         [       2],
  input logic               pipe_arb_credit_valid_p4,
  input logic         [1:0] pipe_arb_credit_bankq_p4
);

  // Presence bits may only be lost by the sender of an eviction, the core of a
  // cleanup pass, or a core that the pass sends SnpInvalidate
  function automatic logic presence_kept();
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      nb_core_mask_t kept;
      nb_core_mask_t lost;
      nb_core_mask_t allowed;
      kept = (dec_sf_next[way].valid && (dec_sf_next[way].tag == p4_sf_q[way].tag)) ?
             dec_sf_next[way].presence : '0;
      lost = p4_sf_q[way].valid ? (p4_sf_q[way].presence & ~kept) : '0;
      allowed = '0;
      if (p4_look_q.sf_hit && (p4_look_q.sf_way == nb_sf_way_t'(way))) begin
        if ((p4_op_q.op == NB_OP_WRITE_BACK) || (p4_op_q.op == NB_OP_EVICT_NOTICE)) begin
          allowed = nb_core_mask_t'(1) << p4_rec_q.core;
        end
        if (p4_op_q.op == NB_OP_CLEANUP) begin
          allowed = nb_core_mask_t'(1) << p4_rec_q.cleanup_core;
        end
        if (pipe_trk_upd_plan_p4.snoop_op == NB_SNP_INVALIDATE) begin
          allowed = allowed | pipe_trk_upd_plan_p4.snoop_targets;
        end
      end
      if (pipe_trk_alloc_valid_p4 && (pipe_trk_alloc_rec_p4.op == NB_OP_DATA_WRITE) &&
          (p4_look_q.sf_vic_way == nb_sf_way_t'(way))) begin
        allowed = allowed | pipe_trk_alloc_plan_p4.snoop_targets;
      end
      if ((lost & ~allowed) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic rows_well_formed();
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      if (dec_sf_next[way].valid && dec_sf_next[way].excl && !$onehot(dec_sf_next[way].presence))
        return 1'b0;
      if (dec_sf_next[way].valid && (dec_sf_next[way].presence == '0)) return 1'b0;
      for (int other = way + 1; other < NB_SF_WAYS; other++) begin
        if (dec_sf_next[way].valid && dec_sf_next[other].valid &&
            (dec_sf_next[way].tag == dec_sf_next[other].tag))
          return 1'b0;
      end
    end
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      for (int other = way + 1; other < NB_LLC_WAYS; other++) begin
        if (dec_llc_next[way].valid && dec_llc_next[other].valid &&
            (dec_llc_next[way].tag == dec_llc_next[other].tag))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic op_supported(nb_pipe_op_t op, nb_pipe_rec_t rec);
    case (op.op)
      NB_OP_READ_SHARED, NB_OP_READ_UNIQUE, NB_OP_UPGRADE, NB_OP_WRITE_BACK,
      NB_OP_EVICT_NOTICE, NB_OP_CLEANUP, NB_OP_MAINT_LINE, NB_OP_MAINT_SETWAY, NB_OP_SCRUB,
      NB_OP_ATOMIC, NB_OP_IO_WRITE, NB_OP_IO_READ:
      return 1'b1;
      NB_OP_DATA_WRITE:
      return (rec.op == NB_OP_DATA_WRITE) || (rec.op == NB_OP_MAINT_LINE) ||
             (rec.op == NB_OP_ATOMIC) || (rec.op == NB_OP_IO_WRITE);
      default: return 1'b0;
    endcase
  endfunction

  // Issue and initialization
  assert property (@(posedge clk) disable iff (!rst_n) arb_pipe_valid_p0 |-> pipe_all_init_done);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pipe_all_init_done
  ) |-> pipe_all_init_done);
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_pipe_valid_p0 |-> !pipe_arb_port_busy[nb_bank_of(
      arb_pipe_op_p0.line
  )]);

  // One operation per set after P1
  assert property (@(posedge clk) disable iff (!rst_n)
    !(p2_valid_q && p3_valid_q && (p2_set == p3_set)) &&
    !(p2_valid_q && p4_valid_q && (p2_set == p4_set)) &&
    !(p2_valid_q && p5_valid_q && (p2_set == p5_set_q)) &&
    !(p3_valid_q && p4_valid_q && (p3_set == p4_set)) &&
    !(p3_valid_q && p5_valid_q && (p3_set == p5_set_q)) &&
    !(p4_valid_q && p5_valid_q && (p4_set == p5_set_q)));

  // Victims are never busy ways
  assert property (@(posedge clk) disable iff (!rst_n)
    (p3_valid_q && p3_look.llc_vic_found) |-> !p3_llc_busy_q[p3_look.llc_vic_way]);
  assert property (@(posedge clk) disable iff (!rst_n)
    (p3_valid_q && p3_look.sf_vic_found) |-> !p3_sf_busy_q[p3_look.sf_vic_way]);

  // Coherence state written by P5
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid_q |-> presence_kept());
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid_q |-> rows_well_formed());

  // A waiting pass changes nothing
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.repass) |->
      (dec_llc_next == p4_llc_q) && (dec_sf_next == p4_sf_q) && !pipe_dat_req_valid_p4[0] &&
      !pipe_trk_alloc_valid_p4);

  // Bank operations: at most two, index 0 first, all in the pass's bank
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_dat_req_valid_p4[1] |-> pipe_dat_req_valid_p4[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_dat_req_valid_p4[0] |-> p4_valid_q &&
      (pipe_dat_req_p4[0].bank == nb_bank_of(
      p4_op_q.line
  )) && (!pipe_dat_req_valid_p4[1] || (pipe_dat_req_p4[1].bank == nb_bank_of(
      p4_op_q.line
  ))));
  assert property (@(posedge clk) disable iff (!rst_n)
    p4_valid_q |-> (pipe_arb_credit_valid_p4 || (pipe_dat_req_valid_p4[0] && pipe_dat_req_valid_p4[1])) &&
      (32'(pipe_arb_credit_bankq_p4) + 32'(pipe_dat_req_valid_p4[0]) +
       32'(pipe_dat_req_valid_p4[1]) == 32'd2));

  // The spare is either taken or freed, once
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_trk_alloc_valid_p4 || pipe_trk_spare_free_p4) |-> p4_valid_q && p4_op_q.spare_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pipe_trk_alloc_valid_p4 && pipe_trk_spare_free_p4));
  assert property (@(posedge clk) disable iff (!rst_n)
    (p4_valid_q && p4_op_q.spare_valid) |-> (pipe_trk_alloc_valid_p4 || pipe_trk_spare_free_p4));

  // Owned ways lie in the pass's own sets
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.own_llc) |->
      (pipe_trk_upd_plan_p4.llc_set == nb_llc_set_of(
      p4_op_q.line, LLC_SETS
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.own_sf) |->
      (pipe_trk_upd_plan_p4.sf_set == nb_sf_set_of(
      p4_op_q.line, LLC_SETS
  )) && (pipe_trk_upd_plan_p4.sf_way < nb_sf_way_t'(NB_SF_WAYS)));

  // A re-pass that no longer heads its chain becomes a bubble
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_all_p1_valid && pipe_all_p1_result.op.repass && trk_pipe_stale_p1) |->
      (pipe_all_p1_result.outcome == NB_P1_SQUASH));

  // Only ReadShared and ReadUnique forward
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_all_p1_valid && pipe_all_p1_result.fwd) |->
      (pipe_all_p1_result.outcome == NB_P1_PROCEED) &&
      ((pipe_all_p1_result.op.op == NB_OP_READ_SHARED) ||
       (pipe_all_p1_result.op.op == NB_OP_READ_UNIQUE)));

  // The owner and an LLC hit supply the line ahead of a forwarding WBB, so
  // a plan that keeps its forward has no other data source
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.fwd_valid) |->
      !p4_look_q.owner && !p4_look_q.llc_hit && !pipe_trk_upd_plan_p4.snoop_owner &&
      !pipe_trk_upd_plan_p4.bank_read && !pipe_trk_upd_plan_p4.dat_by_hit &&
      !pipe_trk_upd_plan_p4.mem_read);

  // A waiting pass records no way, so only live trackers make ways busy
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.repass) |->
      !pipe_trk_upd_plan_p4.own_llc && !pipe_trk_upd_plan_p4.own_sf);

  // Every pass has a decision table
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid_q |-> op_supported(
      p4_op_q, p4_rec_q
  ))
  else $error("tag pipe: no decision table for operation %0d", p4_op_q.op);

  // ---------------------------------------------------------------------
  // Cover points: decision rows at the pass that takes effect. A waiting
  // pass changes nothing, so it is left out.

  logic cover_effect;
  logic cover_read_shared;
  logic cover_read_unique;
  logic cover_upgrade;
  logic cover_atomic;
  logic cover_writeback;
  logic cover_notice;
  logic cover_stale;
  logic cover_dead;
  logic cover_allocated;

  function automatic logic line_allocated();
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      if (dec_llc_next[way].valid && (dec_llc_next[way].tag == nb_llc_tag_of(p4_op_q.line)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  assign cover_effect = p4_valid_q && !(pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.repass);
  assign cover_read_shared = cover_effect && (p4_op_q.op == NB_OP_READ_SHARED);
  assign cover_read_unique = cover_effect && (p4_op_q.op == NB_OP_READ_UNIQUE);
  assign cover_upgrade = cover_effect && (p4_op_q.op == NB_OP_UPGRADE);
  assign cover_atomic = cover_effect && (p4_op_q.op == NB_OP_ATOMIC);
  assign cover_writeback = cover_effect && (p4_op_q.op == NB_OP_WRITE_BACK);
  assign cover_notice = cover_effect && (p4_op_q.op == NB_OP_EVICT_NOTICE);
  assign cover_stale = !p4_look_q.sf_hit || !p4_look_q.in_presence;
  assign cover_dead = p4_rec_q.dead && !p4_look_q.sample;
  assign cover_allocated = !p4_look_q.llc_hit && line_allocated();

  // Reads
  cp_read_shared_no_holder :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_read_shared && (p4_look_q.others == '0));
  cp_read_shared_shared_holders :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_read_shared && (p4_look_q.others != '0) && !p4_look_q.owner);
  cp_read_shared_exclusive_owner :
  cover property (@(posedge clk) disable iff (!rst_n) cover_read_shared && p4_look_q.owner);
  cp_read_shared_llc_hit_no_holder :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_read_shared && p4_look_q.llc_hit && (p4_look_q.others == '0));
  cp_read_unique_no_holder :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_read_unique && (p4_look_q.others == '0));
  cp_read_unique_shared_holders :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_read_unique && (p4_look_q.others != '0) && !p4_look_q.owner);
  cp_read_unique_exclusive_owner :
  cover property (@(posedge clk) disable iff (!rst_n) cover_read_unique && p4_look_q.owner);
  cp_upgrade_in_presence_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_upgrade && p4_look_q.in_presence && (p4_look_q.others == '0));
  cp_upgrade_in_presence_with_sharers :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_upgrade && p4_look_q.in_presence && (p4_look_q.others != '0));
  cp_upgrade_not_in_presence :
  cover property (@(posedge clk) disable iff (!rst_n) cover_upgrade && !p4_look_q.in_presence);

  // Atomics
  cp_atomic_llc_hit :
  cover property (@(posedge clk) disable iff (!rst_n) cover_atomic && p4_look_q.llc_hit);
  cp_atomic_llc_miss :
  cover property (@(posedge clk) disable iff (!rst_n) cover_atomic && !p4_look_q.llc_hit);
  cp_atomic_with_holders :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_atomic && p4_look_q.sf_hit && (p4_look_q.presence != '0));

  // WriteBack and EvictNotice, one point per row of the allocation table
  cp_writeback_stale :
  cover property (@(posedge clk) disable iff (!rst_n) cover_writeback && cover_stale);
  cp_notice_stale :
  cover property (@(posedge clk) disable iff (!rst_n) cover_notice && cover_stale);
  cp_writeback_hit_live :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && p4_look_q.llc_hit && !cover_dead);
  cp_writeback_hit_dead :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && p4_look_q.llc_hit && cover_dead);
  cp_notice_hit_live :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_notice && !cover_stale && p4_look_q.llc_hit && !cover_dead);
  cp_notice_hit_dead :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_notice && !cover_stale && p4_look_q.llc_hit && cover_dead);
  cp_notice_miss_live :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_notice && !cover_stale && !p4_look_q.llc_hit && !cover_dead);
  cp_dead_hint_line_already_victimized :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_notice && !cover_stale && !p4_look_q.llc_hit && cover_dead);
  cp_writeback_miss_live_allocates :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && !p4_look_q.llc_hit && !cover_dead && cover_allocated);
  cp_writeback_miss_live_bypasses :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && !p4_look_q.llc_hit && !cover_dead && !cover_allocated);
  cp_writeback_dirty_miss_dead_allocates :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && !p4_look_q.llc_hit && cover_dead && p4_rec_q.dirty &&
      cover_allocated);
  cp_writeback_dirty_miss_dead_to_memory :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && !p4_look_q.llc_hit && cover_dead && p4_rec_q.dirty &&
      !cover_allocated);
  cp_writeback_clean_miss_dead_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && !cover_stale && !p4_look_q.llc_hit && cover_dead && !p4_rec_q.dirty);
  cp_writeback_allocates_over_valid_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_writeback && cover_allocated && p4_look_q.llc_vic_found && !p4_look_q.llc_vic_invalid);

  // Hazards: a read that misses takes its data from a write-back buffer
  cp_read_forwarded_from_wbb :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_all_p1_valid && pipe_all_p1_result.fwd && (pipe_all_p1_result.outcome == NB_P1_PROCEED));
  cp_miss_on_line_dirty_in_wbb :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.fwd_valid);
  cp_pass_waits_on_busy_way :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.repass);
  cp_snoop_filter_victim_back_invalidated :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_trk_alloc_valid_p4 && (pipe_trk_alloc_rec_p4.op == NB_OP_DATA_WRITE) &&
      (pipe_trk_alloc_plan_p4.snoop_targets != '0));

  // I/O and stash
  cp_stash_to_owned_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_IO_WRITE) && p4_rec_q.stash && p4_look_q.owner);
  cp_stash_llc_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_IO_WRITE) && p4_rec_q.stash && !p4_look_q.llc_hit);
  cp_io_write_without_stash_llc_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_IO_WRITE) && !p4_rec_q.stash && p4_look_q.llc_hit);
  cp_io_read_with_holders :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_IO_READ) && p4_look_q.sf_hit);

  // Maintenance, reclaim, flush and scrub passes
  cp_range_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_LINE) && !p4_rec_q.maint_inval);
  cp_range_clean_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_LINE) && p4_rec_q.maint_inval);
  cp_setway_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_SETWAY) && (p4_op_q.maint_kind == NB_MAINT_CLEAN));
  cp_setway_clean_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_SETWAY) &&
      (p4_op_q.maint_kind == NB_MAINT_CLEAN_INVAL));
  cp_reclaim_walk_step :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_SETWAY) && (p4_op_q.maint_kind == NB_MAINT_RECLAIM));
  cp_reclaim_walk_evicts_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_SETWAY) &&
      (p4_op_q.maint_kind == NB_MAINT_RECLAIM) && p4_llc_q[p4_op_q.setway_way].valid &&
      !dec_llc_next[p4_op_q.setway_way].valid);
  cp_flush_step_beside_core_request :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_SETWAY) &&
      (p4_op_q.maint_kind == NB_MAINT_FLUSH_LLC) && arb_pipe_valid_p0 &&
      (arb_pipe_op_p0.src == NB_SRC_CORE));
  cp_flush_step_cleans_dirty_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    cover_effect && (p4_op_q.op == NB_OP_MAINT_SETWAY) &&
      (p4_op_q.maint_kind == NB_MAINT_FLUSH_LLC) && p4_llc_q[p4_op_q.setway_way].valid &&
      p4_llc_q[p4_op_q.setway_way].dirty);
  cp_scrub_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cover_effect && (p4_op_q.op == NB_OP_SCRUB));

endmodule

bind nb_tag_pipe nb_tag_pipe_chk #(.LLC_SETS(LLC_SETS)) u_chk (.*);
