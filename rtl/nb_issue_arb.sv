// P0 issue arbiter
//
// One operation issues per cycle into the tag pipeline. Tracker passes go
// first, round robin over tracker IDs, then the I/O port's line operation,
// then core requests round robin over cores, then maintenance and scrub,
// which also win every sixteenth slot when they have work. A candidate is
// ready only when its bank's tag port is free in the next cycle and the
// credits it may need are held (two bank-queue slots for every pass, one
// egress line for a read), so a busy bank never blocks the others. Every
// input is a flop of its source unit, which keeps P0 to a pick and a mux; the
// row address leaves this cycle for the RAM.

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

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank_open
    assign bank_open[bank] = !pipe_arb_port_busy[bank] &&
                             (bq_credit_q[bank] >= BqW'(SlotsPerPass));
    assign egr_open[bank]  = (egr_credit_q[bank] != '0);
  end

  // ---------------------------------------------------------------------------
  // Tracker candidates
  // ---------------------------------------------------------------------------

  logic [NB_TRACKERS-1:0] trk_ready;
  logic [NB_TRACKERS-1:0] trk_masked;
  logic [NB_TRACKERS-1:0] trk_after_ptr;
  nb_trk_t                trk_ptr_q;
  nb_trk_t                trk_pick;
  logic                   trk_any;

  for (genvar trk = 0; trk < NB_TRACKERS; trk++) begin : g_trk_ready
    nb_bank_t bank;
    assign bank = nb_bank_of(trk_arb_pass[trk].line);
    assign trk_ready[trk] = trk_arb_pass_req[trk] && bank_open[bank] &&
                            (!op_is_read(trk_arb_pass[trk].op) || egr_open[bank]) &&
                            (!op_needs_spare(trk_arb_pass[trk].op) || trk_arb_spare_avail);
  end

  assign trk_after_ptr = {NB_TRACKERS{1'b1}} << (NB_TRK_W + 1)'(trk_ptr_q + 1'b1);
  assign trk_masked    = trk_ready & trk_after_ptr;
  assign trk_any    = |trk_ready;

  always_comb begin
    trk_pick = '0;
    if (|trk_masked) begin
      for (int trk = NB_TRACKERS - 1; trk >= 0; trk--) begin
        if (trk_masked[trk]) trk_pick = nb_trk_t'(trk);
      end
    end else begin
      for (int trk = NB_TRACKERS - 1; trk >= 0; trk--) begin
        if (trk_ready[trk]) trk_pick = nb_trk_t'(trk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core candidates
  // ---------------------------------------------------------------------------

  logic [NB_CORES-1:0] core_idle;
  logic [4:0]          idle_cores;
  logic                mshr_shared_free;
  logic [NB_CORES-1:0] core_ready;
  logic [NB_CORES-1:0] core_masked;
  logic [NB_CORES-1:0] core_after_ptr;
  nb_core_t            core_ptr_q;
  nb_core_t            core_pick;
  logic                core_any;
  logic [NB_MSHR_W-1:0] mshr_pick;

  for (genvar core = 0; core < NB_CORES; core++) begin : g_core_ready
    nb_bank_t        bank;
    nb_pipe_opcode_e op;
    assign core_idle[core] = !trk_arb_core_busy[core];
    assign bank = nb_bank_of(ing_arb_req_msg[core].addr[NB_ADDR_W-1:NB_LINE_OFFSET_W]);
    assign op   = req_to_pipe_op(ing_arb_req_msg[core].op);
    assign core_ready[core] = ing_arb_req_valid[core] && bank_open[bank] &&
                              (!op_is_read(op) || egr_open[bank]) && trk_arb_spare_avail &&
                              (trk_arb_mshr_free_cnt != '0) &&
                              (core_idle[core] || mshr_shared_free);
  end

  // One MSHR stays reserved for every core that holds none
  always_comb begin
    idle_cores = '0;
    for (int core = 0; core < NB_CORES; core++) begin
      idle_cores = idle_cores + 5'(core_idle[core]);
    end
  end
  assign mshr_shared_free = (trk_arb_mshr_free_cnt > 7'(idle_cores));

  assign core_after_ptr = {NB_CORES{1'b1}} << (NB_CORE_W + 1)'(core_ptr_q + 1'b1);
  assign core_masked    = core_ready & core_after_ptr;
  assign core_any    = |core_ready;

  always_comb begin
    core_pick = '0;
    if (|core_masked) begin
      for (int core = NB_CORES - 1; core >= 0; core--) begin
        if (core_masked[core]) core_pick = nb_core_t'(core);
      end
    end else begin
      for (int core = NB_CORES - 1; core >= 0; core--) begin
        if (core_ready[core]) core_pick = nb_core_t'(core);
      end
    end
  end

  always_comb begin
    mshr_pick = '0;
    for (int mshr = NB_MSHRS - 1; mshr >= 0; mshr--) begin
      if (trk_arb_mshr_free[mshr]) mshr_pick = NB_MSHR_W'(mshr);
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance and scrub candidates
  // ---------------------------------------------------------------------------

  // They take slots nobody else wants, and every sixteenth slot they win
  // over everything, so a flush finishes under full traffic
  localparam int unsigned ShareW = 4;

  logic              maint_ready;
  logic              scrub_ready;
  logic              ms_any;
  logic              ms_pick_scrub;
  logic              ms_favored;
  logic              ms_take;
  logic              ms_turn_q;
  logic [ShareW-1:0] share_q;
  nb_maint_pass_t    ms_pass;

  assign maint_ready = maint_arb_valid && bank_open[nb_bank_of(maint_arb_pass.line)] &&
                       (!maint_arb_pass.spare || trk_arb_spare_avail) &&
                       ((maint_arb_pass.op != NB_OP_MAINT_LINE) ||
                        ((trk_arb_mshr_free_cnt != '0) && mshr_shared_free));
  assign scrub_ready = scrub_arb_valid && bank_open[nb_bank_of(scrub_arb_pass.line)];

  assign ms_any        = maint_ready || scrub_ready;
  assign ms_pick_scrub = scrub_ready && (!maint_ready || ms_turn_q);
  assign ms_pass       = ms_pick_scrub ? scrub_arb_pass : maint_arb_pass;
  assign ms_favored    = (share_q == '1);
  assign ms_take       = ms_any && ms_favored;

  // ---------------------------------------------------------------------------
  // I/O candidate, from the shared MSHRs like a core that already holds one
  // ---------------------------------------------------------------------------

  logic io_ready;

  assign io_ready = io_arb_valid && bank_open[nb_bank_of(io_arb_op.line)] &&
                    trk_arb_spare_avail && (trk_arb_mshr_free_cnt != '0) && mshr_shared_free;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  logic            issue_trk;
  logic            issue_core;
  logic            issue_io;
  logic            issue_ms;
  logic            issue_ms_line;
  nb_req_msg_t     core_msg;
  nb_pipe_opcode_e issue_op;
  nb_line_addr_t   issue_line;
  nb_bank_t        issue_bank;
  logic            issue_spare;

  // Every sixteenth slot goes to maintenance or scrub when they have work
  assign issue_trk  = pipe_all_init_done && trk_any && !ms_take;
  assign issue_io   = pipe_all_init_done && !trk_any && io_ready && !ms_take;
  assign issue_core = pipe_all_init_done && !trk_any && !io_ready && core_any && !ms_take;
  assign issue_ms   = pipe_all_init_done && ms_any &&
                      (ms_take || (!trk_any && !io_ready && !core_any));
  assign issue_ms_line = issue_ms && (ms_pass.op == NB_OP_MAINT_LINE);
  assign core_msg   = ing_arb_req_msg[core_pick];

  always_comb begin
    if (issue_ms) begin
      issue_op   = ms_pass.op;
      issue_line = ms_pass.line;
    end else if (issue_trk) begin
      issue_op   = trk_arb_pass[trk_pick].op;
      issue_line = trk_arb_pass[trk_pick].line;
    end else if (issue_io) begin
      issue_op   = io_arb_op.op;
      issue_line = io_arb_op.line;
    end else begin
      issue_op   = req_to_pipe_op(core_msg.op);
      issue_line = core_msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
    end
  end

  assign issue_bank  = nb_bank_of(issue_line);
  assign issue_spare = issue_ms ? ms_pass.spare :
                       (issue_trk || issue_io || issue_core) && op_needs_spare(issue_op);

  assign arb_pipe_valid_p0 = issue_trk || issue_io || issue_core || issue_ms;

  always_comb begin
    arb_pipe_op_p0             = '0;
    arb_pipe_op_p0.op          = issue_op;
    arb_pipe_op_p0.src         = issue_trk ? NB_SRC_TRACKER : issue_io ? NB_SRC_IO : NB_SRC_CORE;
    arb_pipe_op_p0.repass      = issue_trk && trk_arb_pass[trk_pick].in_cam;
    arb_pipe_op_p0.trk         = issue_trk ? trk_pick : nb_trk_t'(mshr_pick);
    arb_pipe_op_p0.core        = issue_core ? core_pick : '0;
    arb_pipe_op_p0.line        = issue_line;
    arb_pipe_op_p0.spare_valid = issue_spare;
    arb_pipe_op_p0.spare_wbb   = trk_arb_spare_id;
    if (issue_ms) begin
      arb_pipe_op_p0.src        = ms_pick_scrub ? NB_SRC_SCRUB : NB_SRC_MAINT;
      // A set/way or scrub pass has no tracker, and an ID past the last one
      // keeps every tracker's ways in its busy mask
      arb_pipe_op_p0.trk        = issue_ms_line ? nb_trk_t'(mshr_pick) : nb_trk_t'(NB_TRACKERS);
      arb_pipe_op_p0.setway     = !issue_ms_line;
      arb_pipe_op_p0.setway_way = ms_pass.way;
      arb_pipe_op_p0.maint_kind = ms_pass.kind;
    end
  end

  assign arb_maint_issue_p0 = issue_ms && !ms_pick_scrub;
  assign arb_scrub_issue_p0 = issue_ms && ms_pick_scrub;

  assign arb_trk_pass_grant_p0 = issue_trk;
  assign arb_trk_pass_id_p0    = trk_pick;

  assign arb_ing_issue_p0      = issue_core;
  assign arb_ing_issue_core_p0 = core_pick;

  assign arb_io_issue_p0 = issue_io;
  assign arb_io_mshr_p0  = nb_trk_t'(mshr_pick);

  assign arb_trk_alloc_p0    = issue_core || issue_io || issue_ms_line;
  assign arb_trk_alloc_id_p0 = nb_trk_t'(mshr_pick);

  // The error flags of an atomic are judged here, so that P4 needs none of
  // its operands. A read or an Upgrade leaves the atomic fields and the low
  // address bits undefined, and a reserved REQ op is answered like a
  // reserved atomic operation.
  logic core_amo;
  logic core_op_reserved;

  assign core_amo         = req_to_pipe_op(core_msg.op) == NB_OP_ATOMIC;
  assign core_op_reserved = core_msg.op > NB_REQ_ATOMIC;

  always_comb begin
    arb_trk_alloc_rec_p0                = '0;
    arb_trk_alloc_rec_p0.op             = req_to_pipe_op(core_msg.op);
    arb_trk_alloc_rec_p0.src            = NB_SRC_CORE;
    arb_trk_alloc_rec_p0.core           = core_msg.core;
    arb_trk_alloc_rec_p0.txn            = core_msg.txn;
    arb_trk_alloc_rec_p0.line           = core_msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
    arb_trk_alloc_rec_p0.part           = core_msg.part;
    arb_trk_alloc_rec_p0.amo_reserved   = core_op_reserved ||
                                          (core_amo && nb_amo_reserved(core_msg.amo_op));
    arb_trk_alloc_rec_p0.amo_misaligned = core_amo && nb_amo_misaligned(
        core_msg.amo_dword, core_msg.addr[NB_LINE_OFFSET_W-1:0]
    );
    arb_trk_alloc_rec_p0.amo_beat       = core_amo && core_msg.addr[NB_LINE_OFFSET_W-1];
    if (issue_io) begin
      arb_trk_alloc_rec_p0       = '0;
      arb_trk_alloc_rec_p0.op    = io_arb_op.op;
      arb_trk_alloc_rec_p0.src   = NB_SRC_IO;
      arb_trk_alloc_rec_p0.txn   = nb_io_txn(io_arb_op.full, io_arb_op.slot);
      arb_trk_alloc_rec_p0.line  = io_arb_op.line;
      arb_trk_alloc_rec_p0.part  = io_arb_op.part;
      arb_trk_alloc_rec_p0.stash = io_arb_op.stash;
    end
    if (issue_ms_line) begin
      arb_trk_alloc_rec_p0             = '0;
      arb_trk_alloc_rec_p0.op          = NB_OP_MAINT_LINE;
      arb_trk_alloc_rec_p0.src         = NB_SRC_MAINT;
      arb_trk_alloc_rec_p0.line        = ms_pass.line;
      arb_trk_alloc_rec_p0.maint       = 1'b1;
      arb_trk_alloc_rec_p0.maint_inval = ms_pass.inval;
    end
  end

  // Operand row of every MSHR taken, zero unless it is an atomic
  assign arb_mod_alloc_p0    = arb_trk_alloc_p0;
  assign arb_mod_alloc_id_p0 = mshr_pick;

  always_comb begin
    arb_mod_args_p0 = '0;
    if (issue_core && core_amo) begin
      arb_mod_args_p0.op      = core_op_reserved ? nb_amo_op_e'(3'd7) : core_msg.amo_op;
      arb_mod_args_p0.dword   = core_msg.amo_dword;
      arb_mod_args_p0.offset  = core_msg.addr[4:0];
      arb_mod_args_p0.operand = core_msg.amo_operand;
      arb_mod_args_p0.compare = core_msg.amo_compare;
    end
  end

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
        ms_turn_q <= !ms_pick_scrub;
      end else if (arb_pipe_valid_p0 && !ms_favored) begin
        share_q <= share_q + 1'b1;
      end
      if (issue_trk) begin
        trk_ptr_q <= trk_pick;
      end
      if (issue_core) begin
        core_ptr_q <= core_pick;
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
