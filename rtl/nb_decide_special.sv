// P4 decision rows of maintenance, scrub, atomic and I/O passes
//
// nb_decide handles reads, evictions and back-invalidation data itself. We
// decide the set/way, line, scrub and flush rows and the first and data passes
// of atomics and I/O operations, and nb_decide takes our plan, bank operation
// and spare-WBB record when the pass is one of ours. Row edits leave here as
// per-way masks that nb_decide applies under its own act, so nothing here
// waits for act except the marks, which feed nothing else in P4.

module nb_decide_special
  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;
  import nb_io_pkg::*;
(
  input  logic          valid,
  input  logic          act,
  input  nb_pipe_op_t   op,
  input  nb_pipe_rec_t  rec,
  input  nb_tag_look_t  look,
  input  nb_llc_row_t   llc_row,
  input  nb_sf_row_t    sf_row,
  input  nb_sf_set_t    sf_set,
  input  logic          llc_damaged,
  input  logic          sf_damaged,
  input  nb_llc_ways_t  llc_ue,
  input  nb_sf_ways_t   sf_ue,
  input  logic          flush_active,
  input  nb_llc_ways_t  llc_busy,
  input  nb_sf_ways_t   sf_busy,
  input  logic          reclaim_evict,
  // Flow flags back to nb_decide
  output logic          is_rmw,
  output logic          is_io_read,
  output logic          rmw_data,
  output logic          rmw_stash,
  output logic          rmw_in_place,
  output logic          rmw_alloc,
  output logic          rmw_victim_out,
  output logic          sw_victim,
  output logic          special_wait,
  // Plans, bank operation and spare WBB record
  output logic          plan_valid,
  output nb_trk_plan_t  plan,
  output nb_trk_rec_t   setway_rec,
  output nb_trk_plan_t  setway_plan,
  input  nb_bank_req_t  req_base,
  output logic          bank_valid,
  output nb_bank_req_t  bank_req,
  // Row edits, applied by nb_decide when the pass acts
  output nb_llc_ways_t  llc_clear,
  output nb_llc_ways_t  llc_clean,
  output logic          sf_clear,
  output logic          sf_share,
  output logic          llc_mark_next,
  output logic          sf_mark_next,
  // Maintenance engine
  output logic          maint_valid,
  output nb_maint_p4_t  maint_result
);

  nb_llc_entry_t hit_entry;
  nb_llc_entry_t vic_entry;

  assign hit_entry = llc_row[look.llc_way];
  assign vic_entry = look.llc_vic_entry;

  // ---------------------------------------------------------------------------
  // Maintenance, scrub and flush rows
  // ---------------------------------------------------------------------------

  // Set/way passes act on one way of the LLC row and own no tracker. A dirty
  // line leaves through the spare WBB exactly like a dirty victim.
  logic          is_setway;
  logic          is_scrub;
  nb_llc_way_t   sw_way;
  nb_llc_entry_t sw_entry;
  logic          sw_busy;
  logic          sw_take;
  logic          sw_inval;
  logic          sw_wait;
  logic          sw_clear_marks;

  assign is_setway = (op.op == NB_OP_MAINT_SETWAY);
  assign is_scrub  = (op.op == NB_OP_SCRUB);
  assign sw_way    = op.setway_way;
  assign sw_entry  = llc_row[sw_way];
  assign sw_busy   = llc_busy[sw_way];

  always_comb begin
    sw_take  = 1'b0;
    sw_inval = 1'b0;
    unique case (op.maint_kind)
      NB_MAINT_CLEAN: sw_take = is_setway && sw_entry.valid;
      NB_MAINT_CLEAN_INVAL, NB_MAINT_FLUSH_LLC: begin
        sw_take  = is_setway && sw_entry.valid;
        sw_inval = 1'b1;
      end
      NB_MAINT_RECLAIM: begin
        sw_take  = is_setway && reclaim_evict;
        sw_inval = 1'b1;
      end
      default: ;
    endcase
  end

  assign sw_victim = sw_take && !sw_busy && sw_entry.dirty;
  assign sw_wait   = sw_victim && !op.spare_valid;
  assign sw_clear_marks = is_setway && ((op.maint_kind == NB_MAINT_FLUSH_LLC) ||
                                        (op.maint_kind == NB_MAINT_SF_PROBE) ||
                                        (op.maint_kind == NB_MAINT_DAMAGE_CLEAR));

  // Line passes are coherent. The record's core is not a holder, so the whole
  // presence vector is snooped.
  logic          is_ml;
  logic          is_ml_data;
  logic          ml_inval;
  logic          ml_owner;
  logic          ml_llc_dirty;
  nb_core_mask_t ml_holders;

  assign is_ml        = (op.op == NB_OP_MAINT_LINE);
  assign is_ml_data   = (op.op == NB_OP_DATA_WRITE) && (rec.op == NB_OP_MAINT_LINE);
  assign ml_inval     = rec.maint_inval;
  assign ml_holders   = look.sf_hit ? sf_row[look.sf_way].presence : '0;
  assign ml_owner     = look.sf_hit && sf_row[look.sf_way].excl;
  assign ml_llc_dirty = is_ml && look.llc_hit && hit_entry.dirty && !ml_owner;

  // Scrub of a valid way that no operation owns
  logic scrub_go;

  assign scrub_go = is_scrub && sw_entry.valid && !sw_busy;

  // Feedback to the engine
  always_comb begin
    maint_result       = '0;
    maint_result.scrub = is_scrub;
    maint_result.kind  = op.maint_kind;
    maint_result.busy  = is_scrub ? (sw_entry.valid && sw_busy) : ((sw_take && sw_busy) || sw_wait);
    maint_result.index = sf_set;
    maint_result.way   = sw_way;
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      maint_result.sf_valid[way] = sf_row[way].valid;
      maint_result.sf_busy[way]  = sf_busy[way];
      maint_result.sf_line[way]  = {sf_row[way].tag, op.line[NB_SF_TAG_LSB-1:0]};
    end
  end

  assign maint_valid = valid && (is_setway || is_scrub);

  // ---------------------------------------------------------------------------
  // Atomics and I/O line operations. A first pass invalidates every holder
  // (an I/O read only asks an owner to share) and gathers the old line; the
  // data pass after the modify step places the new line.
  // ---------------------------------------------------------------------------

  logic is_amo;
  logic is_io_write;
  logic amo_reserved;
  logic amo_error;
  logic sf_excl;
  logic rmw_full;
  logic rmw_keep_owner;
  logic rmw_gather;
  logic rmw_poison;
  logic io_read_owner;
  logic io_read_poison;

  assign is_amo         = (op.op == NB_OP_ATOMIC);
  assign is_io_write    = (op.op == NB_OP_IO_WRITE);
  assign is_io_read     = (op.op == NB_OP_IO_READ);
  assign amo_reserved   = is_amo && rec.amo_reserved;
  assign amo_error      = is_amo && (amo_reserved || rec.amo_misaligned);
  assign is_rmw         = (is_amo && !amo_error) || is_io_write;
  assign sf_excl        = look.sf_hit && sf_row[look.sf_way].excl;
  assign rmw_full       = is_io_write && nb_io_txn_full(rec.txn);
  assign rmw_keep_owner = is_rmw && sf_excl && !rmw_full;
  assign rmw_gather     = is_rmw && !sf_excl && !rmw_full;
  assign rmw_poison     = rmw_gather &&
                          ((llc_damaged && !look.llc_hit) || (sf_damaged && !look.sf_hit));
  assign io_read_owner  = is_io_read && sf_excl;
  assign io_read_poison = is_io_read && !sf_excl &&
                          ((llc_damaged && !look.llc_hit) || (sf_damaged && !look.sf_hit));

  // Data pass: update in place, allocate (atomics and stashes), or memory
  logic rmw_may_alloc;
  logic rmw_wait;
  logic rmw_to_mem;
  logic rmw_victim_wait;

  assign rmw_data        = (op.op == NB_OP_DATA_WRITE) &&
                           ((rec.op == NB_OP_ATOMIC) || (rec.op == NB_OP_IO_WRITE));
  assign rmw_stash       = (rec.op == NB_OP_IO_WRITE) && rec.stash;
  assign rmw_may_alloc   = (rec.op == NB_OP_ATOMIC) || rmw_stash;
  // While a flush runs the result goes to memory and an LLC copy is dropped
  assign rmw_in_place    = rmw_data && look.llc_hit && !flush_active;
  assign rmw_alloc       = rmw_data && !look.llc_hit && rmw_may_alloc && look.llc_vic_found &&
                           !flush_active;
  assign rmw_wait        = rmw_data && !look.llc_hit && rmw_may_alloc && !look.llc_vic_found &&
                           !flush_active &&
                           look.llc_vic_wait;
  assign rmw_to_mem      = rmw_data && !rmw_in_place && !rmw_alloc && !rmw_wait;
  assign rmw_victim_out  = rmw_alloc && !look.llc_vic_invalid && vic_entry.dirty;
  assign rmw_victim_wait = rmw_victim_out && !op.spare_valid;

  assign special_wait = sw_wait || rmw_wait || rmw_victim_wait;

  // ---------------------------------------------------------------------------
  // Row images
  // ---------------------------------------------------------------------------

  // A way is either emptied or cleaned, never both, because each edit
  // belongs to its own flow
  always_comb begin
    llc_clear = '0;
    llc_clean = '0;
    if (sw_take && !sw_busy) begin
      if (sw_inval) llc_clear[sw_way] = 1'b1;
      else llc_clean[sw_way] = 1'b1;
    end
    if (look.llc_hit && (io_read_owner || is_ml_data || (is_ml && ml_inval) ||
                         (rmw_data && flush_active))) begin
      llc_clear[look.llc_way] = 1'b1;
    end
    if (ml_llc_dirty && !ml_inval) begin
      llc_clean[look.llc_way] = 1'b1;
    end
  end

  // A clean leaves the holders and drops exclusivity, a clean-invalidate
  // frees the entry while its snoops are still out
  assign sf_clear = look.sf_hit && (is_rmw || (is_ml && ml_inval));
  assign sf_share = io_read_owner || (is_ml && look.sf_hit && !ml_inval);

  // Flush walks and the damaged-mark clear rewrite the marks of the rows they
  // visit, keeping only damage found by the visit itself
  always_comb begin
    llc_mark_next = llc_damaged;
    sf_mark_next  = sf_damaged;
    if (act && sw_clear_marks) begin
      if (op.maint_kind != NB_MAINT_SF_PROBE) llc_mark_next = (llc_ue != '0);
      if (op.maint_kind != NB_MAINT_FLUSH_LLC) sf_mark_next = (sf_ue != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Plans
  // ---------------------------------------------------------------------------

  assign plan_valid = is_ml || is_ml_data || amo_error || is_rmw || is_io_read || rmw_data;

  always_comb begin
    plan = '0;
    if (is_ml) begin
      plan.snoop_targets      = (ml_inval || ml_owner) ? ml_holders : '0;
      plan.snoop_op           = ml_inval ? NB_SNP_INVALIDATE : NB_SNP_SHARED;
      plan.snoop_owner        = ml_owner;
      plan.bank_read          = ml_llc_dirty;
      plan.mem_write          = ml_llc_dirty;
      plan.mem_write_if_dirty = ml_owner && ml_inval;
      plan.data_pass_if_dirty = ml_owner && !ml_inval;
    end else if (is_ml_data) begin
      plan.mem_write = 1'b1;
    end else if (amo_error) begin
      plan.send_rsp     = 1'b1;
      plan.rsp_op       = NB_RSP_ERROR;
      plan.log_protocol = amo_reserved;
    end else if (is_rmw) begin
      plan.snoop_targets = look.presence;
      plan.snoop_op      = NB_SNP_INVALIDATE;
      plan.snoop_owner   = rmw_keep_owner;
      plan.bank_read     = rmw_gather && look.llc_hit;
      plan.mem_read      = rmw_gather && !look.llc_hit;
      plan.force_poison  = rmw_poison;
      plan.modify        = 1'b1;
      plan.data_pass     = 1'b1;
      plan.send_dat      = is_amo;
      plan.grant         = NB_MESI_I;
    end else if (is_io_read) begin
      plan.snoop_targets      = io_read_owner ? look.presence : '0;
      plan.snoop_op           = NB_SNP_SHARED;
      plan.snoop_owner        = io_read_owner;
      plan.mem_write_if_dirty = io_read_owner;
      plan.bank_read          = !io_read_owner && look.llc_hit;
      plan.mem_read           = !io_read_owner && !look.llc_hit;
      plan.force_poison       = io_read_poison;
      plan.io_read            = 1'b1;
    end else if (rmw_data) begin
      plan.bank_write = rmw_in_place || rmw_alloc;
      plan.mem_write  = rmw_to_mem;
    end
  end

  // A dirty set/way line leaves through the spare WBB
  always_comb begin
    setway_rec            = '0;
    setway_plan           = '0;
    setway_rec.src        = NB_SRC_TRACKER;
    setway_rec.core       = rec.core;
    setway_rec.op         = NB_OP_WRITE_BACK;
    setway_rec.line       = {sw_entry.tag, op.line[NB_LLC_TAG_LSB-1:0]};
    setway_rec.part       = sw_entry.part;
    setway_rec.cls        = sw_entry.cls;
    setway_rec.dirty      = 1'b1;
    setway_rec.maint      = 1'b1;
    setway_plan.bank_read = 1'b1;
    setway_plan.mem_write = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Bank operation
  // ---------------------------------------------------------------------------

  always_comb begin
    bank_valid = 1'b0;
    bank_req   = req_base;
    if (sw_victim) begin
      bank_valid   = 1'b1;
      bank_req.op  = NB_BANK_READ_BUF;
      bank_req.way = sw_way;
      bank_req.tag = sw_entry.tag;
      bank_req.trk = op.spare_wbb;
    end else if (ml_llc_dirty) begin
      bank_valid   = 1'b1;
      bank_req.op  = NB_BANK_READ_BUF;
      bank_req.way = look.llc_way;
    end else if (scrub_go) begin
      bank_valid   = 1'b1;
      bank_req.op  = NB_BANK_SCRUB;
      bank_req.way = sw_way;
      bank_req.tag = sw_entry.tag;
    end
  end

endmodule
