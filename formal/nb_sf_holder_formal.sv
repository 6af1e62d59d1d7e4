// Proof harness for the SF holder rule on P3 and P4 of the tag pipe

module nb_sf_holder_formal
  import nb_pkg::*;
  import nb_tag_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_PNR
) (
  input nb_pipe_op_t   op,
  input nb_pipe_rec_t  rec,
  input logic          fwd,
  input nb_trk_t       fwd_wbb,
  input nb_llc_row_t   llc_row,
  input nb_sf_row_t    sf_row,
  input nb_llc_ways_t  llc_ce,
  input nb_sf_ways_t   sf_ce,
  input logic          llc_mark,
  input logic          sf_mark,
  input nb_llc_ways_t  llc_busy,
  input nb_sf_ways_t   sf_busy,
  input nb_llc_ways_t  alloc_mask,
  input nb_sf_way_t    sf_pointer,
  input logic          flush_active,
  input logic          reclaim_evict
);

  nb_tag_look_t    look;
  logic            upd_valid;
  nb_trk_plan_t    upd_plan;
  logic            alloc_valid;
  nb_trk_rec_t     alloc_rec;
  nb_trk_plan_t    alloc_plan;
  nb_sf_row_t      sf_next;

  // Unused decision outputs
  logic            spare_free;
  logic            bank_valid   [2];
  nb_bank_req_t    bank_req     [2];
  logic            credit_valid;
  logic            credit_egress;
  logic      [1:0] credit_bankq;
  logic            err_valid;
  nb_err_evt_t     err;
  nb_tag_err_cnt_t err_cnt;
  logic            lrn_valid;
  nb_lrn_evt_t     lrn;
  nb_llc_row_t     llc_next;
  logic            llc_mark_next;
  logic            sf_mark_next;
  logic            pointer_move;
  nb_sf_way_t      pointer_next;
  logic            maint_valid;
  nb_maint_pkg::nb_maint_p4_t maint_result;

  nb_tag_lookup #(
    .LLC_SETS(LLC_SETS)
  ) u_lookup (
    .line      (op.line),
    .core      (op.core),
    .llc_row   (llc_row),
    .sf_row    (sf_row),
    .llc_busy  (llc_busy),
    .sf_busy   (sf_busy),
    .part      (rec.part),
    .alloc_mask(alloc_mask),
    .sf_pointer(sf_pointer),
    .look      (look)
  );

  nb_decide #(
    .LLC_SETS(LLC_SETS)
  ) u_decide (
    .valid        (1'b1),
    .op           (op),
    .rec          (rec),
    .fwd          (fwd),
    .fwd_wbb      (fwd_wbb),
    .look         (look),
    .llc_row      (llc_row),
    .sf_row       (sf_row),
    .llc_ce       (llc_ce),
    .llc_ue       ('0),
    .sf_ce        (sf_ce),
    .sf_ue        ('0),
    .llc_mark     (llc_mark),
    .sf_mark      (sf_mark),
    .upd_valid    (upd_valid),
    .upd_plan     (upd_plan),
    .alloc_valid  (alloc_valid),
    .alloc_rec    (alloc_rec),
    .alloc_plan   (alloc_plan),
    .spare_free   (spare_free),
    .bank_valid   (bank_valid),
    .bank_req     (bank_req),
    .credit_valid (credit_valid),
    .credit_egress(credit_egress),
    .credit_bankq (credit_bankq),
    .err_valid    (err_valid),
    .err          (err),
    .err_cnt      (err_cnt),
    .lrn_valid    (lrn_valid),
    .lrn          (lrn),
    .llc_next     (llc_next),
    .sf_next      (sf_next),
    .llc_mark_next(llc_mark_next),
    .sf_mark_next (sf_mark_next),
    .pointer_move (pointer_move),
    .pointer_next (pointer_next),
    .flush_active (flush_active),
    .llc_busy     (llc_busy),
    .sf_busy      (sf_busy),
    .reclaim_evict(reclaim_evict),
    .maint_valid  (maint_valid),
    .maint_result (maint_result)
  );

  // Legal rows: invalid entries are all zero, a tag sits in one way of its
  // set at most, and X means exactly one holder
  always_comb begin
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      if (!sf_row[way].valid) assume (sf_row[way] == '0);
      if (sf_row[way].valid) assume (sf_row[way].presence != '0);
      if (sf_row[way].excl) assume ((sf_row[way].presence & (sf_row[way].presence - 1'b1)) == '0);
      for (int other = way + 1; other < NB_SF_WAYS; other++) begin
        assume (!(sf_row[way].valid && sf_row[other].valid && sf_row[way].tag == sf_row[other].tag));
      end
    end
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      if (!llc_row[way].valid) assume (llc_row[way] == '0);
      for (int other = way + 1; other < NB_LLC_WAYS; other++) begin
        assume (!(llc_row[way].valid && llc_row[other].valid &&
                  llc_row[way].tag == llc_row[other].tag));
      end
    end
  end

  // Passes that hold a tracker read their core from its record, and the
  // line travels with the operation
  always_comb begin
    if (op.op != NB_OP_SCRUB && op.op != NB_OP_MAINT_SETWAY) begin
      assume (rec.core == op.core);
    end
  end

  // Line of each SF way, rebuilt from its tag and the pass's set
  function automatic nb_line_addr_t sf_way_line(nb_sf_entry_t entry, nb_line_addr_t pass_line);
    return {entry.tag, pass_line[NB_SF_TAG_LSB-1:0]};
  endfunction

  nb_core_mask_t dropped  [NB_SF_WAYS];
  nb_core_mask_t excused  [NB_SF_WAYS];

  always_comb begin
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      logic          same_line;
      logic          kept;
      nb_core_mask_t keep;
      nb_core_mask_t by_evict;
      nb_core_mask_t by_cleanup;
      nb_core_mask_t by_snoop;
      nb_core_mask_t by_back_inval;

      same_line = sf_row[way].tag == nb_sf_tag_of(op.line);
      kept      = sf_next[way].valid && sf_next[way].tag == sf_row[way].tag;
      keep      = kept ? sf_next[way].presence : '0;
      dropped[way] = (sf_row[way].valid ? sf_row[way].presence : '0) & ~keep;

      by_evict = '0;
      if (op.op == NB_OP_WRITE_BACK || op.op == NB_OP_EVICT_NOTICE) by_evict[rec.core] = 1'b1;
      by_cleanup = '0;
      if (op.op == NB_OP_CLEANUP) by_cleanup[rec.cleanup_core] = 1'b1;
      by_snoop = (upd_valid && upd_plan.snoop_op == NB_SNP_INVALIDATE) ? upd_plan.snoop_targets : '0;
      by_back_inval = (alloc_valid && alloc_plan.snoop_op == NB_SNP_INVALIDATE &&
                       alloc_rec.line == sf_way_line(sf_row[way], op.line)) ?
                      alloc_plan.snoop_targets : '0;

      excused[way] = same_line ? (by_evict | by_cleanup | by_snoop) : by_back_inval;
    end
  end

  for (genvar way = 0; way < NB_SF_WAYS; way++) begin : g_way
    always_comb assert ((dropped[way] & ~excused[way]) == '0);
  end

endmodule
