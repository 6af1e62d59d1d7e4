// P0 issue arbiter
//
// One operation issues per cycle into the tag pipeline. Tracker passes go
// first, round robin over tracker IDs, then the I/O port's line operation,
// then core requests round robin over cores, then maintenance and scrub,
// which also win every sixteenth slot when they have work. A candidate is
// ready only when its bank's tag port is free in the next cycle and the
// credits it may need are held (two bank-queue slots for every pass, one
// egress line for a read), so a busy bank never blocks the others. Every
// input is a flop of its source unit, and the bank ports are tracked here
// from the P1 outcome, which keeps P0 to a pick and a mux; the row address
// leaves this cycle for the RAM.

module nb_issue_arb
  import nb_pkg::*;
  import nb_maint_pkg::*;
  import nb_io_pkg::*;
#(
  parameter int unsigned EGR_LINES = 4,
  parameter int unsigned BQ_DEPTH  = 8
) (
  input  logic clk,
  input  logic rst_n,

  input  logic pipe_all_init_done,

  // Core requests
  input  logic        ing_arb_req_valid[NB_CORES],
  input  nb_req_msg_t ing_arb_req_msg  [NB_CORES],
  output logic        arb_ing_issue_p0,
  output nb_core_t    arb_ing_issue_core_p0,

  // I/O line operations
  input  logic        io_arb_valid,
  input  nb_io_op_t   io_arb_op,
  output logic        arb_io_issue_p0,
  output nb_trk_t     arb_io_mshr_p0,

  // Tracker passes and allocation
  input  logic         trk_arb_pass_req [NB_TRACKERS],
  input  nb_trk_pass_t trk_arb_pass     [NB_TRACKERS],
  output logic         arb_trk_pass_grant_p0,
  output nb_trk_t      arb_trk_pass_id_p0,
  input  logic         trk_arb_mshr_free[NB_MSHRS],
  input  logic [6:0]   trk_arb_mshr_free_cnt,
  input  logic         trk_arb_core_busy[NB_CORES],
  input  logic         trk_arb_spare_avail,
  input  nb_trk_t      trk_arb_spare_id,
  output logic         arb_trk_alloc_p0,
  output nb_trk_t      arb_trk_alloc_id_p0,
  output nb_trk_rec_t  arb_trk_alloc_rec_p0,
  output logic         arb_trk_spare_take_p0,
  output nb_trk_t      arb_trk_spare_id_p0,

  // Operand store of the modify step
  output logic                 arb_mod_alloc_p0,
  output logic [NB_MSHR_W-1:0] arb_mod_alloc_id_p0,
  output nb_amo_args_t         arb_mod_args_p0,

  // Pipe
  output logic          arb_pipe_valid_p0,
  output nb_pipe_op_t   arb_pipe_op_p0,
  input  logic          pipe_arb_port_busy[NB_BANKS],
  input  logic          pipe_all_p1_valid,
  input  nb_p1_result_t pipe_all_p1_result,

  // Credit returns
  input  logic       pipe_arb_credit_valid_p4,
  input  nb_bank_t   pipe_arb_credit_bank_p4,
  input  logic       pipe_arb_credit_egress_p4,
  input  logic [1:0] pipe_arb_credit_bankq_p4,
  input  logic       egr_arb_hit_credit_ret[NB_BANKS],
  input  logic       dat_arb_credit_ret    [NB_BANKS],

  // Maintenance engine and scrubber
  input  logic           maint_arb_valid,
  input  nb_maint_pass_t maint_arb_pass,
  output logic           arb_maint_issue_p0,
  input  logic           scrub_arb_valid,
  input  nb_maint_pass_t scrub_arb_pass,
  output logic           arb_scrub_issue_p0
);

  localparam int unsigned EgrW = $clog2(EGR_LINES + 1);
  localparam int unsigned BqW = $clog2(BQ_DEPTH + 1);
  localparam int unsigned SlotsPerPass = 2;

  // ---------------------------------------------------------------------------
  // Operation classes
  // ---------------------------------------------------------------------------

  function automatic logic op_is_read(nb_pipe_opcode_e op);
    return (op == NB_OP_READ_SHARED) || (op == NB_OP_READ_UNIQUE) || (op == NB_OP_UPGRADE);
  endfunction

  // A pass that may take an SF way or allocate an LLC way may leave a dirty
  // victim or a back-invalidation behind, and that needs a WBB in P4
  function automatic logic op_needs_spare(nb_pipe_opcode_e op);
    return (op != NB_OP_EVICT_NOTICE) && (op != NB_OP_CLEANUP) && (op != NB_OP_SCRUB) &&
           (op != NB_OP_MAINT_SETWAY);
  endfunction

  function automatic nb_pipe_opcode_e req_to_pipe_op(nb_req_op_e op);
    case (op)
      NB_REQ_READ_SHARED: return NB_OP_READ_SHARED;
      NB_REQ_READ_UNIQUE: return NB_OP_READ_UNIQUE;
      NB_REQ_UPGRADE:     return NB_OP_UPGRADE;
      default:            return NB_OP_ATOMIC;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Bank resources
  // ---------------------------------------------------------------------------

  logic [EgrW-1:0] egr_credit_q[NB_BANKS];
  logic [BqW-1:0]  bq_credit_q [NB_BANKS];
  logic            bank_open   [NB_BANKS];
  logic            egr_open    [NB_BANKS];

  // Tag port writes of P2 to P5
  // P5 writes a bank's rows exactly when a pass to that bank proceeded in P1
  // four cycles before, so we follow the P1 outcome through our own copy of
  // P2 to P4 and hold a registered busy flag per bank. The pipe's own flag
  // (pipe_arb_port_busy) is decoded from its P5 flops and would otherwise
  // start every readiness path of this cycle. The checker compares the two.
  logic [NB_BANKS-1:0] write_p2_q;
  logic [NB_BANKS-1:0] write_p3_q;
  logic [NB_BANKS-1:0] write_p4_q;
  logic [NB_BANKS-1:0] port_busy_q;
  logic [NB_BANKS-1:0] p1_write;

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_p1_write
    assign p1_write[bank] = pipe_all_p1_valid &&
                            (pipe_all_p1_result.outcome == NB_P1_PROCEED) &&
                            (nb_bank_of(pipe_all_p1_result.op.line) == nb_bank_t'(bank));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_p2_q  <= '0;
      write_p3_q  <= '0;
      write_p4_q  <= '0;
      port_busy_q <= '0;
    end else begin
      write_p2_q  <= p1_write;
      write_p3_q  <= write_p2_q;
      write_p4_q  <= write_p3_q;
      port_busy_q <= write_p4_q;
    end
  end

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank_open
    assign bank_open[bank] = !port_busy_q[bank] &&
                             (bq_credit_q[bank] >= BqW'(SlotsPerPass));
    assign egr_open[bank]  = (egr_credit_q[bank] != '0);
  end

  // ---------------------------------------------------------------------------
  // Tracker candidates
  // ---------------------------------------------------------------------------

  // The pick is a one-hot grant, and the granted pass is an AND-OR over it,
  // which is shallower than an index and an 80-to-1 mux
  localparam int unsigned PassW = $bits(nb_trk_pass_t);

  function automatic logic [NB_TRACKERS-1:0] lowest_tracker(logic [NB_TRACKERS-1:0] bits);
    logic [NB_TRACKERS-1:0] below;
    below = bits << 1;
    for (int span = 1; span < NB_TRACKERS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [NB_TRK_W-1:0][NB_TRACKERS-1:0] tracker_index_masks();
    logic [NB_TRK_W-1:0][NB_TRACKERS-1:0] masks;
    for (int b = 0; b < NB_TRK_W; b++) begin
      for (int trk = 0; trk < NB_TRACKERS; trk++) masks[b][trk] = ((trk >> b) & 1) == 1;
    end
    return masks;
  endfunction

  localparam logic [NB_TRK_W-1:0][NB_TRACKERS-1:0] TrackerIndexMasks = tracker_index_masks();

  logic [NB_TRACKERS-1:0] trk_ready;
  logic [NB_TRACKERS-1:0] trk_masked;
  logic [NB_TRACKERS-1:0] trk_grant;
  logic [NB_TRACKERS-1:0] trk_spare_need;
  logic [NB_TRACKERS-1:0] pass_column[PassW];
  nb_trk_t                trk_ptr_q;
  nb_trk_t                trk_pick;
  nb_trk_pass_t           trk_pass;
  logic                   trk_spare;
  logic                   trk_any;

  for (genvar trk = 0; trk < NB_TRACKERS; trk++) begin : g_trk_ready
    nb_bank_t bank;
    assign bank = nb_bank_of(trk_arb_pass[trk].line);
    // A WBB's data pass is a back-invalidation, which places its line only in
    // place, in an invalid way or in memory. It must not wait for a spare,
    // because the spares it would wait for can be held by WBBs whose own
    // passes wait behind it.
    if (trk < NB_MSHRS) begin : g_mshr
      assign trk_spare_need[trk] = op_needs_spare(trk_arb_pass[trk].op);
    end else begin : g_wbb
      assign trk_spare_need[trk] = op_needs_spare(trk_arb_pass[trk].op) &&
                                   (trk_arb_pass[trk].op != NB_OP_DATA_WRITE);
    end
    assign trk_ready[trk] = trk_arb_pass_req[trk] && bank_open[bank] &&
                            (!op_is_read(trk_arb_pass[trk].op) || egr_open[bank]) &&
                            (!trk_spare_need[trk] || trk_arb_spare_avail);
  end

  assign trk_masked = trk_ready & ({NB_TRACKERS{1'b1}} << (NB_TRK_W + 1)'(trk_ptr_q + 1'b1));
  assign trk_any    = |trk_ready;
  assign trk_grant  = (|trk_masked) ? lowest_tracker(trk_masked) : lowest_tracker(trk_ready);

  always_comb begin
    for (int trk = 0; trk < NB_TRACKERS; trk++) begin
      for (int b = 0; b < PassW; b++) pass_column[b][trk] = trk_arb_pass[trk][b];
    end
  end

  for (genvar b = 0; b < PassW; b++) begin : g_trk_pass
    assign trk_pass[b] = |(trk_grant & pass_column[b]);
  end

  for (genvar b = 0; b < NB_TRK_W; b++) begin : g_trk_pick
    assign trk_pick[b] = |(trk_grant & TrackerIndexMasks[b]);
  end

  assign trk_spare = |(trk_grant & trk_spare_need);

  // ---------------------------------------------------------------------------
  // Core candidates
  // ---------------------------------------------------------------------------

  // A core may take an MSHR when it holds none (its reserved one), or when
  // more MSHRs are free than there are cores holding none. Counting the idle
  // cores is the slowest step of P0, so we pick among all open cores and
  // among the open idle cores side by side, and the count chooses between
  // the two at the end (see Issue). Both picks are one-hot grants with an
  // AND-OR request mux, like the tracker pick.
  logic [NB_CORES-1:0]  core_idle;
  logic [4:0]           idle_cores;
  logic                 mshr_shared_free;
  logic                 core_common;
  logic [NB_CORES-1:0]  core_open;
  logic [NB_CORES-1:0]  core_open_idle;
  nb_core_t             core_ptr_q;
  nb_core_t             core_pick_all;
  nb_core_t             core_pick_idle;
  nb_req_msg_t          msg_all;
  nb_req_msg_t          msg_idle;
  logic [NB_MSHR_W-1:0] mshr_pick;

  function automatic logic [NB_CORES-1:0] lowest_core(logic [NB_CORES-1:0] bits);
    logic [NB_CORES-1:0] below;
    below = bits << 1;
    for (int span = 1; span < NB_CORES; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [NB_CORES-1:0] core_round_robin(logic [NB_CORES-1:0] ready,
                                                          nb_core_t ptr);
    logic [NB_CORES-1:0] masked;
    masked = ready & ({NB_CORES{1'b1}} << (NB_CORE_W + 1)'(ptr + 1'b1));
    return (masked != '0) ? lowest_core(masked) : lowest_core(ready);
  endfunction

  function automatic logic [NB_CORE_W-1:0][NB_CORES-1:0] core_index_masks();
    logic [NB_CORE_W-1:0][NB_CORES-1:0] masks;
    for (int b = 0; b < NB_CORE_W; b++) begin
      for (int core = 0; core < NB_CORES; core++) masks[b][core] = ((core >> b) & 1) == 1;
    end
    return masks;
  endfunction

  localparam logic [NB_CORE_W-1:0][NB_CORES-1:0] CoreIndexMasks = core_index_masks();
  localparam int unsigned MsgW = $bits(nb_req_msg_t);

  logic [NB_CORES-1:0] core_grant_all;
  logic [NB_CORES-1:0] core_grant_idle;
  logic [NB_CORES-1:0] msg_column[MsgW];

  for (genvar core = 0; core < NB_CORES; core++) begin : g_core_ready
    nb_bank_t        bank;
    nb_pipe_opcode_e op;
    assign core_idle[core] = !trk_arb_core_busy[core];
    assign bank = nb_bank_of(ing_arb_req_msg[core].addr[NB_ADDR_W-1:NB_LINE_OFFSET_W]);
    assign op   = req_to_pipe_op(ing_arb_req_msg[core].op);
    assign core_open[core] = ing_arb_req_valid[core] && bank_open[bank] &&
                             (!op_is_read(op) || egr_open[bank]);
    assign core_open_idle[core] = core_open[core] && core_idle[core];
  end

  always_comb begin
    idle_cores = '0;
    for (int core = 0; core < NB_CORES; core++) begin
      idle_cores = idle_cores + 5'(core_idle[core]);
    end
  end
  assign mshr_shared_free = (trk_arb_mshr_free_cnt > 7'(idle_cores));
  assign core_common      = trk_arb_spare_avail && (trk_arb_mshr_free_cnt != '0);

  assign core_grant_all  = core_round_robin(core_open, core_ptr_q);
  assign core_grant_idle = core_round_robin(core_open_idle, core_ptr_q);

  always_comb begin
    for (int core = 0; core < NB_CORES; core++) begin
      for (int b = 0; b < MsgW; b++) msg_column[b][core] = ing_arb_req_msg[core][b];
    end
  end

  for (genvar b = 0; b < MsgW; b++) begin : g_core_msg
    assign msg_all[b]  = |(core_grant_all & msg_column[b]);
    assign msg_idle[b] = |(core_grant_idle & msg_column[b]);
  end

  for (genvar b = 0; b < NB_CORE_W; b++) begin : g_core_pick
    assign core_pick_all[b]  = |(core_grant_all & CoreIndexMasks[b]);
    assign core_pick_idle[b] = |(core_grant_idle & CoreIndexMasks[b]);
  end

  always_comb begin
    mshr_pick = '0;
    for (int mshr = NB_MSHRS - 1; mshr >= 0; mshr--) begin
      if (trk_arb_mshr_free[mshr]) mshr_pick = NB_MSHR_W'(mshr);
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance, scrub and I/O candidates
  // ---------------------------------------------------------------------------

  // Maintenance and scrub take slots nobody else wants, and every sixteenth
  // slot they win over everything, so a flush finishes under full traffic.
  // A maintenance line operation and the I/O port take shared MSHRs like a
  // core that already holds one.
  localparam int unsigned ShareW = 4;

  logic              maint_open;
  logic              scrub_ready;
  logic              io_open;
  logic              ms_favored;
  logic              ms_turn_q;
  logic [ShareW-1:0] share_q;

  assign maint_open  = maint_arb_valid && bank_open[nb_bank_of(maint_arb_pass.line)] &&
                       (!maint_arb_pass.spare || trk_arb_spare_avail);
  assign scrub_ready = scrub_arb_valid && bank_open[nb_bank_of(scrub_arb_pass.line)];
  assign io_open     = io_arb_valid && bank_open[nb_bank_of(io_arb_op.line)] && core_common;
  assign ms_favored  = (share_q == '1);

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // Everything but a tracker pass depends on the reservation test, so the
  // choice among maintenance, scrub, I/O and cores is made for both of its
  // answers (view 0 with no shared MSHR free, view 1 with one) and the test
  // picks a view at the end. A tracker pass depends on neither and is put in
  // front of the chosen view last. Fields of an operation that does not
  // issue are left as they fall.
  typedef struct packed {
    logic        ms_take;
    logic        ms;
    logic        ms_scrub;
    logic        ms_line;
    logic        io;
    logic        core;
    nb_core_t    core_pick;
    logic        spare;
    nb_pipe_op_t op;
    nb_trk_rec_t rec;
    nb_amo_args_t args;
  } issue_view_t;

  issue_view_t view_of[2];
  issue_view_t view;

  for (genvar index = 0; index < 2; index++) begin : g_view
    localparam bit Shared = (index == 1);

    logic           maint_ready;
    logic           io_ready;
    logic           core_any;
    logic           ms_any;
    logic           ms_pick_scrub;
    logic           ms_take;
    nb_maint_pass_t ms_pass;
    nb_req_msg_t    core_msg;
    logic           core_amo;
    logic           core_op_reserved;
    issue_view_t    v;

    assign maint_ready = maint_open && ((maint_arb_pass.op != NB_OP_MAINT_LINE) ||
                                        ((trk_arb_mshr_free_cnt != '0) && Shared));
    assign io_ready    = io_open && Shared;
    assign core_any    = core_common && (Shared ? (|core_open) : (|core_open_idle));
    assign core_msg    = Shared ? msg_all : msg_idle;

    // The error flags of an atomic are judged here, so that P4 needs none of
    // its operands. A read or an Upgrade leaves the atomic fields and the low
    // address bits undefined, and a reserved REQ op is answered like a
    // reserved atomic operation.
    assign core_amo         = req_to_pipe_op(core_msg.op) == NB_OP_ATOMIC;
    assign core_op_reserved = core_msg.op > NB_REQ_ATOMIC;

    assign ms_any        = maint_ready || scrub_ready;
    assign ms_pick_scrub = scrub_ready && (!maint_ready || ms_turn_q);
    assign ms_pass       = ms_pick_scrub ? scrub_arb_pass : maint_arb_pass;
    assign ms_take       = ms_any && ms_favored;

    always_comb begin
      v           = '0;
      v.ms_take   = ms_take;
      v.io        = !trk_any && io_ready && !ms_take;
      v.core      = !trk_any && !io_ready && core_any && !ms_take;
      v.ms        = ms_any && (ms_take || (!trk_any && !io_ready && !core_any));
      v.ms_scrub  = ms_pick_scrub;
      v.ms_line   = v.ms && (ms_pass.op == NB_OP_MAINT_LINE);
      v.core_pick = Shared ? core_pick_all : core_pick_idle;

      // Pipe operation
      v.op.trk       = nb_trk_t'(mshr_pick);
      v.op.spare_wbb = trk_arb_spare_id;
      if (v.ms) begin
        v.op.op         = ms_pass.op;
        v.op.line       = ms_pass.line;
        v.op.src        = ms_pick_scrub ? NB_SRC_SCRUB : NB_SRC_MAINT;
        // A set/way or scrub pass has no tracker, and an ID past the last one
        // keeps every tracker's ways in its busy mask
        v.op.trk        = v.ms_line ? nb_trk_t'(mshr_pick) : nb_trk_t'(NB_TRACKERS);
        v.op.setway     = !v.ms_line;
        v.op.setway_way = ms_pass.way;
        v.op.maint_kind = ms_pass.kind;
        v.spare         = ms_pass.spare;
      end else if (io_ready) begin
        v.op.op   = io_arb_op.op;
        v.op.line = io_arb_op.line;
        v.op.src  = NB_SRC_IO;
        v.spare   = v.io && op_needs_spare(io_arb_op.op);
      end else begin
        v.op.op   = req_to_pipe_op(core_msg.op);
        v.op.line = core_msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
        v.op.src  = NB_SRC_CORE;
        v.op.core = v.core ? v.core_pick : '0;
        v.spare   = v.core && op_needs_spare(v.op.op);
      end
      v.op.spare_valid = v.spare;

      // Tracker record of an allocation
      if (v.ms) begin
        v.rec.op          = NB_OP_MAINT_LINE;
        v.rec.src         = NB_SRC_MAINT;
        v.rec.line        = ms_pass.line;
        v.rec.maint       = 1'b1;
        v.rec.maint_inval = ms_pass.inval;
      end else if (io_ready) begin
        v.rec.op    = io_arb_op.op;
        v.rec.src   = NB_SRC_IO;
        v.rec.txn   = nb_io_txn(io_arb_op.full, io_arb_op.slot);
        v.rec.line  = io_arb_op.line;
        v.rec.part  = io_arb_op.part;
        v.rec.stash = io_arb_op.stash;
      end else begin
        v.rec.op             = req_to_pipe_op(core_msg.op);
        v.rec.src            = NB_SRC_CORE;
        v.rec.core           = core_msg.core;
        v.rec.txn            = core_msg.txn;
        v.rec.line           = core_msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
        v.rec.part           = core_msg.part;
        v.rec.amo_reserved   = core_op_reserved ||
                               (core_amo && nb_amo_reserved(core_msg.amo_op));
        v.rec.amo_misaligned = core_amo && nb_amo_misaligned(
            core_msg.amo_dword, core_msg.addr[NB_LINE_OFFSET_W-1:0]
        );
        v.rec.amo_beat       = core_amo && core_msg.addr[NB_LINE_OFFSET_W-1];
      end

      // Operand row of every MSHR taken, zero unless it is an atomic
      if (v.core && core_amo) begin
        v.args.op      = core_op_reserved ? nb_amo_op_e'(3'd7) : core_msg.amo_op;
        v.args.dword   = core_msg.amo_dword;
        v.args.offset  = core_msg.addr[4:0];
        v.args.operand = core_msg.amo_operand;
        v.args.compare = core_msg.amo_compare;
      end
    end

    assign view_of[index] = v;
  end

  assign view = mshr_shared_free ? view_of[1] : view_of[0];

  logic            issue_trk;
  logic            issue_core;
  logic            issue_io;
  logic            issue_ms;
  logic            issue_ms_line;
  logic            issue_spare;
  nb_pipe_opcode_e issue_op;
  nb_bank_t        issue_bank;

  assign issue_trk     = pipe_all_init_done && trk_any && !view.ms_take;
  assign issue_io      = pipe_all_init_done && view.io;
  assign issue_core    = pipe_all_init_done && view.core;
  assign issue_ms      = pipe_all_init_done && view.ms;
  assign issue_ms_line = pipe_all_init_done && view.ms_line;
  assign issue_spare   = (issue_trk && trk_spare) || (pipe_all_init_done && view.spare);

  assign arb_pipe_valid_p0 = issue_trk || issue_io || issue_core || issue_ms;

  always_comb begin
    if (trk_any && !view.ms_take) begin
      arb_pipe_op_p0           = '0;
      arb_pipe_op_p0.op        = trk_pass.op;
      arb_pipe_op_p0.src       = NB_SRC_TRACKER;
      arb_pipe_op_p0.repass    = trk_pass.in_cam;
      arb_pipe_op_p0.trk       = trk_pick;
      arb_pipe_op_p0.line      = trk_pass.line;
      arb_pipe_op_p0.spare_wbb = trk_arb_spare_id;
    end else begin
      arb_pipe_op_p0 = view.op;
    end
    arb_pipe_op_p0.spare_valid = issue_spare;
  end

  assign issue_op   = arb_pipe_op_p0.op;
  assign issue_bank = nb_bank_of(arb_pipe_op_p0.line);

  assign arb_maint_issue_p0 = issue_ms && !view.ms_scrub;
  assign arb_scrub_issue_p0 = issue_ms && view.ms_scrub;

  assign arb_trk_pass_grant_p0 = issue_trk;
  assign arb_trk_pass_id_p0    = trk_pick;

  assign arb_ing_issue_p0      = issue_core;
  assign arb_ing_issue_core_p0 = view.core_pick;

  assign arb_io_issue_p0 = issue_io;
  assign arb_io_mshr_p0  = nb_trk_t'(mshr_pick);

  assign arb_trk_alloc_p0     = issue_core || issue_io || issue_ms_line;
  assign arb_trk_alloc_id_p0  = nb_trk_t'(mshr_pick);
  assign arb_trk_alloc_rec_p0 = view.rec;

  assign arb_mod_alloc_p0    = arb_trk_alloc_p0;
  assign arb_mod_alloc_id_p0 = mshr_pick;
  assign arb_mod_args_p0     = pipe_all_init_done ? view.args : '0;

  assign arb_trk_spare_take_p0 = issue_spare;
  assign arb_trk_spare_id_p0   = trk_arb_spare_id;

  // Round-robin pointers and the maintenance share
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ptr_q  <= nb_trk_t'(NB_TRACKERS - 1);
      core_ptr_q <= nb_core_t'(NB_CORES - 1);
      share_q    <= '0;
      ms_turn_q  <= 1'b0;
    end else begin
      if (issue_ms) begin
        share_q   <= '0;
        ms_turn_q <= !view.ms_scrub;
      end else if (arb_pipe_valid_p0 && !ms_favored) begin
        share_q <= share_q + 1'b1;
      end
      if (issue_trk) begin
        trk_ptr_q <= trk_pick;
      end
      if (issue_core) begin
        core_ptr_q <= view.core_pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credits: taken at issue, returned by P1 for a pass that leaves there, by
  // P4 for what the pass did not use, and by the egress and bank queues
  // ---------------------------------------------------------------------------

  logic     p1_exit;
  nb_bank_t p1_bank;
  logic     p1_read;

  assign p1_exit = pipe_all_p1_valid && (pipe_all_p1_result.outcome != NB_P1_PROCEED);
  assign p1_bank = nb_bank_of(pipe_all_p1_result.op.line);
  assign p1_read = op_is_read(pipe_all_p1_result.op.op);

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_credit
    logic           take;
    logic [EgrW-1:0] egr_next;
    logic [BqW-1:0]  bq_next;
    logic [BqW-1:0]  bq_back;
    logic [EgrW-1:0] egr_back;

    assign take = arb_pipe_valid_p0 && (issue_bank == nb_bank_t'(bank));

    always_comb begin
      bq_back  = '0;
      egr_back = '0;
      if (p1_exit && (p1_bank == nb_bank_t'(bank))) begin
        bq_back  = bq_back + BqW'(SlotsPerPass);
        egr_back = egr_back + EgrW'(p1_read);
      end
      if (pipe_arb_credit_valid_p4 && (pipe_arb_credit_bank_p4 == nb_bank_t'(bank))) begin
        bq_back  = bq_back + BqW'(pipe_arb_credit_bankq_p4);
        egr_back = egr_back + EgrW'(pipe_arb_credit_egress_p4);
      end
      bq_back  = bq_back + BqW'(dat_arb_credit_ret[bank]);
      egr_back = egr_back + EgrW'(egr_arb_hit_credit_ret[bank]);

      bq_next  = BqW'(bq_credit_q[bank]) + bq_back -
                 (BqW'(take) << 1);
      egr_next = EgrW'(egr_credit_q[bank]) + egr_back -
                 EgrW'(take && op_is_read(issue_op));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bq_credit_q[bank]  <= BqW'(BQ_DEPTH);
        egr_credit_q[bank] <= EgrW'(EGR_LINES);
      end else begin
        bq_credit_q[bank]  <= bq_next;
        egr_credit_q[bank] <= egr_next;
      end
    end
  end

endmodule
