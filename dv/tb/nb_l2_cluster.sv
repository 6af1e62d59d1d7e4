// Sixteen L2 models on the slice's shared upstream channels

module nb_l2_cluster
  import nb_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input logic clk,
  input logic rst_n,

  // REQ
  output logic        l2_slice_req_valid,
  input  logic        slice_l2_req_ready,
  output nb_req_msg_t l2_slice_req_msg,

  // WB
  output logic       l2_slice_wb_valid,
  input  logic       slice_l2_wb_ready,
  output nb_wb_msg_t l2_slice_wb_msg,

  // SNPRSP
  output logic           l2_slice_snprsp_valid,
  input  logic           slice_l2_snprsp_ready,
  output nb_snprsp_msg_t l2_slice_snprsp_msg,

  // ACK
  output logic        l2_slice_ack_valid,
  input  logic        slice_l2_ack_ready,
  output nb_ack_msg_t l2_slice_ack_msg,

  // SNP
  input  logic        slice_l2_snp_valid,
  output logic        l2_slice_snp_ready,
  input  nb_snp_msg_t slice_l2_snp_msg,

  // RSP
  input  logic        slice_l2_rsp_valid,
  output logic        l2_slice_rsp_ready,
  input  nb_rsp_msg_t slice_l2_rsp_msg,

  // DAT
  input  logic        slice_l2_dat_valid,
  output logic        l2_slice_dat_ready,
  input  nb_dat_msg_t slice_l2_dat_msg,

  // REQ credit return
  input logic     slice_l2_credit_valid,
  input nb_core_t slice_l2_credit_core,

  // Verdict sideband
  input logic                    slice_l2_verdict_valid,
  input logic [NB_VERDICT_W-1:0] slice_l2_verdict
);

  // Per-core channel wires
  logic           [NB_CORES-1:0] core_req_valid;
  logic           [NB_CORES-1:0] core_req_ready;
  nb_req_msg_t                   core_req_msg      [NB_CORES];
  logic           [NB_CORES-1:0] core_wb_valid;
  logic           [NB_CORES-1:0] core_wb_ready;
  nb_wb_msg_t                    core_wb_msg       [NB_CORES];
  logic           [NB_CORES-1:0] core_snprsp_valid;
  logic           [NB_CORES-1:0] core_snprsp_ready;
  nb_snprsp_msg_t                core_snprsp_msg   [NB_CORES];
  logic           [NB_CORES-1:0] core_ack_valid;
  logic           [NB_CORES-1:0] core_ack_ready;
  nb_ack_msg_t                   core_ack_msg      [NB_CORES];
  logic           [NB_CORES-1:0] core_snp_valid;
  logic           [NB_CORES-1:0] core_snp_ready;
  logic           [NB_CORES-1:0] core_rsp_valid;
  logic           [NB_CORES-1:0] core_rsp_ready;
  logic           [NB_CORES-1:0] core_dat_valid;
  logic           [NB_CORES-1:0] core_dat_ready;
  logic           [NB_CORES-1:0] core_credit_valid;

  nb_coh_scoreboard #(.LLC_SETS(LLC_SETS)) u_sb ();

  nb_ref_model #(.LLC_SETS(LLC_SETS)) u_ref ();

  for (genvar i = 0; i < NB_CORES; i++) begin : g_core
    nb_l2_bfm #(
      .CORE    (i),
      .LLC_SETS(LLC_SETS)
    ) u_l2 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .l2_slice_req_valid    (core_req_valid[i]),
      .slice_l2_req_ready    (core_req_ready[i]),
      .l2_slice_req_msg      (core_req_msg[i]),
      .l2_slice_wb_valid     (core_wb_valid[i]),
      .slice_l2_wb_ready     (core_wb_ready[i]),
      .l2_slice_wb_msg       (core_wb_msg[i]),
      .l2_slice_snprsp_valid (core_snprsp_valid[i]),
      .slice_l2_snprsp_ready (core_snprsp_ready[i]),
      .l2_slice_snprsp_msg   (core_snprsp_msg[i]),
      .l2_slice_ack_valid    (core_ack_valid[i]),
      .slice_l2_ack_ready    (core_ack_ready[i]),
      .l2_slice_ack_msg      (core_ack_msg[i]),
      .slice_l2_snp_valid    (core_snp_valid[i]),
      .l2_slice_snp_ready    (core_snp_ready[i]),
      .slice_l2_snp_msg      (slice_l2_snp_msg),
      .slice_l2_rsp_valid    (core_rsp_valid[i]),
      .l2_slice_rsp_ready    (core_rsp_ready[i]),
      .slice_l2_rsp_msg      (slice_l2_rsp_msg),
      .slice_l2_dat_valid    (core_dat_valid[i]),
      .l2_slice_dat_ready    (core_dat_ready[i]),
      .slice_l2_dat_msg      (slice_l2_dat_msg),
      .slice_l2_credit_valid (core_credit_valid[i]),
      .slice_l2_verdict_valid(slice_l2_verdict_valid),
      .slice_l2_verdict      (slice_l2_verdict)
    );
  end

  // Round robin onto the shared upstream channels. A grant is held from the
  // first flit until the flit with last, so a WriteBack or a snoop answer with
  // data never has another core's flit inside it.
  function automatic int next_core(input logic [NB_CORES-1:0] valid, input int last);
    for (int i = 1; i <= NB_CORES; i++) begin
      int c = (last + i) % NB_CORES;
      if (valid[c]) return c;
    end
    return -1;
  endfunction

  int req_lock;
  int req_last;
  int req_sel;
  int wb_lock;
  int wb_last;
  int wb_sel;
  int snprsp_lock;
  int snprsp_last;
  int snprsp_sel;
  int ack_lock;
  int ack_last;
  int ack_sel;

  always_comb begin
    req_sel    = req_lock >= 0 ? req_lock : next_core(core_req_valid, req_last);
    wb_sel     = wb_lock >= 0 ? wb_lock : next_core(core_wb_valid, wb_last);
    snprsp_sel = snprsp_lock >= 0 ? snprsp_lock : next_core(core_snprsp_valid, snprsp_last);
    ack_sel    = ack_lock >= 0 ? ack_lock : next_core(core_ack_valid, ack_last);
  end

  always_comb begin
    l2_slice_req_valid    = req_sel >= 0 && core_req_valid[req_sel];
    l2_slice_req_msg      = req_sel >= 0 ? core_req_msg[req_sel] : '0;
    l2_slice_wb_valid     = wb_sel >= 0 && core_wb_valid[wb_sel];
    l2_slice_wb_msg       = wb_sel >= 0 ? core_wb_msg[wb_sel] : '0;
    l2_slice_snprsp_valid = snprsp_sel >= 0 && core_snprsp_valid[snprsp_sel];
    l2_slice_snprsp_msg   = snprsp_sel >= 0 ? core_snprsp_msg[snprsp_sel] : '0;
    l2_slice_ack_valid    = ack_sel >= 0 && core_ack_valid[ack_sel];
    l2_slice_ack_msg      = ack_sel >= 0 ? core_ack_msg[ack_sel] : '0;
    for (int i = 0; i < NB_CORES; i++) begin
      core_req_ready[i]    = i == req_sel && slice_l2_req_ready;
      core_wb_ready[i]     = i == wb_sel && slice_l2_wb_ready;
      core_snprsp_ready[i] = i == snprsp_sel && slice_l2_snprsp_ready;
      core_ack_ready[i]    = i == ack_sel && slice_l2_ack_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_lock    <= -1;
      req_last    <= NB_CORES - 1;
      wb_lock     <= -1;
      wb_last     <= NB_CORES - 1;
      snprsp_lock <= -1;
      snprsp_last <= NB_CORES - 1;
      ack_lock    <= -1;
      ack_last    <= NB_CORES - 1;
    end else begin
      if (l2_slice_req_valid && slice_l2_req_ready) begin
        req_lock <= -1;
        req_last <= req_sel;
      end else if (l2_slice_req_valid) begin
        req_lock <= req_sel;
      end
      if (l2_slice_wb_valid && slice_l2_wb_ready && l2_slice_wb_msg.last) begin
        wb_lock <= -1;
        wb_last <= wb_sel;
      end else if (l2_slice_wb_valid) begin
        wb_lock <= wb_sel;
      end
      if (l2_slice_snprsp_valid && slice_l2_snprsp_ready && l2_slice_snprsp_msg.last) begin
        snprsp_lock <= -1;
        snprsp_last <= snprsp_sel;
      end else if (l2_slice_snprsp_valid) begin
        snprsp_lock <= snprsp_sel;
      end
      if (l2_slice_ack_valid && slice_l2_ack_ready) begin
        ack_lock <= -1;
        ack_last <= ack_sel;
      end else if (l2_slice_ack_valid) begin
        ack_lock <= ack_sel;
      end
    end
  end

  // Routing by core ID
  always_comb begin
    for (int i = 0; i < NB_CORES; i++) begin
      core_snp_valid[i]    = slice_l2_snp_valid && int'(slice_l2_snp_msg.core) == i;
      core_rsp_valid[i]    = slice_l2_rsp_valid && int'(slice_l2_rsp_msg.core) == i;
      core_dat_valid[i]    = slice_l2_dat_valid && int'(slice_l2_dat_msg.core) == i;
      core_credit_valid[i] = slice_l2_credit_valid && int'(slice_l2_credit_core) == i;
    end
    l2_slice_snp_ready = core_snp_ready[slice_l2_snp_msg.core];
    l2_slice_rsp_ready = core_rsp_ready[slice_l2_rsp_msg.core];
    l2_slice_dat_ready = core_dat_ready[slice_l2_dat_msg.core];
  end

  // Channel checks

  function automatic void cluster_error(input string what);
    u_sb.sb_error("L2 cluster", what);
  endfunction

  // A test that makes an L2 break eviction rule 7 on purpose counts the
  // breaks instead
  bit          wb_rule_breaks_allowed = 1'b0;
  int unsigned wb_rule_breaks = 0;

  function automatic void wb_rule_break(input string what);
    if (wb_rule_breaks_allowed) wb_rule_breaks++;
    else cluster_error(what);
  endfunction

  // Valid held until ready, payload stable meanwhile
  `define NB_HOLD_CHECK(name, valid, ready, msg) \
    a_``name``_hold : assert property (@(posedge clk) disable iff (!rst_n) \
      (valid) && !(ready) |=> (valid) && $stable(msg)) \
      else cluster_error(`"name: valid dropped or payload changed before ready`");

  `NB_HOLD_CHECK(req, l2_slice_req_valid, slice_l2_req_ready, l2_slice_req_msg)
  `NB_HOLD_CHECK(wb, l2_slice_wb_valid, slice_l2_wb_ready, l2_slice_wb_msg)
  `NB_HOLD_CHECK(snprsp, l2_slice_snprsp_valid, slice_l2_snprsp_ready, l2_slice_snprsp_msg)
  `NB_HOLD_CHECK(ack, l2_slice_ack_valid, slice_l2_ack_ready, l2_slice_ack_msg)
  `NB_HOLD_CHECK(snp, slice_l2_snp_valid, l2_slice_snp_ready, slice_l2_snp_msg)
  `NB_HOLD_CHECK(rsp, slice_l2_rsp_valid, l2_slice_rsp_ready, slice_l2_rsp_msg)
  `NB_HOLD_CHECK(dat, slice_l2_dat_valid, l2_slice_dat_ready, slice_l2_dat_msg)

  `undef NB_HOLD_CHECK

  // Outputs of the slice are quiet during reset, from the second rising edge
  // after power-on (see nb_reset_port_chk)
  bit power_on_edge_seen = 1'b0;
  always @(posedge clk) power_on_edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) power_on_edge_seen && !rst_n |->
      !slice_l2_snp_valid && !slice_l2_rsp_valid && !slice_l2_dat_valid &&
      !slice_l2_credit_valid && !slice_l2_verdict_valid && !slice_l2_req_ready)
  else cluster_error("slice output valid or REQ ready high during reset");

  // Verdict changes only with its pulse
  a_verdict_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !slice_l2_verdict_valid |-> $stable(
      slice_l2_verdict
  ))
  else cluster_error("verdict vector changed without a pulse");

  bit             req_ready_seen;
  bit             dat_open;
  nb_dat_msg_t    dat_first;
  bit             wb_open;
  nb_wb_msg_t     wb_first;
  bit             snprsp_open;
  nb_snprsp_msg_t snprsp_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_seen <= 1'b0;
      dat_open       <= 1'b0;
      wb_open        <= 1'b0;
      snprsp_open    <= 1'b0;
    end else begin
      if (slice_l2_req_ready) req_ready_seen <= 1'b1;
      if (req_ready_seen && !slice_l2_req_ready) begin
        cluster_error("REQ ready low after initialization");
      end

      // DAT beats of one line are consecutive
      if (slice_l2_dat_valid && l2_slice_dat_ready) begin
        if (dat_open) begin
          if (slice_l2_dat_msg.core != dat_first.core || slice_l2_dat_msg.txn != dat_first.txn ||
              slice_l2_dat_msg.op != NB_DAT_READ || !slice_l2_dat_msg.last) begin
            cluster_error($sformatf(
                          "DAT flit for core %0d txn %0d inside the line of core %0d txn %0d",
                          slice_l2_dat_msg.core,
                          slice_l2_dat_msg.txn,
                          dat_first.core,
                          dat_first.txn
                          ));
          end
          dat_open <= 1'b0;
        end else if (!slice_l2_dat_msg.last) begin
          if (slice_l2_dat_msg.op != NB_DAT_READ) cluster_error("atomic DAT without last");
          dat_open  <= 1'b1;
          dat_first <= slice_l2_dat_msg;
        end
      end

      // Eviction messages follow the verdict rules: no dead flag in a sample
      // set or on C4, and a dead or C4 clean line goes as a notice
      if (l2_slice_wb_valid && slice_l2_wb_ready && !wb_open) begin
        if (l2_slice_wb_msg.dead && l2_slice_wb_msg.line[7:2] == {3{l2_slice_wb_msg.line[1:0]}})
          wb_rule_break($sformatf("dead eviction of line 0x%011h in a sample set",
                                  l2_slice_wb_msg.line));
        if (l2_slice_wb_msg.dead && l2_slice_wb_msg.cls == NB_CLASS_C4)
          cluster_error($sformatf("dead eviction of C4 line 0x%011h", l2_slice_wb_msg.line));
        if (l2_slice_wb_msg.op == NB_WB_WRITE_BACK && !l2_slice_wb_msg.dirty &&
            (l2_slice_wb_msg.dead || l2_slice_wb_msg.cls == NB_CLASS_C4))
          wb_rule_break($sformatf("clean dead or C4 line 0x%011h sent as a WriteBack",
                                  l2_slice_wb_msg.line));
      end

      // Our own multi-flit messages keep their header
      if (l2_slice_wb_valid && slice_l2_wb_ready) begin
        if (wb_open && (l2_slice_wb_msg.core != wb_first.core ||
                        l2_slice_wb_msg.txn != wb_first.txn ||
                        l2_slice_wb_msg.line != wb_first.line)) begin
          cluster_error("WB flit of another message inside a WriteBack");
        end
        wb_open  <= !l2_slice_wb_msg.last;
        wb_first <= l2_slice_wb_msg;
      end
      if (l2_slice_snprsp_valid && slice_l2_snprsp_ready) begin
        if (snprsp_open && (l2_slice_snprsp_msg.core != snprsp_first.core ||
                            l2_slice_snprsp_msg.trk != snprsp_first.trk)) begin
          cluster_error("SNPRSP flit of another answer inside a snoop answer");
        end
        snprsp_open  <= !l2_slice_snprsp_msg.last;
        snprsp_first <= l2_slice_snprsp_msg;
      end
    end
  end

  // Scoreboard and model follow resets
  always @(negedge rst_n) begin
    u_sb.sb_reset();
    u_ref.ref_reset();
  end

  // Transactions for the reference model
  always @(posedge clk) begin
    if (rst_n && u_ref.enabled) begin
      if (l2_slice_req_valid && slice_l2_req_ready) u_ref.ref_req(l2_slice_req_msg);
      if (l2_slice_wb_valid && slice_l2_wb_ready) u_ref.ref_wb(l2_slice_wb_msg);
      if (l2_slice_snprsp_valid && slice_l2_snprsp_ready) u_ref.ref_snprsp(l2_slice_snprsp_msg);
      if (l2_slice_ack_valid && slice_l2_ack_ready) u_ref.ref_ack(l2_slice_ack_msg);
      if (slice_l2_snp_valid && l2_slice_snp_ready) u_ref.ref_snp(slice_l2_snp_msg);
      if (slice_l2_rsp_valid && l2_slice_rsp_ready) u_ref.ref_rsp(slice_l2_rsp_msg);
      if (slice_l2_dat_valid && l2_slice_dat_ready) u_ref.ref_dat(slice_l2_dat_msg);
      if (slice_l2_verdict_valid) u_ref.ref_verdict(slice_l2_verdict);
    end
  end

  // Test API

  `define NB_L2_CORE(core, call) \
    case (core) \
      0: g_core[0].u_l2.call; \
      1: g_core[1].u_l2.call; \
      2: g_core[2].u_l2.call; \
      3: g_core[3].u_l2.call; \
      4: g_core[4].u_l2.call; \
      5: g_core[5].u_l2.call; \
      6: g_core[6].u_l2.call; \
      7: g_core[7].u_l2.call; \
      8: g_core[8].u_l2.call; \
      9: g_core[9].u_l2.call; \
      10: g_core[10].u_l2.call; \
      11: g_core[11].u_l2.call; \
      12: g_core[12].u_l2.call; \
      13: g_core[13].u_l2.call; \
      14: g_core[14].u_l2.call; \
      15: g_core[15].u_l2.call; \
      default: cluster_error($sformatf("no core %0d", core)); \
    endcase

  // Commands wait in a queue per core and are handed to the core's model at the
  // next clock edge. The test tasks then stay small wherever they are called,
  // and each model task is expanded once, in the model's own command process.
  typedef struct {
    int          id;
    string       kind;
    nb_addr_t    addr;
    logic [63:0] value;
    nb_amo_op_e  op;
    logic        dword;
    logic [63:0] compare;
    int          count;
    int          lines;
    int          store_pct;
    int          seed;
  } command_t;

  typedef struct {
    logic [63:0] value;
    logic        flag;
  } result_t;

  command_t commands     [NB_CORES][$];
  result_t  results      [int];
  int       command_next;

  for (genvar i = 0; i < NB_CORES; i++) begin : g_command
    always @(posedge clk) begin
      int          id;
      logic [63:0] value;
      logic        flag;
      bit          got;
      while (commands[i].size() != 0) begin
        command_t c;
        c = commands[i].pop_front();
        g_core[i].u_l2.post_command(c.id, c.kind, c.addr, c.value, c.op, c.dword, c.compare,
                                    c.count, c.lines, c.store_pct, c.seed);
      end
      g_core[i].u_l2.pop_finished(id, value, flag, got);
      while (got) begin
        results[id] = '{value: value, flag: flag};
        g_core[i].u_l2.pop_finished(id, value, flag, got);
      end
    end
  end

  function automatic int post(input int core, input string kind, input nb_addr_t addr,
                              input logic [63:0] value, input nb_amo_op_e op, input logic dword,
                              input logic [63:0] compare, input int count, input int lines,
                              input int store_pct, input int seed);
    command_t c;
    c.id        = ++command_next;
    c.kind      = kind;
    c.addr      = addr;
    c.value     = value;
    c.op        = op;
    c.dword     = dword;
    c.compare   = compare;
    c.count     = count;
    c.lines     = lines;
    c.store_pct = store_pct;
    c.seed      = seed;
    if (core < 0 || core >= NB_CORES) begin
      cluster_error($sformatf("no core %0d", core));
      results[c.id] = '{value: 'x, flag: 1'b1};
    end else begin
      commands[core].push_back(c);
    end
    return c.id;
  endfunction

  task automatic collect(input int core, input int id, output logic [63:0] value,
                         output logic flag);
    while (!results.exists(id)) @(posedge clk);
    value = results[id].value;
    flag  = results[id].flag;
    results.delete(id);
  endtask

  task automatic run(input int core, input string kind, input nb_addr_t addr,
                     input logic [63:0] value, output logic [63:0] result, output logic flag);
    collect(core, post(core, kind, addr, value, NB_AMO_ADD, 1'b1, '0, 0, 0, 0, 0), result, flag);
  endtask

  task automatic l2_load(input int core, input nb_addr_t addr, output logic [63:0] value,
                         output logic poison);
    run(core, "load", addr, '0, value, poison);
  endtask

  task automatic l2_store(input int core, input nb_addr_t addr, input logic [63:0] value);
    logic [63:0] unused_value;
    logic        unused_flag;
    run(core, "store", addr, value, unused_value, unused_flag);
  endtask

  task automatic l2_prefetch(input int core, input nb_addr_t addr);
    logic [63:0] unused_value;
    logic        unused_flag;
    run(core, "prefetch", addr, '0, unused_value, unused_flag);
  endtask

  task automatic l2_atomic(input int core, input nb_addr_t addr, input nb_amo_op_e op,
                           input logic dword, input logic [63:0] operand,
                           input logic [63:0] compare, output logic [63:0] old_value,
                           output logic error);
    collect(core, post(core, "atomic", addr, operand, op, dword, compare, 0, 0, 0, 0), old_value,
            error);
  endtask

  task automatic l2_evict(input int core, input nb_addr_t addr);
    logic [63:0] unused_value;
    logic        unused_flag;
    run(core, "evict", addr, '0, unused_value, unused_flag);
  endtask

  task automatic l2_flush_all();
    int          ids          [NB_CORES];
    logic [63:0] unused_value;
    logic        unused_flag;
    for (int c = 0; c < NB_CORES; c++) begin
      ids[c] = post(c, "flush", '0, '0, NB_AMO_ADD, 1'b1, '0, 0, 0, 0, 0);
    end
    for (int c = 0; c < NB_CORES; c++) collect(c, ids[c], unused_value, unused_flag);
  endtask

  task automatic l2_random_traffic(input int core, input int ops, input nb_addr_t base,
                                   input int lines, input int store_pct, input int seed);
    logic [63:0] unused_value;
    logic        unused_flag;
    collect(core, post(core, "traffic", base, '0, NB_AMO_ADD, 1'b1, '0, ops, lines, store_pct, seed
            ), unused_value, unused_flag);
  endtask

  // Two quiet cycles in a row, so that a snoop sent to a core already looked at
  // is not missed
  task automatic l2_wait_idle();
    int quiet = 0;
    while (quiet < 2) begin
      @(posedge clk);
      quiet = l2_idle() ? quiet + 1 : 0;
    end
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, check_credits())
    end
  endtask

  function automatic bit l2_idle();
    bit all = 1'b1;
    foreach (commands[c]) if (commands[c].size() != 0) all = 1'b0;
    for (int c = 0; c < NB_CORES; c++) begin
      bit one = 1'b1;
      `NB_L2_CORE(c, idle_now(one))
      all &= one;
    end
    return all;
  endfunction


  function automatic void l2_set_snoop_delay(input int core, input int min_cycles,
                                             input int max_cycles);
    `NB_L2_CORE(core, set_snoop_delay(min_cycles, max_cycles))
  endfunction

  function automatic void l2_release_snoops(input int core);
    `NB_L2_CORE(core, release_snoops())
  endfunction

  function automatic int l2_held_snoops(input int core);
    int count;
    count = 0;
    `NB_L2_CORE(core, held_snoops(count))
    return count;
  endfunction

  function automatic void l2_set_backpressure(input int snp_pct, input int rsp_pct,
                                              input int dat_pct);
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, set_backpressure(snp_pct, rsp_pct, dat_pct))
    end
  endfunction

  function automatic void l2_set_capacity(input int lines);
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, set_capacity(lines))
    end
  endfunction

  function automatic void l2_set_obey_verdicts(input bit on);
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, set_obey_verdicts(on))
    end
  endfunction

  // Every L2 acts on this vector until the slice's next pulse. The slice and
  // the reference model keep their own.
  function automatic void l2_set_verdict(input logic [NB_VERDICT_W-1:0] vector);
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, set_verdict(vector))
    end
  endfunction

  function automatic int l2_errors();
    return int'(u_sb.errors + u_ref.mismatches);
  endfunction

  // Further knobs

  function automatic void l2_set_partition(input int core, input nb_part_t part);
    `NB_L2_CORE(core, set_partition(part))
  endfunction

  function automatic void l2_set_outstanding(input int core, input int limit);
    `NB_L2_CORE(core, set_outstanding(limit))
  endfunction

  // Traffic mix of l2_random_traffic, in percent of operations
  function automatic void l2_set_traffic_mix(input int prefetch_pct, input int evict_pct,
                                             input int atomic_pct);
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, set_traffic_mix(prefetch_pct, evict_pct, atomic_pct))
    end
  endfunction

  // One request in the slice at a time, for the reference model
  function automatic void l2_set_serial(input bit on);
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, set_serial(on))
    end
  endfunction

  function automatic bit l2_holds(input int core, input nb_addr_t addr, output nb_mesi_e state);
    state = NB_MESI_I;
    `NB_L2_CORE(core, holds(addr, state))
    return state != NB_MESI_I;
  endfunction

  // One request at a time in every core, and the reference model follows the
  // channels. The test must call l2_wait_idle between requests of different cores.
  function automatic void l2_set_reference(input bit on);
    l2_set_serial(on);
    u_ref.ref_enable(on);
  endfunction

  function automatic void l2_set_rule_breaks(input int core, input bit in_sample_sets,
                                             input bit clean_as_writeback);
    `NB_L2_CORE(core, set_rule_breaks(in_sample_sets, clean_as_writeback))
    if (in_sample_sets || clean_as_writeback) wb_rule_breaks_allowed = 1'b1;
  endfunction

  function automatic void l2_set_poison_allowed(input bit on);
    u_sb.sb_set_poison_allowed(on);
  endfunction

  // The scoreboard looks at the lines it was told of, so the count is checked
  // against the lines the L2 models hold themselves
  task automatic l2_check_sf_inclusion(output int looked);
    int held = 0;
    for (int c = 0; c < NB_CORES; c++) begin
      int count;
      `NB_L2_CORE(c, held_lines(count))
      held += count;
    end
    u_sb.sb_check_sf_inclusion(looked);
    if (looked != held) begin
      cluster_error($sformatf("SF inclusion looked at %0d holders, the L2 models hold %0d lines",
                              looked, held));
    end
  endtask

  function automatic void l2_summary();
    for (int c = 0; c < NB_CORES; c++) begin
      `NB_L2_CORE(c, summary())
    end
    $display("[%0t] scoreboard: %0d checks, %0d errors", $time, u_sb.checks, u_sb.errors);
  endfunction

  `undef NB_L2_CORE

endmodule
