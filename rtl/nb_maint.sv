// Maintenance engine: range and set/way commands, full flush, reclaim walks
// and the damaged-mark clear, one job at a time
//
// A job is a walk that issues one pass per slot on the arbiter's maintenance
// input. Line passes take an MSHR and act coherently, set/way passes act on
// one LLC way and send a dirty line out through a spare WBB. A way (or SF set)
// that belongs to an operation in progress is reported back from P4 and put
// in a small queue, which the walk revisits after its sweep, or earlier when
// the queue could fill. A job that wrote memory ends
// only when every memory write planned before its drain started has its B.

module nb_maint
  import nb_pkg::*;
  import nb_maint_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input logic clk,
  input logic rst_n,

  input logic pipe_all_init_done,

  // Jobs from the registers
  input  logic          reg_maint_cmd_valid,
  input  nb_maint_cmd_t reg_maint_cmd,
  input  logic          reg_maint_reclaim_valid,
  input  nb_part_mask_t reg_maint_reclaim_part,
  input  logic          reg_maint_damage_clear,
  input  logic [5:0]    reg_maint_mshr_cap,

  // Status
  output logic maint_reg_cmd_busy,
  output logic maint_reg_flush_busy,
  output logic maint_reg_reclaim_busy,
  output logic maint_reg_damage_busy,
  output logic maint_reg_cmd_done,
  output logic maint_reg_flush_done,
  output logic maint_reg_reclaim_done,

  // Arbiter and pipe
  output logic           maint_arb_valid,
  output nb_maint_pass_t maint_arb_pass,
  input  logic           arb_maint_issue_p0,
  input  nb_trk_t        arb_trk_alloc_id_p0,
  input  logic           pipe_all_p1_valid,
  input  nb_p1_result_t  pipe_all_p1_result,
  input  logic           pipe_maint_valid_p5,
  input  nb_maint_p4_t   pipe_maint_p5,
  output logic           maint_pipe_flush_active,
  output nb_part_mask_t  maint_pipe_reclaim_part,
  output logic           maint_pipe_recount_start,
  output logic           maint_pipe_recount_commit,
  output nb_maint_defer_list_t maint_pipe_defer,

  // Trackers of our passes
  input logic        trk_arb_mshr_free[NB_MSHRS],
  input logic        pipe_trk_alloc_valid_p4,
  input nb_trk_t     pipe_trk_alloc_id_p4,
  input nb_trk_rec_t pipe_trk_alloc_rec_p4,
  input logic        mem_trk_wr_done_valid,
  input nb_trk_t     mem_trk_wr_done_id,

  // Drain: busy trackers and write-pending-table entries in use
  input logic [NB_TRACKERS-1:0]    trk_maint_busy,
  input logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid
);

  localparam int unsigned LlcSetW = $clog2(LLC_SETS);
  localparam int unsigned SfSetW = LlcSetW + 1;
  localparam int unsigned SlotW = LlcSetW + NB_LLC_WAY_W;

  typedef enum logic [2:0] {
    JOB_IDLE    = 3'd0,
    JOB_RANGE   = 3'd1,
    JOB_SETWAY  = 3'd2,
    JOB_FLUSH   = 3'd3,
    JOB_RECLAIM = 3'd4,
    JOB_DAMAGE  = 3'd5
  } nb_job_e;

  typedef enum logic [2:0] {
    STEP_ISSUE    = 3'd0,
    STEP_SF_WAIT  = 3'd1,
    STEP_SF_LINES = 3'd2,
    STEP_SETTLE   = 3'd3,
    STEP_DRAIN    = 3'd4,
    STEP_DONE     = 3'd5
  } nb_step_e;

  // ---------------------------------------------------------------------------
  // Pending jobs
  // ---------------------------------------------------------------------------

  nb_job_e       job_q;
  nb_step_e      step_q;
  logic          cmd_pending_q;
  nb_maint_cmd_t cmd_q;
  nb_part_mask_t reclaim_next_q;
  nb_part_mask_t reclaim_now_q;
  logic          damage_pending_q;
  logic          job_start;
  nb_job_e       job_next;

  assign job_start = pipe_all_init_done && (job_q == JOB_IDLE) &&
                     (cmd_pending_q || (reclaim_next_q != '0) || damage_pending_q);

  always_comb begin
    job_next = JOB_IDLE;
    if (cmd_pending_q) begin
      unique case (cmd_q.op)
        NB_CMD_RANGE_CLEAN, NB_CMD_RANGE_CLEAN_INVAL: job_next = JOB_RANGE;
        NB_CMD_SETWAY_CLEAN, NB_CMD_SETWAY_CLEAN_INVAL: job_next = JOB_SETWAY;
        default: job_next = JOB_FLUSH;
      endcase
    end else if (reclaim_next_q != '0) begin
      job_next = JOB_RECLAIM;
    end else begin
      job_next = JOB_DAMAGE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q    <= 1'b0;
      cmd_q            <= '0;
      reclaim_next_q   <= '0;
      reclaim_now_q    <= '0;
      damage_pending_q <= 1'b0;
    end else begin
      if (reg_maint_cmd_valid) begin
        cmd_pending_q <= 1'b1;
        cmd_q         <= reg_maint_cmd;
      end else if (job_start && (job_next != JOB_RECLAIM) && (job_next != JOB_DAMAGE)) begin
        cmd_pending_q <= 1'b0;
      end

      if (job_start && (job_next == JOB_RECLAIM)) begin
        reclaim_now_q  <= reclaim_next_q;
        reclaim_next_q <= reg_maint_reclaim_valid ? reg_maint_reclaim_part : '0;
      end else if (reg_maint_reclaim_valid) begin
        reclaim_next_q <= reclaim_next_q | reg_maint_reclaim_part;
      end

      if (reg_maint_damage_clear) begin
        damage_pending_q <= 1'b1;
      end else if (job_start && (job_next == JOB_DAMAGE)) begin
        damage_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  logic                      pass_valid_q;
  logic                      wait_p1_q;
  logic                      rewalk_q;
  logic                      sf_phase_q;
  logic          [NB_LINE_ADDR_W:0] cursor_q;
  logic          [SlotW:0]   slot_q;
  logic          [SfSetW:0]  sf_set_q;
  logic          [NB_SF_WAYS-1:0] sf_todo_q;
  logic          [NB_SF_WAYS-1:0][NB_LINE_ADDR_W-1:0] sf_line_q;
  logic          [2:0]       in_flight_q;
  logic                      own_idle;
  logic                      drain_done;
  logic                      drain_start;
  logic                      walk_job;
  logic                      llc_walk;
  logic                      settled;
  logic                      sweep_end;
  logic                      revisit;
  logic                      cand_revisit_q;
  logic                      issued_revisit_q;

  // Deferred ways and SF sets
  localparam int unsigned DeferW = $clog2(NB_MAINT_DEFER);
  localparam int unsigned DeferCountW = DeferW + 2;

  logic [NB_MAINT_DEFER-1:0]            defer_valid_q;
  logic [NB_MAINT_DEFER-1:0][SlotW-1:0] defer_slot_q;
  logic [DeferW-1:0]                    defer_head_q;
  logic [DeferW-1:0]                    defer_tail_q;
  logic [DeferW:0]                      defer_count_q;
  logic [DeferCountW-1:0]               defer_claims;
  logic                                 defer_room;
  logic                                 defer_any;
  logic                                 defer_push;
  logic                                 defer_pop;
  logic [SlotW-1:0]                     defer_push_slot;
  logic [SlotW-1:0]                     defer_head_slot;
  logic                                 report_busy;

  // Our result at P1
  logic p1_mine;
  logic p1_squash;

  assign p1_mine   = pipe_all_p1_valid && (pipe_all_p1_result.op.src == NB_SRC_MAINT);
  assign p1_squash = pipe_all_p1_result.outcome == NB_P1_SQUASH;

  // First SF line still to clean
  logic       sf_any;
  nb_sf_way_t sf_pick;

  assign sf_any = sf_todo_q != '0;

  always_comb begin
    sf_pick = '0;
    for (int way = NB_SF_WAYS - 1; way >= 0; way--) begin
      if (sf_todo_q[way]) sf_pick = nb_sf_way_t'(way);
    end
  end

  // Current pass
  logic          [LlcSetW-1:0] slot_set;
  nb_llc_way_t                 slot_way;
  logic                        slot_end;
  logic                        range_end;
  nb_maint_pass_t              pass;
  logic                        pass_due;
  logic          [5:0]         mshr_count_q;
  logic                        mshr_room;

  assign slot_set  = slot_q[LlcSetW-1:0];
  assign slot_way  = slot_q[SlotW-1:LlcSetW];
  assign slot_end  = slot_q[SlotW];
  // The cursor has one bit more than a line address, so a range that ends at
  // the last line address ends when the cursor steps past it
  assign range_end = cursor_q > {1'b0, cmd_q.last};
  assign mshr_room = mshr_count_q < reg_maint_mshr_cap;

  // Revisit a deferred way once the sweep is over, or before the passes that
  // could still be deferred outnumber the free queue entries
  assign walk_job  = (job_q == JOB_FLUSH) || (job_q == JOB_RECLAIM);
  assign sweep_end = sf_phase_q ? sf_set_q[SfSetW] : slot_end;
  assign revisit   = walk_job && (step_q == STEP_ISSUE) && defer_any && (sweep_end || !defer_room);

  always_comb begin
    pass      = '0;
    pass.op   = NB_OP_MAINT_SETWAY;
    pass.line = nb_line_addr_t'(slot_set);
    pass.way  = slot_way;
    pass_due  = 1'b0;
    unique case (job_q)
      JOB_RANGE: begin
        pass.op    = NB_OP_MAINT_LINE;
        pass.kind  = (cmd_q.op == NB_CMD_RANGE_CLEAN) ? NB_MAINT_CLEAN : NB_MAINT_CLEAN_INVAL;
        pass.inval = (cmd_q.op != NB_CMD_RANGE_CLEAN);
        pass.line  = cursor_q[NB_LINE_ADDR_W-1:0];
        pass_due   = (step_q == STEP_ISSUE) && !range_end && mshr_room;
      end
      JOB_SETWAY: begin
        pass.kind  = (cmd_q.op == NB_CMD_SETWAY_CLEAN) ? NB_MAINT_CLEAN : NB_MAINT_CLEAN_INVAL;
        pass.line  = nb_line_addr_t'(cmd_q.set);
        pass.way   = cmd_q.way;
        pass.spare = 1'b1;
        pass_due   = (step_q == STEP_ISSUE);
      end
      JOB_FLUSH: begin
        if (!sf_phase_q) begin
          pass.kind  = NB_MAINT_FLUSH_LLC;
          pass.spare = 1'b1;
          if (revisit) begin
            pass.line = nb_line_addr_t'(defer_head_slot[LlcSetW-1:0]);
            pass.way  = defer_head_slot[SlotW-1:LlcSetW];
          end
          pass_due = revisit || ((step_q == STEP_ISSUE) && !slot_end && defer_room);
        end else if (step_q == STEP_SF_LINES) begin
          pass.op    = NB_OP_MAINT_LINE;
          pass.kind  = NB_MAINT_CLEAN_INVAL;
          pass.inval = 1'b1;
          pass.line  = sf_line_q[sf_pick];
          pass_due   = sf_any && mshr_room;
        end else begin
          pass.kind = NB_MAINT_SF_PROBE;
          pass.line = revisit ? nb_line_addr_t'(defer_head_slot[SfSetW-1:0]) :
                                nb_line_addr_t'(sf_set_q[SfSetW-1:0]);
          pass_due  = revisit || ((step_q == STEP_ISSUE) && !sf_set_q[SfSetW] && defer_room);
        end
      end
      JOB_RECLAIM: begin
        pass.kind  = NB_MAINT_RECLAIM;
        pass.spare = 1'b1;
        if (revisit) begin
          pass.line = nb_line_addr_t'(defer_head_slot[LlcSetW-1:0]);
          pass.way  = defer_head_slot[SlotW-1:LlcSetW];
        end
        pass_due = revisit || ((step_q == STEP_ISSUE) && !slot_end && defer_room);
      end
      JOB_DAMAGE: begin
        pass.kind = NB_MAINT_DAMAGE_CLEAR;
        pass.line = nb_line_addr_t'(sf_set_q[SfSetW-1:0]);
        pass_due  = (step_q == STEP_ISSUE) && !sf_set_q[SfSetW];
      end
      default: ;
    endcase
  end

  // The candidate is a flop, and it drops for the cycle after an issue until
  // the pass's P1 result is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q     <= 1'b0;
      maint_arb_pass   <= '0;
      cand_revisit_q   <= 1'b0;
      issued_revisit_q <= 1'b0;
    end else begin
      pass_valid_q <= pass_due && !wait_p1_q && !arb_maint_issue_p0 && !p1_mine &&
                      (job_q != JOB_IDLE) && !job_start;
      if (pass_due) begin
        maint_arb_pass <= pass;
        cand_revisit_q <= revisit;
      end
      if (arb_maint_issue_p0) issued_revisit_q <= cand_revisit_q;
    end
  end

  assign maint_arb_valid = pass_valid_q;

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------

  logic advance;
  logic report_valid;
  logic llc_feedback_busy;
  logic sf_feedback;

  assign advance           = p1_mine && !p1_squash;
  assign report_valid      = pipe_maint_valid_p5 && !pipe_maint_p5.scrub;
  assign llc_feedback_busy = report_valid && pipe_maint_p5.busy;
  assign sf_feedback       = report_valid && (pipe_maint_p5.kind == NB_MAINT_SF_PROBE);

  // Lines of the probed SF set, data only
  always_ff @(posedge clk) begin
    if ((step_q == STEP_SF_WAIT) && sf_feedback) sf_line_q <= pipe_maint_p5.sf_line;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q       <= JOB_IDLE;
      step_q      <= STEP_ISSUE;
      wait_p1_q   <= 1'b0;
      rewalk_q    <= 1'b0;
      sf_phase_q  <= 1'b0;
      cursor_q    <= '0;
      slot_q      <= '0;
      sf_set_q    <= '0;
      sf_todo_q   <= '0;
      in_flight_q <= '0;
    end else begin
      if (arb_maint_issue_p0) wait_p1_q <= 1'b1;
      else if (p1_mine) wait_p1_q <= 1'b0;

      // Set/way passes between P1 and their P4 report
      in_flight_q <= in_flight_q + 3'(advance && (pipe_all_p1_result.op.op == NB_OP_MAINT_SETWAY)) -
                     3'(report_valid);

      if (job_start) begin
        job_q      <= job_next;
        step_q     <= STEP_ISSUE;
        rewalk_q   <= 1'b0;
        sf_phase_q <= 1'b0;
        cursor_q   <= {1'b0, cmd_q.start};
        slot_q     <= '0;
        sf_set_q   <= '0;
        sf_todo_q  <= '0;
      end else begin
        if (llc_feedback_busy && (job_q == JOB_SETWAY)) rewalk_q <= 1'b1;

        unique case (step_q)
          STEP_ISSUE: begin
            if (advance) begin
              if (!issued_revisit_q) begin
                cursor_q <= cursor_q + 1'b1;
                slot_q   <= slot_q + 1'b1;
                if ((job_q == JOB_FLUSH) && sf_phase_q) sf_set_q <= sf_set_q + 1'b1;
              end
              if ((job_q == JOB_FLUSH) && sf_phase_q) step_q <= STEP_SF_WAIT;
              if (job_q == JOB_DAMAGE) sf_set_q <= sf_set_q + 1'b1;
              if (job_q == JOB_SETWAY) step_q <= STEP_SETTLE;
            end
            if (!pass_due && !wait_p1_q && !p1_mine) begin
              unique case (job_q)
                JOB_RANGE: if (range_end) step_q <= STEP_DRAIN;
                JOB_DAMAGE: step_q <= STEP_SETTLE;
                JOB_FLUSH, JOB_RECLAIM: if (sweep_end && !defer_any) step_q <= STEP_SETTLE;
                default: ;
              endcase
            end
          end

          STEP_SF_WAIT: begin
            if (sf_feedback) begin
              sf_todo_q <= pipe_maint_p5.sf_valid & ~pipe_maint_p5.sf_busy;
              step_q    <= STEP_SF_LINES;
            end
          end

          STEP_SF_LINES: begin
            if (advance) sf_todo_q[sf_pick] <= 1'b0;
            if (!sf_any && !wait_p1_q && !p1_mine) step_q <= STEP_ISSUE;
          end

          // Every report of the walk is in. A set/way command repeats its
          // pass while the way is busy, a walk revisits its queue.
          STEP_SETTLE: begin
            if ((in_flight_q == '0) && !report_valid) begin
              if (job_q == JOB_SETWAY) begin
                step_q <= rewalk_q ? STEP_ISSUE : STEP_DRAIN;
                rewalk_q <= 1'b0;
              end else if (defer_any) begin
                step_q <= STEP_ISSUE;
              end else if ((job_q == JOB_FLUSH) && !sf_phase_q) begin
                sf_phase_q <= 1'b1;
                step_q     <= STEP_ISSUE;
              end else if (job_q == JOB_DAMAGE) begin
                step_q <= STEP_DONE;
              end else begin
                step_q <= STEP_DRAIN;
              end
            end
          end

          STEP_DRAIN: begin
            if (drain_done) step_q <= STEP_DONE;
          end

          default: begin
            job_q  <= JOB_IDLE;
            step_q <= STEP_ISSUE;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deferred ways and SF sets
  // ---------------------------------------------------------------------------

  // An entry holds {way, set} in the LLC walk and the SF set in the SF walk.
  // A revisit leaves the queue when its pass proceeds from P1. From then
  // until its own report no other pass on the set can reach P4, so the
  // recount never misses an entry.

  assign report_busy = (pipe_maint_p5.kind == NB_MAINT_SF_PROBE) ?
                       ((pipe_maint_p5.sf_valid & pipe_maint_p5.sf_busy) != '0) :
                       pipe_maint_p5.busy;
  assign defer_push  = walk_job && report_valid && report_busy;
  assign defer_pop   = advance && issued_revisit_q && (step_q == STEP_ISSUE);
  assign defer_any   = defer_count_q != '0;
  assign defer_head_slot = defer_slot_q[defer_head_q];

  always_comb begin
    if (pipe_maint_p5.kind == NB_MAINT_SF_PROBE) begin
      defer_push_slot = SlotW'(pipe_maint_p5.index[SfSetW-1:0]);
    end else begin
      defer_push_slot = {pipe_maint_p5.way, pipe_maint_p5.index[LlcSetW-1:0]};
    end
  end

  // Every pass issued and not yet reported may still be deferred
  assign defer_claims = DeferCountW'(defer_count_q) + DeferCountW'(in_flight_q) +
                        DeferCountW'(wait_p1_q);
  assign defer_room   = defer_claims < DeferCountW'(NB_MAINT_DEFER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_valid_q <= '0;
      defer_head_q  <= '0;
      defer_tail_q  <= '0;
      defer_count_q <= '0;
    end else begin
      if (defer_pop) begin
        defer_valid_q[defer_head_q] <= 1'b0;
        defer_head_q                <= defer_head_q + 1'b1;
      end
      if (defer_push) begin
        defer_valid_q[defer_tail_q] <= 1'b1;
        defer_tail_q                <= defer_tail_q + 1'b1;
      end
      defer_count_q <= defer_count_q + (DeferW + 1)'(defer_push) - (DeferW + 1)'(defer_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (defer_push) defer_slot_q[defer_tail_q] <= defer_push_slot;
  end

  // Deferred LLC ways stay out of the recount until the walk comes back
  for (genvar entry = 0; entry < NB_MAINT_DEFER; entry++) begin : g_defer
    assign maint_pipe_defer[entry].valid = defer_valid_q[entry] && llc_walk;
    assign maint_pipe_defer[entry].way   = defer_slot_q[entry][SlotW-1:LlcSetW];
    assign maint_pipe_defer[entry].set   = nb_llc_set_t'(defer_slot_q[entry][LlcSetW-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Our trackers: line-pass MSHRs and set/way victim WBBs
  // ---------------------------------------------------------------------------

  logic [NB_MSHRS-1:0] mshr_mine_q;
  logic [NB_MSHRS-1:0] mshr_set;
  logic [NB_MSHRS-1:0] mshr_next;
  logic [NB_WBBS-1:0]  wbb_mine_q;
  logic [NB_WBBS-1:0]  wbb_set;
  logic [NB_WBBS-1:0]  wbb_clear;
  logic [5:0]          mshr_count;

  always_comb begin
    mshr_set = '0;
    if (arb_maint_issue_p0 && (maint_arb_pass.op == NB_OP_MAINT_LINE)) begin
      mshr_set[arb_trk_alloc_id_p0[NB_MSHR_W-1:0]] = 1'b1;
    end
    for (int mshr = 0; mshr < NB_MSHRS; mshr++) begin
      mshr_next[mshr] = mshr_set[mshr] || (mshr_mine_q[mshr] && !trk_arb_mshr_free[mshr]);
    end
    mshr_count = '0;
    for (int mshr = 0; mshr < NB_MSHRS; mshr++) begin
      mshr_count = mshr_count + 6'(mshr_next[mshr]);
    end
  end

  localparam int unsigned WbbW = $clog2(NB_WBBS);

  nb_trk_t alloc_wbb;
  nb_trk_t done_wbb;

  assign alloc_wbb = pipe_trk_alloc_id_p4 - nb_trk_t'(NB_MSHRS);
  assign done_wbb  = mem_trk_wr_done_id - nb_trk_t'(NB_MSHRS);

  always_comb begin
    wbb_set   = '0;
    wbb_clear = '0;
    if (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_rec_p4.maint &&
        (pipe_trk_alloc_rec_p4.op == NB_OP_WRITE_BACK)) begin
      wbb_set[alloc_wbb[WbbW-1:0]] = 1'b1;
    end
    if (mem_trk_wr_done_valid && !nb_is_mshr(mem_trk_wr_done_id)) begin
      wbb_clear[done_wbb[WbbW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_mine_q  <= '0;
      mshr_count_q <= '0;
      wbb_mine_q   <= '0;
    end else begin
      mshr_mine_q  <= mshr_next;
      mshr_count_q <= mshr_count;
      wbb_mine_q   <= (wbb_mine_q & ~wbb_clear) | wbb_set;
    end
  end

  assign own_idle = (mshr_mine_q == '0) && (wbb_mine_q == '0) && !pass_valid_q &&
                    !wait_p1_q && (in_flight_q == '0);

  // ---------------------------------------------------------------------------
  // Memory writes waiting for B
  // ---------------------------------------------------------------------------

  // A write is planned once the operation that causes it has taken effect,
  // even while its data is still on the way (a back-invalidation answer) or
  // its tracker waits behind an older write of the line. Every such write
  // lives in a tracker until its last W beat and in a write-pending-table
  // entry until its B. So we first wait until every tracker busy at the start
  // has gone, then until every table entry in use at that point is freed.
  logic [NB_TRACKERS-1:0]    drain_trk_q;
  logic [NB_WPT_ENTRIES-1:0] drain_wpt_q;
  logic                      drain_trk_wait_q;
  logic                      drain_wpt_wait_q;
  logic                      drain_trk_end;

  assign drain_start   = (step_q == STEP_DRAIN) && !drain_trk_wait_q && !drain_wpt_wait_q &&
                         own_idle;
  assign drain_trk_end = drain_trk_wait_q && (drain_trk_q == '0);
  assign drain_done    = drain_wpt_wait_q && (drain_wpt_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_trk_q      <= '0;
      drain_wpt_q      <= '0;
      drain_trk_wait_q <= 1'b0;
      drain_wpt_wait_q <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_trk_q      <= trk_maint_busy;
        drain_trk_wait_q <= 1'b1;
      end else begin
        drain_trk_q <= drain_trk_q & trk_maint_busy;
        if (drain_trk_end) drain_trk_wait_q <= 1'b0;
      end

      if (drain_trk_end) begin
        drain_wpt_q      <= mem_maint_wpt_valid;
        drain_wpt_wait_q <= 1'b1;
      end else begin
        drain_wpt_q <= drain_wpt_q & mem_maint_wpt_valid;
        if (step_q != STEP_DRAIN) drain_wpt_wait_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  logic job_done;

  assign job_done = (step_q == STEP_DONE);

  assign maint_reg_cmd_busy = (cmd_pending_q && (cmd_q.op != NB_CMD_FULL_FLUSH)) ||
                              (job_q == JOB_RANGE) || (job_q == JOB_SETWAY);
  assign maint_reg_flush_busy = (cmd_pending_q && (cmd_q.op == NB_CMD_FULL_FLUSH)) ||
                                (job_q == JOB_FLUSH);
  assign maint_reg_reclaim_busy = (reclaim_next_q != '0) || (job_q == JOB_RECLAIM);
  assign maint_reg_damage_busy = damage_pending_q || (job_q == JOB_DAMAGE);

  assign maint_reg_cmd_done = job_done && ((job_q == JOB_RANGE) || (job_q == JOB_SETWAY));
  assign maint_reg_flush_done = job_done && (job_q == JOB_FLUSH);
  // A narrowing write in the walk's last cycle is pending too, so it holds
  // back the done pulse and the next walk follows
  assign maint_reg_reclaim_done = job_done && (job_q == JOB_RECLAIM) && (reclaim_next_q == '0) &&
                                  !reg_maint_reclaim_valid;

  assign maint_pipe_flush_active = maint_reg_flush_busy;

  // Every LLC walk recounts the occupancies, and replaces them once its
  // queue of deferred ways is empty

  assign llc_walk = ((job_q == JOB_FLUSH) && !sf_phase_q) || (job_q == JOB_RECLAIM);
  assign settled  = (step_q == STEP_SETTLE) && (in_flight_q == '0) && !report_valid;

  assign maint_pipe_recount_start  = job_start && ((job_next == JOB_FLUSH) ||
                                                   (job_next == JOB_RECLAIM));
  assign maint_pipe_recount_commit = settled && llc_walk && !defer_any;
  assign maint_pipe_reclaim_part = (job_q == JOB_RECLAIM) ? reclaim_now_q : '0;

endmodule
