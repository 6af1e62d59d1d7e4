// P4 of the tag pipeline: the decision table
//
// From the operation, its tracker record and what P3 found, this picks the
// flow, builds the plan for the pass's own tracker and, when a dirty LLC
// victim or a back-invalidation is left behind, the record and plan that turn
// the spare WBB into a live tracker. It also builds the new row images for
// P5, the bank operations, the unused credits, error counts and the learning
// event. A pass that must wait (every candidate way busy) changes no row. The
// rows of maintenance, scrub, atomic and I/O passes are in nb_decide_special.

module nb_decide
  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;
  import nb_io_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input  logic                  valid,
  input  nb_pipe_op_t           op,
  input  nb_pipe_rec_t          rec,
  input  logic                  fwd,
  input  nb_trk_t               fwd_wbb,
  input  nb_tag_look_t          look,
  input  nb_llc_row_t           llc_row,
  input  nb_sf_row_t            sf_row,
  input  nb_llc_ways_t          llc_ce,
  input  nb_llc_ways_t          llc_ue,
  input  nb_sf_ways_t           sf_ce,
  input  nb_sf_ways_t           sf_ue,
  input  logic                  llc_mark,
  input  logic                  sf_mark,
  // Plans
  output logic                  upd_valid,
  output nb_trk_plan_t          upd_plan,
  output logic                  alloc_valid,
  output nb_trk_rec_t           alloc_rec,
  output nb_trk_plan_t          alloc_plan,
  output logic                  spare_free,
  // Bank operations and credits
  output logic                  bank_valid   [2],
  output nb_bank_req_t          bank_req     [2],
  output logic                  credit_valid,
  output logic                  credit_egress,
  output logic            [1:0] credit_bankq,
  // Errors and events
  output logic                  err_valid,
  output nb_err_evt_t           err,
  output nb_tag_err_cnt_t       err_cnt,
  output logic                  lrn_valid,
  output nb_lrn_evt_t           lrn,
  // Row images and SF pointer
  output nb_llc_row_t           llc_next,
  output nb_sf_row_t            sf_next,
  output logic                  llc_mark_next,
  output logic                  sf_mark_next,
  output logic                  pointer_move,
  output nb_sf_way_t            pointer_next,
  // Maintenance, scrub and flush
  input  logic                  flush_active,
  input  nb_llc_ways_t          llc_busy,
  input  nb_sf_ways_t           sf_busy,
  input  logic                  reclaim_evict,
  output logic                  maint_valid,
  output nb_maint_p4_t          maint_result
);

  localparam logic [NB_RRPV_W-1:0] RrpvLive = 2'd2;
  localparam logic [NB_RRPV_W-1:0] RrpvDead = 2'd3;

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------

  nb_llc_set_t                    llc_set;
  nb_sf_set_t                     sf_set;
  nb_bank_t                       bank;
  logic        [NB_LLC_ROW_W-1:0] llc_row_index;
  logic        [ NB_SF_ROW_W-1:0] sf_row_index;
  logic        [NB_LLC_TAG_W-1:0] llc_tag;
  logic        [ NB_SF_TAG_W-1:0] sf_tag;

  assign llc_set       = nb_llc_set_of(op.line, LLC_SETS);
  assign sf_set        = nb_sf_set_of(op.line, LLC_SETS);
  assign bank          = nb_bank_of(op.line);
  assign llc_row_index = llc_set[NB_LLC_SET_W-1:NB_BANK_W];
  assign sf_row_index  = sf_set[NB_SF_SET_W-1:NB_BANK_W];
  assign llc_tag       = nb_llc_tag_of(op.line);
  assign sf_tag        = nb_sf_tag_of(op.line);

  // ---------------------------------------------------------------------------
  // Flow classification
  // ---------------------------------------------------------------------------

  nb_core_t      core;
  nb_core_mask_t core_bit;
  logic          is_rs;
  logic          is_ru;
  logic          is_upg;
  logic          is_read;
  logic          upg_grant;
  logic          as_ru;
  logic          data_read;
  logic          owner;
  logic          is_wb;
  logic          is_en;
  logic          is_evict;
  logic          is_data;
  logic          is_cleanup;
  logic          has_tracker;

  assign core        = rec.core;
  assign core_bit    = nb_core_mask_t'(1) << core;
  assign is_rs       = (op.op == NB_OP_READ_SHARED);
  assign is_ru       = (op.op == NB_OP_READ_UNIQUE);
  assign is_upg      = (op.op == NB_OP_UPGRADE);
  assign is_read     = is_rs || is_ru || is_upg;
  assign upg_grant   = is_upg && look.in_presence;
  assign as_ru       = is_ru || (is_upg && !look.in_presence);
  assign data_read   = is_rs || as_ru;
  assign owner       = look.owner;
  assign is_wb       = (op.op == NB_OP_WRITE_BACK);
  assign is_en       = (op.op == NB_OP_EVICT_NOTICE);
  assign is_evict    = is_wb || is_en;
  assign is_data     = (op.op == NB_OP_DATA_WRITE) && (rec.op == NB_OP_DATA_WRITE);
  assign is_cleanup  = (op.op == NB_OP_CLEANUP);
  assign has_tracker = (op.op != NB_OP_SCRUB) && (op.op != NB_OP_MAINT_SETWAY);

  // Flush rule
  logic flush_wb;
  logic maint_like;

  nb_llc_entry_t hit_entry;
  nb_llc_entry_t vic_entry;
  nb_sf_entry_t  sf_vic_entry;

  // P3 reads both victim entries out of the row, so the limit choice made in
  // P4 only picks one of two registered entries instead of indexing the row
  assign hit_entry    = llc_row[look.llc_way];
  assign vic_entry    = look.llc_vic_entry;
  assign sf_vic_entry = sf_row[look.sf_vic_way];

  logic llc_damaged;
  logic sf_damaged;

  assign llc_damaged = llc_mark || (llc_ue != '0);
  assign sf_damaged  = sf_mark || (sf_ue != '0);

  // Reads: SF way, data source, grant
  logic       fwd_take;
  logic       sf_new;
  nb_sf_way_t sf_take_way;
  logic       back_inval;
  logic       read_wait;
  logic       llc_source;
  logic       grant_dirty;
  logic       poison;
  logic       by_hit;
  nb_mesi_e   grant;

  // The owner and an LLC hit come before a forwarding WBB, so a read that
  // matched one in P1 drops it here and the WBB's pin ends with this plan
  assign fwd_take = fwd && data_read && !owner && !look.llc_hit;
  assign sf_new = is_read && !look.sf_hit;
  assign sf_take_way = look.sf_hit ? look.sf_way : look.sf_vic_way;
  assign back_inval = sf_new && look.sf_vic_found && !look.sf_vic_invalid;
  assign read_wait = sf_new && (!look.sf_vic_found || (back_inval && !op.spare_valid));
  assign llc_source = data_read && !owner && look.llc_hit;
  assign grant_dirty = llc_source && hit_entry.dirty && (as_ru || (look.others == '0));
  assign poison      = data_read && !owner &&
                       ((llc_damaged && !look.llc_hit && !fwd_take) || (sf_damaged && !look.sf_hit));
  assign by_hit = is_rs && llc_source && !poison;

  always_comb begin
    if (owner) begin
      grant = is_rs ? NB_MESI_S : NB_MESI_E;
    end else if (is_rs && (look.others != '0)) begin
      grant = NB_MESI_S;
    end else begin
      grant = grant_dirty ? NB_MESI_M : NB_MESI_E;
    end
  end

  // Evictions. One with a class above C4 only gets its WbAck.
  logic dead;
  logic ev_apply;
  logic ev_stale;
  logic wb_hit;
  logic wb_miss;
  logic wb_alloc;
  logic wb_wait;
  logic wb_to_mem;
  logic victim_out;
  logic victim_wait;

  assign dead = rec.dead && !look.sample;
  assign ev_stale = !(look.sf_hit && look.in_presence);
  assign ev_apply = is_evict && !ev_stale && (rec.cls <= NB_CLASS_C4);
  assign wb_hit = is_wb && ev_apply && look.llc_hit && !flush_wb;
  assign wb_miss = is_wb && ev_apply && !look.llc_hit;
  assign wb_alloc = wb_miss && look.llc_vic_found && (!dead || (rec.dirty && look.llc_vic_invalid)) &&
                    !flush_wb;
  assign wb_wait = wb_miss && !dead && !look.llc_vic_found && look.llc_vic_wait && !flush_wb;
  assign wb_to_mem = (wb_miss && !wb_alloc && !wb_wait && rec.dirty) || flush_wb;
  assign victim_out = wb_alloc && !look.llc_vic_invalid && vic_entry.dirty;
  assign victim_wait = victim_out && !op.spare_valid;

  // Data pass of a back-invalidation. Maintenance ones never allocate and
  // drop the LLC copy.
  logic data_in_place;
  logic data_drop_copy;
  logic data_alloc;
  logic data_to_mem;

  assign data_in_place = is_data && look.llc_hit && !maint_like;
  assign data_drop_copy = is_data && look.llc_hit && maint_like;
  assign data_alloc     = is_data && !look.llc_hit && !maint_like && look.llc_vic_found &&
                          look.llc_vic_invalid;
  assign data_to_mem = is_data && !data_in_place && !data_alloc;

  // While a flush runs a dirty WriteBack goes to memory and takes the LLC
  // copy with it
  assign flush_wb   = flush_active && is_wb && ev_apply && rec.dirty;
  assign maint_like = rec.maint || flush_active;

  // Maintenance, scrub, atomic and I/O rows, decided in nb_decide_special
  logic         is_rmw;
  logic         is_io_read;
  logic         rmw_data;
  logic         rmw_stash;
  logic         rmw_in_place;
  logic         rmw_alloc;
  logic         rmw_victim_out;
  logic         sw_victim;
  logic         special_wait;
  nb_llc_ways_t special_llc_clear;
  nb_llc_ways_t special_llc_clean;
  logic         special_sf_clear;
  logic         special_sf_share;

  logic repass;
  logic act;

  assign repass = read_wait || wb_wait || victim_wait || special_wait;
  assign act    = valid && !repass;

  // Bank operation base
  nb_bank_req_t req_base;

  always_comb begin
    req_base      = '0;
    req_base.bank = bank;
    req_base.row  = llc_row_index;
    req_base.tag  = llc_tag;
    req_base.trk  = op.trk;
  end

  logic         special_plan_valid;
  nb_trk_plan_t special_plan;
  nb_trk_rec_t  setway_rec;
  nb_trk_plan_t setway_plan;
  logic         special_bank_valid;
  nb_bank_req_t special_bank_req;

  nb_decide_special u_special (
    .valid         (valid),
    .act           (act),
    .op            (op),
    .rec           (rec),
    .look          (look),
    .llc_row       (llc_row),
    .sf_row        (sf_row),
    .sf_set        (sf_set),
    .llc_damaged   (llc_damaged),
    .sf_damaged    (sf_damaged),
    .llc_ue        (llc_ue),
    .sf_ue         (sf_ue),
    .flush_active  (flush_active),
    .llc_busy      (llc_busy),
    .sf_busy       (sf_busy),
    .reclaim_evict (reclaim_evict),
    .is_rmw        (is_rmw),
    .is_io_read    (is_io_read),
    .rmw_data      (rmw_data),
    .rmw_stash     (rmw_stash),
    .rmw_in_place  (rmw_in_place),
    .rmw_alloc     (rmw_alloc),
    .rmw_victim_out(rmw_victim_out),
    .sw_victim     (sw_victim),
    .special_wait  (special_wait),
    .plan_valid    (special_plan_valid),
    .plan          (special_plan),
    .setway_rec    (setway_rec),
    .setway_plan   (setway_plan),
    .req_base      (req_base),
    .bank_valid    (special_bank_valid),
    .bank_req      (special_bank_req),
    .llc_clear     (special_llc_clear),
    .llc_clean     (special_llc_clean),
    .sf_clear      (special_sf_clear),
    .sf_share      (special_sf_share),
    .llc_mark_next (llc_mark_next),
    .sf_mark_next  (sf_mark_next),
    .maint_valid   (maint_valid),
    .maint_result  (maint_result)
  );

  // ---------------------------------------------------------------------------
  // Row images
  // ---------------------------------------------------------------------------

  nb_llc_entry_t new_line;
  nb_sf_entry_t  sf_entry;
  nb_sf_ways_t   nru_after;

  always_comb begin
    new_line       = '0;
    new_line.valid = 1'b1;
    new_line.tag   = llc_tag;
    if (data_alloc) begin
      new_line.dirty = 1'b1;
      new_line.cls   = NB_CLASS_C2;
      new_line.part  = rec.part;
      new_line.rrpv  = RrpvDead;
    end else if (rmw_data) begin
      new_line.dirty = 1'b1;
      new_line.cls   = rmw_stash ? NB_CLASS_C4 : NB_CLASS_C3;
      new_line.part  = rec.part;
      new_line.rrpv  = rmw_stash ? '0 : RrpvLive;
    end else begin
      new_line.dirty = rec.dirty;
      new_line.cls   = rec.cls;
      new_line.part  = rec.part;
      new_line.rrpv  = dead ? RrpvDead : RrpvLive;
    end
  end

  // LLC
  always_comb begin
    llc_next = llc_row;
    if (act) begin
      if (look.llc_hit) begin
        if (is_rs && owner) begin
          llc_next[look.llc_way] = '0;
        end
        if (llc_source) begin
          llc_next[look.llc_way].rrpv = '0;
          llc_next[look.llc_way].cls  = NB_CLASS_C4;
          if (grant_dirty) llc_next[look.llc_way].dirty = 1'b0;
        end
        if (upg_grant) begin
          llc_next[look.llc_way].dirty = 1'b0;
        end
        if (wb_hit) begin
          llc_next[look.llc_way].dirty = hit_entry.dirty || rec.dirty;
          llc_next[look.llc_way].cls   = rec.cls;
          if (dead) llc_next[look.llc_way].rrpv = RrpvDead;
        end
        if (is_en && ev_apply && dead) begin
          llc_next[look.llc_way].rrpv = RrpvDead;
        end
        if (data_in_place) begin
          llc_next[look.llc_way].dirty = 1'b1;
        end
        if (data_drop_copy) begin
          llc_next[look.llc_way] = '0;
        end
      end
      if (wb_alloc || data_alloc || rmw_alloc) begin
        for (int way = 0; way < NB_LLC_WAYS; way++) begin
          llc_next[way].rrpv = look.llc_aged_rrpv[way];
        end
        llc_next[look.llc_vic_way] = new_line;
      end

      if (look.llc_hit && flush_wb) begin
        llc_next[look.llc_way] = '0;
      end

      // Maintenance, scrub, atomic and I/O edits
      if (rmw_in_place) begin
        llc_next[look.llc_way].dirty = 1'b1;
        if (rmw_stash) begin
          llc_next[look.llc_way].cls  = NB_CLASS_C4;
          llc_next[look.llc_way].rrpv = '0;
        end
      end
      for (int way = 0; way < NB_LLC_WAYS; way++) begin
        if (special_llc_clear[way]) llc_next[way] = '0;
        else if (special_llc_clean[way]) llc_next[way].dirty = 1'b0;
      end
    end
  end

  // SF
  always_comb begin
    sf_entry = look.sf_hit ? sf_row[look.sf_way] : '0;
    if (is_read) begin
      sf_entry.valid = 1'b1;
      sf_entry.nru   = 1'b1;
      sf_entry.tag   = sf_tag;
      if (is_rs && owner) begin
        sf_entry.presence = look.others | core_bit;
        sf_entry.excl     = 1'b0;
      end else if (is_rs && (look.others != '0)) begin
        sf_entry.presence = look.presence | core_bit;
        sf_entry.excl     = 1'b0;
      end else begin
        sf_entry.presence = core_bit;
        sf_entry.excl     = 1'b1;
      end
    end else if (ev_apply) begin
      sf_entry.presence = look.presence & ~core_bit;
      sf_entry.excl     = 1'b0;
    end else if (is_cleanup) begin
      sf_entry.presence = look.presence & ~(nb_core_mask_t'(1) << rec.cleanup_core);
    end
    if (sf_entry.presence == '0) begin
      sf_entry = '0;
    end
  end

  always_comb begin
    sf_next   = sf_row;
    nru_after = '0;
    if (act) begin
      if (is_read) begin
        sf_next[sf_take_way] = sf_entry;
        for (int way = 0; way < NB_SF_WAYS; way++) begin
          nru_after[way] = sf_next[way].nru;
        end
        // Setting the last clear bit clears every other one instead
        if (nru_after == '1) begin
          for (int way = 0; way < NB_SF_WAYS; way++) begin
            if (nb_sf_way_t'(way) != sf_take_way) sf_next[way].nru = 1'b0;
          end
        end
      end else if ((ev_apply || is_cleanup) && look.sf_hit) begin
        sf_next[look.sf_way] = sf_entry;
      end

      if (special_sf_clear) sf_next[look.sf_way] = '0;
      else if (special_sf_share) sf_next[look.sf_way].excl = 1'b0;
    end
  end

  assign pointer_move = act && back_inval;
  assign pointer_next  = (look.sf_vic_way == nb_sf_way_t'(NB_SF_WAYS - 1)) ? '0 :
                         look.sf_vic_way + 1'b1;

  // Ways this pass's line holds once the row is written
  logic        own_llc;
  nb_llc_way_t own_llc_way;
  logic        own_sf;
  nb_sf_way_t  own_sf_way;

  always_comb begin
    own_llc     = 1'b0;
    own_llc_way = look.llc_way;
    if (act && (wb_alloc || data_alloc || rmw_alloc)) begin
      own_llc     = 1'b1;
      own_llc_way = look.llc_vic_way;
    end else if (act && look.llc_hit) begin
      own_llc = llc_next[look.llc_way].valid;
    end
  end

  always_comb begin
    own_sf     = 1'b0;
    own_sf_way = look.sf_way;
    if (act && is_read) begin
      own_sf     = 1'b1;
      own_sf_way = sf_take_way;
    end else if (act && look.sf_hit) begin
      own_sf = sf_next[look.sf_way].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Plans
  // ---------------------------------------------------------------------------

  always_comb begin
    upd_plan = '0;
    if (repass) begin
      upd_plan.repass = 1'b1;
    end else if (is_read) begin
      upd_plan.wait_compack = 1'b1;
      upd_plan.fwd_valid    = fwd_take;
      upd_plan.fwd_wbb      = fwd_take ? fwd_wbb : '0;
      if (upg_grant) begin
        upd_plan.snoop_targets = look.others;
        upd_plan.snoop_op      = NB_SNP_INVALIDATE;
        upd_plan.send_rsp      = 1'b1;
        upd_plan.rsp_op        = NB_RSP_UPGRADE_GRANT;
        upd_plan.rsp_dirty     = look.llc_hit && hit_entry.dirty;
      end else if (owner) begin
        upd_plan.snoop_targets      = look.others;
        upd_plan.snoop_op           = is_rs ? NB_SNP_SHARED : NB_SNP_INVALIDATE;
        upd_plan.snoop_owner        = 1'b1;
        upd_plan.send_dat           = 1'b1;
        upd_plan.grant              = grant;
        upd_plan.grant_m_if_dirty   = as_ru;
        upd_plan.mem_write_if_dirty = is_rs;
      end else begin
        upd_plan.snoop_targets = as_ru ? look.others : '0;
        upd_plan.snoop_op      = as_ru ? NB_SNP_INVALIDATE : NB_SNP_SHARED;
        upd_plan.grant         = grant;
        upd_plan.grant_c4      = llc_source;
        upd_plan.force_poison  = poison;
        upd_plan.dat_by_hit    = by_hit;
        upd_plan.send_dat      = !by_hit;
        upd_plan.bank_read     = llc_source && !by_hit;
        upd_plan.mem_read      = !look.llc_hit && !fwd_take;
      end
    end else if (is_evict) begin
      upd_plan.send_rsp     = 1'b1;
      upd_plan.rsp_op       = NB_RSP_WB_ACK;
      upd_plan.bank_write   = wb_hit || wb_alloc;
      upd_plan.mem_write    = wb_to_mem;
      upd_plan.log_protocol = rec.cls > NB_CLASS_C4;
    end else if (is_data) begin
      upd_plan.bank_write = data_in_place || data_alloc;
      upd_plan.mem_write  = data_to_mem;
    end else if (special_plan_valid) begin
      upd_plan = special_plan;
    end
    upd_plan.own_llc = own_llc;
    upd_plan.llc_set = own_llc ? llc_set : '0;
    upd_plan.llc_way = own_llc ? own_llc_way : '0;
    upd_plan.own_sf  = own_sf;
    upd_plan.sf_set  = own_sf ? sf_set : '0;
    upd_plan.sf_way  = own_sf ? own_sf_way : '0;
  end

  assign upd_valid   = valid && has_tracker;

  // The spare WBB becomes the dirty victim's tracker or the back-invalidation
  assign alloc_valid = act && (victim_out || rmw_victim_out || back_inval || sw_victim);
  assign spare_free  = valid && op.spare_valid && !alloc_valid;

  always_comb begin
    alloc_rec = '0;
    alloc_plan = '0;
    alloc_rec.src = NB_SRC_TRACKER;
    alloc_rec.core = core;
    if (back_inval) begin
      alloc_rec.op                  = NB_OP_DATA_WRITE;
      alloc_rec.line                = {sf_vic_entry.tag, op.line[NB_SF_TAG_LSB-1:0]};
      alloc_rec.part                = rec.part;
      alloc_rec.cls                 = NB_CLASS_C2;
      alloc_rec.maint               = rec.maint;
      alloc_plan.snoop_targets      = sf_vic_entry.presence;
      alloc_plan.snoop_op           = NB_SNP_INVALIDATE;
      alloc_plan.data_pass_if_dirty = 1'b1;
      alloc_plan.own_llc            = look.sf_vic_llc_hit;
      alloc_plan.llc_set            = look.sf_vic_llc_hit ? llc_set : '0;
      alloc_plan.llc_way            = look.sf_vic_llc_hit ? look.sf_vic_llc_way : '0;
    end else if (sw_victim) begin
      alloc_rec  = setway_rec;
      alloc_plan = setway_plan;
    end else begin
      alloc_rec.op    = NB_OP_WRITE_BACK;
      alloc_rec.line  = {vic_entry.tag, op.line[NB_LLC_TAG_LSB-1:0]};
      alloc_rec.part  = vic_entry.part;
      alloc_rec.cls   = vic_entry.cls;
      alloc_rec.dirty = 1'b1;
      alloc_plan.bank_read = 1'b1;
      alloc_plan.mem_write = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank operations and credits
  // ---------------------------------------------------------------------------

  logic         llc_read_buf;
  logic         in_place_write;
  logic         alloc_write;

  assign llc_read_buf   = act && (is_read || is_rmw || is_io_read) && upd_plan.bank_read;
  assign in_place_write = act && (wb_hit || data_in_place || rmw_in_place);
  assign alloc_write    = act && (wb_alloc || data_alloc || rmw_alloc);

  always_comb begin
    bank_valid[0] = 1'b0;
    bank_valid[1] = 1'b0;
    bank_req[0]   = req_base;
    bank_req[1]   = req_base;
    if (act && by_hit) begin
      bank_valid[0]         = 1'b1;
      bank_req[0].op        = NB_BANK_READ_EGRESS;
      bank_req[0].way       = look.llc_way;
      bank_req[0].hdr.core  = core;
      bank_req[0].hdr.txn   = rec.txn;
      bank_req[0].hdr.trk   = op.trk;
      bank_req[0].hdr.op    = NB_DAT_READ;
      bank_req[0].hdr.state = grant;
      bank_req[0].hdr.c4    = 1'b1;
    end else if (llc_read_buf) begin
      bank_valid[0]   = 1'b1;
      bank_req[0].op  = NB_BANK_READ_BUF;
      bank_req[0].way = look.llc_way;
    end else if (in_place_write) begin
      bank_valid[0]   = 1'b1;
      bank_req[0].op  = NB_BANK_WRITE_BUF;
      bank_req[0].way = look.llc_way;
    end else if (alloc_write && (victim_out || rmw_victim_out)) begin
      bank_valid[0]   = 1'b1;
      bank_req[0].op  = NB_BANK_READ_BUF;
      bank_req[0].way = look.llc_vic_way;
      bank_req[0].tag = vic_entry.tag;
      bank_req[0].trk = op.spare_wbb;
      bank_valid[1]   = 1'b1;
      bank_req[1].op  = NB_BANK_WRITE_BUF;
      bank_req[1].way = look.llc_vic_way;
    end else if (alloc_write) begin
      bank_valid[0]   = 1'b1;
      bank_req[0].op  = NB_BANK_WRITE_BUF;
      bank_req[0].way = look.llc_vic_way;
    end else if (act && special_bank_valid) begin
      bank_valid[0] = 1'b1;
      bank_req[0]   = special_bank_req;
    end
  end

  // The arbiter took one egress line for every read and two queue slots
  assign credit_egress = valid && is_read && !(act && by_hit);
  assign credit_bankq  = 2'd2 - 2'(bank_valid[0]) - 2'(bank_valid[1]);
  assign credit_valid  = valid && (credit_egress || (credit_bankq != '0));

  // ---------------------------------------------------------------------------
  // Errors: the lowest kind code of the pass is reported, every way is counted
  // ---------------------------------------------------------------------------

  function automatic nb_llc_way_t lowest_llc(nb_llc_ways_t ways);
    nb_llc_way_t way_index;
    way_index = '0;
    for (int way = NB_LLC_WAYS - 1; way >= 0; way--) begin
      if (ways[way]) way_index = nb_llc_way_t'(way);
    end
    return way_index;
  endfunction

  function automatic nb_sf_way_t lowest_sf(nb_sf_ways_t ways);
    nb_sf_way_t way_index;
    way_index = '0;
    for (int way = NB_SF_WAYS - 1; way >= 0; way--) begin
      if (ways[way]) way_index = nb_sf_way_t'(way);
    end
    return way_index;
  endfunction

  always_comb begin
    err      = '0;
    err.bank = bank;
    if (llc_ce != '0) begin
      err.kind = NB_ERR_TAG_CE;
      err.row  = NB_SF_ROW_W'(llc_row_index);
      err.way  = lowest_llc(llc_ce);
    end else if (llc_ue != '0) begin
      err.kind = NB_ERR_TAG_UE;
      err.row  = NB_SF_ROW_W'(llc_row_index);
      err.way  = lowest_llc(llc_ue);
    end else if (sf_ce != '0) begin
      err.kind = NB_ERR_SF_CE;
      err.row  = sf_row_index;
      err.way  = nb_llc_way_t'(lowest_sf(sf_ce));
    end else begin
      err.kind = NB_ERR_SF_UE;
      err.row  = sf_row_index;
      err.way  = nb_llc_way_t'(lowest_sf(sf_ue));
    end
  end

  assign err_valid = valid && ((llc_ce | llc_ue) != '0 || (sf_ce | sf_ue) != '0);

  always_comb begin
    err_cnt = '0;
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      err_cnt.tag_ce = err_cnt.tag_ce + 5'(llc_ce[way]);
      err_cnt.tag_ue = err_cnt.tag_ue + 5'(llc_ue[way]);
    end
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      err_cnt.sf_ce = err_cnt.sf_ce + 4'(sf_ce[way]);
      err_cnt.sf_ue = err_cnt.sf_ue + 4'(sf_ue[way]);
    end
    err_cnt.llc_mark_set = !llc_mark && (llc_ue != '0);
    err_cnt.sf_mark_set  = !sf_mark && (sf_ue != '0);
  end

  // ---------------------------------------------------------------------------
  // Learning and statistics event
  // ---------------------------------------------------------------------------

  always_comb begin
    lrn           = '0;
    lrn.read_hit  = act && llc_source;
    lrn.evict     = act && ev_apply;
    lrn.dead_hint = act && ev_apply && dead;
    lrn.bypass    = act && is_wb && ev_apply && ((!look.llc_hit && !wb_alloc) || flush_wb);
    lrn.alloc     = alloc_write;
    lrn.core      = core;
    lrn.cls       = llc_source ? hit_entry.cls : rec.cls;
    lrn.alloc_cls = data_alloc ? NB_CLASS_C2 : rmw_alloc ? new_line.cls : rec.cls;
    lrn.sample    = look.sample;
  end

  assign lrn_valid = lrn.read_hit || lrn.evict || lrn.alloc;

endmodule
