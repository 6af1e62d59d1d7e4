// L2 cache model of one core on the slice's upstream channels

module nb_l2_bfm
  import nb_pkg::*;
#(
  parameter int          CORE     = 0,
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input logic clk,
  input logic rst_n,

  output logic        l2_slice_req_valid,
  input  logic        slice_l2_req_ready,
  output nb_req_msg_t l2_slice_req_msg,

  output logic       l2_slice_wb_valid,
  input  logic       slice_l2_wb_ready,
  output nb_wb_msg_t l2_slice_wb_msg,

  output logic           l2_slice_snprsp_valid,
  input  logic           slice_l2_snprsp_ready,
  output nb_snprsp_msg_t l2_slice_snprsp_msg,

  output logic        l2_slice_ack_valid,
  input  logic        slice_l2_ack_ready,
  output nb_ack_msg_t l2_slice_ack_msg,

  input  logic        slice_l2_snp_valid,
  output logic        l2_slice_snp_ready,
  input  nb_snp_msg_t slice_l2_snp_msg,

  input  logic        slice_l2_rsp_valid,
  output logic        l2_slice_rsp_ready,
  input  nb_rsp_msg_t slice_l2_rsp_msg,

  input  logic        slice_l2_dat_valid,
  output logic        l2_slice_dat_ready,
  input  nb_dat_msg_t slice_l2_dat_msg,

  input logic slice_l2_credit_valid,

  input logic                    slice_l2_verdict_valid,
  input logic [NB_VERDICT_W-1:0] slice_l2_verdict
);

  localparam int TXNS = 1 << NB_TXN_W;
  localparam int REQ_CREDITS = 2;
  localparam int LINE_W = 512;

  typedef logic [LINE_W-1:0] line_data_t;

  typedef enum int {
    ACC_LOAD,
    ACC_STORE,
    ACC_PREFETCH,
    ACC_ATOMIC
  } access_e;

  typedef enum int {
    TXN_FREE,
    TXN_READ,
    TXN_WB
  } txn_kind_e;

  typedef struct {
    nb_mesi_e        state;
    line_data_t      data;
    logic [1:0]      poison;
    logic            prefetch;
    logic            demand_hit;
    logic            c4;
    longint unsigned used;
  } line_t;

  typedef struct {
    txn_kind_e       kind;
    nb_req_op_e      op;
    nb_line_addr_t   line;
    access_e access;
    nb_addr_t        addr;
    logic [63:0]     value;
    nb_amo_op_e      amo_op;
    logic            amo_dword;
    logic            sent;
    int              beats;
    nb_dat_msg_t     head;
    line_data_t      data;
    logic [1:0]      poison;
    logic            done;
    logic [63:0]     result;
    logic            result_poison;
    logic            error;
  } txn_t;

  typedef struct {
    nb_mesi_e   state;
    line_data_t data;
    logic [1:0] poison;
    nb_class_e  cls;
    logic       dead;
    nb_wb_op_e  op;
    int         txn;
    logic       sent;
  } evict_t;

  typedef struct {
    nb_snp_msg_t     msg;
    longint unsigned due;
  } snoop_t;

  typedef struct {
    nb_ack_msg_t   msg;
    nb_line_addr_t line;
  } ack_t;

  // Knobs
  int unsigned                        capacity = 64;
  bit                                 obey_verdicts = 1'b1;
  int unsigned                        snoop_delay_min = 0;
  int unsigned                        snoop_delay_max = 0;
  int unsigned                        snp_stall_pct = 0;
  int unsigned                        rsp_stall_pct = 0;
  int unsigned                        dat_stall_pct = 0;
  int unsigned                        max_outstanding = 8;
  nb_part_t                           partition = '0;
  bit                                 serial = 1'b0;
  int unsigned                        workers = 4;
  int unsigned                        prefetch_pct = 5;
  int unsigned                        evict_pct = 3;
  int unsigned                        atomic_pct = 0;
  // +req_noise fills the fields that reads and Upgrades leave undefined
  // (atomic fields, address bits [5:0]) with random values
  bit                                 req_noise = $test$plusargs("req_noise");

  // Breaks of eviction rule 7, for tests of what the slice does with them
  bit                                 dead_in_sample_sets = 1'b0;
  bit                                 dead_clean_as_writeback = 1'b0;

  // State
  line_t                              lines                [nb_line_addr_t];
  evict_t                             evbuf                [nb_line_addr_t];
  txn_t                               txns                 [          TXNS];
  int                                 line_txn             [nb_line_addr_t];
  int                                 ack_pending          [nb_line_addr_t];
  int                                 outstanding;
  int                                 pending_fills;
  int                                 credits;
  logic            [NB_VERDICT_W-1:0] verdict;
  longint unsigned                    cycle;
  longint unsigned                    use_stamp;
  int unsigned                        epoch;
  int                                 dat_open_txn;
  int                                 wb_txn_next;

  nb_req_msg_t                        req_q                [             $];
  nb_wb_msg_t                         wb_q                 [             $];
  nb_snprsp_msg_t                     snprsp_q             [             $];
  ack_t                               ack_q                [             $];
  snoop_t                             snoop_q              [             $];

  // Counters for the end-of-test summary
  int unsigned                        stat_loads;
  int unsigned                        stat_stores;
  int unsigned                        stat_hits;
  int unsigned                        stat_misses;
  int unsigned                        stat_upgrades;
  int unsigned                        stat_atomics;
  int unsigned                        stat_writebacks;
  int unsigned                        stat_notices;
  int unsigned                        stat_dead;
  int unsigned                        stat_snoops;
  int unsigned                        stat_snoop_data;
  int unsigned                        stat_verdicts;

  // Helpers

  function automatic void error(input nb_line_addr_t line, input string what);
    u_sb.sb_error($sformatf("L2 core %0d line 0x%011h", CORE, line), what);
  endfunction

  function automatic void core_error(input string what);
    u_sb.sb_error($sformatf("L2 core %0d", CORE), what);
  endfunction

  function automatic nb_line_addr_t line_of(input nb_addr_t addr);
    return addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
  endfunction

  // Address bits [13:8] repeat bits [7:6], at both sizes
  function automatic bit in_sample_set(input nb_line_addr_t line);
    return line[7:2] == {3{line[1:0]}};
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic nb_class_e class_of(input line_t entry);
    if (entry.c4) return NB_CLASS_C4;
    if (entry.demand_hit) return NB_CLASS_C3;
    if (entry.prefetch) return NB_CLASS_C0;
    if (entry.state == NB_MESI_M) return NB_CLASS_C2;
    return NB_CLASS_C1;
  endfunction

  function automatic txn_t empty_txn();
    txn_t t;
    t.kind          = TXN_FREE;
    t.op            = NB_REQ_READ_SHARED;
    t.line          = '0;
    t.access        = ACC_LOAD;
    t.addr          = '0;
    t.value         = '0;
    t.amo_op        = NB_AMO_ADD;
    t.amo_dword     = 1'b0;
    t.sent          = 1'b0;
    t.beats         = 0;
    t.head          = '0;
    t.data          = '0;
    t.poison        = '0;
    t.done          = 1'b0;
    t.result        = '0;
    t.result_poison = 1'b0;
    t.error         = 1'b0;
    return t;
  endfunction

  function automatic int free_txn();
    for (int i = 0; i < TXNS; i++) begin
      int t = (wb_txn_next + i) % TXNS;
      if (txns[t].kind == TXN_FREE) begin
        wb_txn_next = (t + 1) % TXNS;
        return t;
      end
    end
    return -1;
  endfunction

  function automatic int live_txns();
    int n = 0;
    for (int i = 0; i < TXNS; i++) if (txns[i].kind != TXN_FREE) n++;
    return n;
  endfunction

  function automatic bit idle();
    return live_txns() == 0 && evbuf.size() == 0 && req_q.size() == 0 && wb_q.size() == 0 &&
        snprsp_q.size() == 0 && ack_q.size() == 0 && snoop_q.size() == 0 &&
        !l2_slice_req_valid && !l2_slice_wb_valid && !l2_slice_snprsp_valid &&
        !l2_slice_ack_valid;
  endfunction

  function automatic logic [63:0] word_of(input line_data_t data, input nb_addr_t addr);
    return data[64*addr[5:3]+:64];
  endfunction

  // Eviction

  // Sends the line's eviction message and moves it to the eviction buffer.
  // Returns 0 when no transaction ID is free.
  function automatic bit evict_now(input nb_line_addr_t line);
    line_t      entry;
    evict_t     ev;
    nb_wb_msg_t flit;
    int         t;
    bit         dead;
    bit         sample;

    if (!lines.exists(line) || line_txn.exists(line) || evbuf.exists(line)) return 1'b1;
    t = free_txn();
    if (t < 0) return 1'b0;
    entry  = lines[line];
    sample = in_sample_set(line);
    ev.cls = class_of(entry);
    dead   = obey_verdicts && (!sample || dead_in_sample_sets) && ev.cls != NB_CLASS_C4 &&
             verdict[4*CORE+int'(ev.cls)];

    if (entry.state == NB_MESI_M) ev.op = NB_WB_WRITE_BACK;
    else if (ev.cls == NB_CLASS_C4 || (dead && !dead_clean_as_writeback)) ev.op = NB_WB_EVICT_NOTICE;
    else ev.op = NB_WB_WRITE_BACK;

    ev.state     = entry.state;
    ev.data      = entry.data;
    ev.poison    = entry.poison;
    ev.dead      = dead;
    ev.txn       = t;
    ev.sent      = 1'b0;

    txns[t]      = empty_txn();
    txns[t].kind = TXN_WB;
    txns[t].line = line;

    flit.core    = nb_core_t'(CORE);
    flit.txn     = nb_txn_t'(t);
    flit.op      = ev.op;
    flit.line    = line;
    flit.dirty   = entry.state == NB_MESI_M;
    flit.cls     = ev.cls;
    flit.dead    = dead;
    flit.part    = partition;
    if (ev.op == NB_WB_EVICT_NOTICE) begin
      flit.data   = '0;
      flit.poison = 1'b0;
      flit.last   = 1'b1;
      wb_q.push_back(flit);
      stat_notices++;
    end else begin
      flit.data   = entry.data[255:0];
      flit.poison = entry.poison[0];
      flit.last   = 1'b0;
      wb_q.push_back(flit);
      flit.data   = entry.data[511:256];
      flit.poison = entry.poison[1];
      flit.last   = 1'b1;
      wb_q.push_back(flit);
      stat_writebacks++;
    end
    if (dead) stat_dead++;

    evbuf[line] = ev;
    lines.delete(line);
    u_sb.sb_state(CORE, line, NB_MESI_I);
    return 1'b1;
  endfunction

  // Least recently used line with no request of its own
  function automatic bit pick_victim(output nb_line_addr_t victim);
    longint unsigned oldest = '1;
    bit found = 1'b0;
    foreach (lines[l]) begin
      if (!line_txn.exists(l) && lines[l].used < oldest) begin
        oldest = lines[l].used;
        victim = l;
        found  = 1'b1;
      end
    end
    return found;
  endfunction

  // Request issue

  function automatic int start_request(
      input nb_req_op_e op, input access_e access, input nb_addr_t addr, input logic [63:0] value,
      input nb_amo_op_e amo_op, input logic amo_dword, input logic [63:0] amo_compare);
    nb_req_msg_t   msg;
    nb_line_addr_t line = line_of(addr);
    int            t = free_txn();

    if (t < 0) return -1;
    txns[t]           = empty_txn();
    txns[t].kind      = TXN_READ;
    txns[t].op        = op;
    txns[t].line      = line;
    txns[t].access    = access;
    txns[t].addr      = addr;
    txns[t].value     = value;
    txns[t].amo_op    = amo_op;
    txns[t].amo_dword = amo_dword;
    line_txn[line]    = t;
    outstanding++;
    if (op != NB_REQ_UPGRADE && op != NB_REQ_ATOMIC) pending_fills++;

    msg.core        = nb_core_t'(CORE);
    msg.txn         = nb_txn_t'(t);
    msg.op          = op;
    msg.addr        = (op == NB_REQ_ATOMIC) ? addr : {line, 6'd0};
    msg.part        = partition;
    msg.amo_op      = (op == NB_REQ_ATOMIC) ? amo_op : NB_AMO_ADD;
    msg.amo_dword   = (op == NB_REQ_ATOMIC) ? amo_dword : 1'b0;
    msg.amo_operand = (op == NB_REQ_ATOMIC) ? value : '0;
    msg.amo_compare = (op == NB_REQ_ATOMIC) ? amo_compare : '0;
    if (req_noise && op != NB_REQ_ATOMIC) begin
      msg.addr[NB_LINE_OFFSET_W-1:0] = NB_LINE_OFFSET_W'($urandom());
      msg.amo_op                     = nb_amo_op_e'($urandom_range(7, 0));
      msg.amo_dword                  = 1'($urandom());
      msg.amo_operand                = {$urandom(), $urandom()};
      msg.amo_compare                = {$urandom(), $urandom()};
    end
    req_q.push_back(msg);

    if (op == NB_REQ_ATOMIC) begin
      u_sb.sb_atomic_issue(CORE, t, addr, amo_op, amo_dword, value, amo_compare);
    end
    return t;
  endfunction

  // Finishes a line access on a line this core holds
  function automatic void apply_access(input nb_line_addr_t line, input access_e access,
                                       input nb_addr_t addr, input logic [63:0] value,
                                       output logic [63:0] result, output logic poison);
    result = '0;
    poison = 1'b0;
    lines[line].used = ++use_stamp;
    case (access)
      ACC_LOAD: begin
        result = word_of(lines[line].data, addr);
        poison = lines[line].poison[addr[5]];
        u_sb.sb_load(CORE, addr, result, poison);
      end
      ACC_STORE: begin
        if (lines[line].state == NB_MESI_S || lines[line].state == NB_MESI_I) begin
          error(line, $sformatf("store applied in state %s", lines[line].state.name()));
        end
        lines[line].state = NB_MESI_M;
        lines[line].data[64*addr[5:3]+:64] = value;
        u_sb.sb_store(CORE, addr, value);
      end
      default: ;
    endcase
  endfunction

  // One load, store or prefetch from the core. Returns when it is done in the L2.
  task automatic access_line(input access_e access, input nb_addr_t addr, input logic [63:0] value,
                             output logic [63:0] result, output logic poison);
    nb_line_addr_t line = line_of(addr);
    int unsigned   my_epoch = epoch;
    int            t;

    result = 'x;
    poison = 1'b1;
    if (addr[2:0] != 3'd0) begin
      error(line, $sformatf("unaligned access 0x%012h from the test", addr));
      return;
    end
    if (access == ACC_LOAD) stat_loads++;
    if (access == ACC_STORE) stat_stores++;

    forever begin
      if (epoch != my_epoch) return;
      if (!rst_n || line_txn.exists(line) || evbuf.exists(line)) begin
        @(posedge clk);
        continue;
      end

      // Hit
      if (lines.exists(line) && (access != ACC_STORE || lines[line].state != NB_MESI_S)) begin
        if (access != ACC_PREFETCH) begin
          lines[line].demand_hit = 1'b1;
          stat_hits++;
        end
        apply_access(line, access, addr, value, result, poison);
        return;
      end

      // Miss or upgrade
      if (outstanding >= int'(max_outstanding)) begin
        @(posedge clk);
        continue;
      end
      if (lines.exists(line)) begin
        lines[line].demand_hit = 1'b1;
        t = start_request(NB_REQ_UPGRADE, access, addr, value, NB_AMO_ADD, 1'b0, '0);
        if (t >= 0) stat_upgrades++;
      end else begin
        if (lines.size() + pending_fills >= int'(capacity)) begin
          nb_line_addr_t victim;
          if (!pick_victim(victim) || !evict_now(victim)) @(posedge clk);
          continue;
        end
        if (serial && evbuf.size() != 0) begin
          @(posedge clk);
          continue;
        end
        t = start_request(
            access == ACC_STORE ? NB_REQ_READ_UNIQUE : NB_REQ_READ_SHARED,
            access,
            addr,
            value,
            NB_AMO_ADD,
            1'b0,
            '0
        );
        if (t >= 0) stat_misses++;
      end
      if (t < 0) begin
        @(posedge clk);
        continue;
      end

      while (!txns[t].done && epoch == my_epoch) @(posedge clk);
      if (epoch != my_epoch) return;
      result = txns[t].result;
      poison = txns[t].result_poison;
      txns[t].kind = TXN_FREE;
      return;
    end
  endtask

  task automatic atomic_op(input nb_addr_t addr, input nb_amo_op_e op, input logic dword,
                           input logic [63:0] operand, input logic [63:0] compare,
                           output logic [63:0] old_value, output logic err);
    nb_line_addr_t line = line_of(addr);
    int unsigned   my_epoch = epoch;
    int            t;

    old_value = 'x;
    err = 1'b1;
    stat_atomics++;
    forever begin
      if (epoch != my_epoch) return;
      if (!rst_n || line_txn.exists(
              line
          ) || evbuf.exists(
              line
          ) || outstanding >= int'(max_outstanding)) begin
        @(posedge clk);
        continue;
      end
      t = start_request(NB_REQ_ATOMIC, ACC_ATOMIC, addr, operand, op, dword, compare);
      if (t < 0) begin
        @(posedge clk);
        continue;
      end
      while (!txns[t].done && epoch == my_epoch) @(posedge clk);
      if (epoch != my_epoch) return;
      old_value = txns[t].result;
      err = txns[t].error;
      txns[t].kind = TXN_FREE;
      return;
    end
  endtask

  task automatic evict_line(input nb_addr_t addr);
    nb_line_addr_t line = line_of(addr);
    int unsigned   my_epoch = epoch;
    forever begin
      if (epoch != my_epoch || !lines.exists(line)) return;
      if (rst_n && !line_txn.exists(line) && evict_now(line)) return;
      @(posedge clk);
    end
  endtask

  // Evicts every line, then waits for every WbAck
  task automatic flush_all();
    int unsigned my_epoch = epoch;
    forever begin
      nb_line_addr_t victims[$];
      if (epoch != my_epoch) return;
      foreach (lines[l]) if (!line_txn.exists(l)) victims.push_back(l);
      foreach (victims[i]) if (!evict_now(victims[i])) break;
      if (lines.size() == 0 && evbuf.size() == 0) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    while (rst_n && !idle()) @(posedge clk);
  endtask

  // Response handling

  function automatic void finish_fill(input int t);
    nb_line_addr_t        line = txns[t].line;
    line_t                entry;
    ack_t                 ack;
    logic          [63:0] result;
    logic                 poison;

    if (lines.exists(line)) begin
      error(line, $sformatf(
            "%s answered with data while the line is still held in %s",
            txns[t].op.name(),
            lines[line].state.name()
            ));
    end
    entry.state      = txns[t].head.state;
    entry.data       = txns[t].data;
    entry.poison     = txns[t].poison;
    entry.prefetch   = txns[t].access == ACC_PREFETCH;
    entry.demand_hit = 1'b0;
    entry.c4         = txns[t].head.c4;
    entry.used       = ++use_stamp;
    lines[line]      = entry;
    u_sb.sb_fill(CORE, line, entry.state, entry.data, entry.poison);

    ack.msg.core = nb_core_t'(CORE);
    ack.msg.trk  = txns[t].head.trk;
    ack.line     = line;
    ack_q.push_back(ack);
    ack_pending[line] = ack_pending.exists(line) ? ack_pending[line] + 1 : 1;

    apply_access(line, txns[t].access, txns[t].addr, txns[t].value, result, poison);
    txns[t].result        = result;
    txns[t].result_poison = poison;
    txns[t].done          = 1'b1;
    line_txn.delete(line);
    outstanding--;
    if (txns[t].op != NB_REQ_UPGRADE) pending_fills--;
  endfunction

  function automatic void take_dat(input nb_dat_msg_t msg);
    int            t = int'(msg.txn);
    nb_line_addr_t line = txns[t].line;

    if (int'(msg.core) != CORE) error(line, $sformatf("DAT for core %0d routed here", msg.core));
    if (txns[t].kind != TXN_READ || !txns[t].sent || txns[t].done) begin
      error(line, $sformatf("DAT for txn %0d, which has no request outstanding", t));
      return;
    end
    if (dat_open_txn >= 0 && dat_open_txn != t) begin
      error(line, $sformatf("DAT for txn %0d interleaved with the line of txn %0d", t, dat_open_txn
            ));
    end

    if (msg.op == NB_DAT_ATOMIC) begin
      if (txns[t].op != NB_REQ_ATOMIC) begin
        error(line, $sformatf("atomic DAT for a %s", txns[t].op.name()));
        return;
      end
      if (!msg.last) error(line, "atomic DAT without last");
      if (msg.state != NB_MESI_I) error(line, $sformatf("atomic DAT state %s", msg.state.name()));
      if (!txns[t].amo_dword && msg.data[63:32] != '0) begin
        error(line, "32-bit atomic result not zero-extended");
      end
      if (msg.data[255:64] != '0) error(line, "atomic result with data above bit 63");
      if (msg.c4) error(line, "atomic result with c4 set");
      txns[t].result        = msg.data[63:0];
      txns[t].result_poison = msg.poison;
      txns[t].error         = 1'b0;
      txns[t].done          = 1'b1;
      line_txn.delete(line);
      outstanding--;
      u_sb.sb_atomic_done(CORE, t, msg.data[63:0], msg.poison, 1'b0);
      return;
    end

    if (txns[t].op == NB_REQ_ATOMIC) begin
      error(line, "line DAT for an atomic");
      return;
    end
    if (txns[t].beats == 0) begin
      if (msg.last) error(line, "DAT beat 0 with last set");
      if (msg.state == NB_MESI_I) error(line, "DAT granted state I");
      if (txns[t].op != NB_REQ_READ_SHARED && msg.state == NB_MESI_S) begin
        error(line, $sformatf("%s granted S", txns[t].op.name()));
      end
      txns[t].head        = msg;
      txns[t].data[255:0] = msg.data;
      txns[t].poison[0]   = msg.poison;
      txns[t].beats       = 1;
      dat_open_txn        = t;
      return;
    end

    if (!msg.last) error(line, "DAT beat 1 without last");
    if (msg.trk != txns[t].head.trk || msg.state != txns[t].head.state ||
        msg.c4 != txns[t].head.c4 || msg.op != txns[t].head.op) begin
      error(line, "DAT header differs between beats");
    end
    txns[t].data[511:256] = msg.data;
    txns[t].poison[1]     = msg.poison;
    txns[t].beats         = 2;
    dat_open_txn          = -1;
    finish_fill(t);
  endfunction

  function automatic void take_rsp(input nb_rsp_msg_t msg);
    int                   t = int'(msg.txn);
    nb_line_addr_t        line = txns[t].line;
    ack_t                 ack;
    logic          [63:0] result;
    logic                 poison;

    if (int'(msg.core) != CORE) error(line, $sformatf("RSP for core %0d routed here", msg.core));
    case (msg.op)
      NB_RSP_WB_ACK: begin
        if (txns[t].kind != TXN_WB) begin
          error(line, $sformatf("WbAck for txn %0d, which has no eviction outstanding", t));
          return;
        end
        if (msg.trk != '0 || msg.dirty) begin
          error(line, $sformatf("WbAck with trk %0d dirty %0d", msg.trk, msg.dirty));
        end
        if (!evbuf.exists(line) || !evbuf[line].sent) begin
          error(line, "WbAck before the whole eviction message was accepted");
        end
        evbuf.delete(line);
        txns[t].kind = TXN_FREE;
      end
      NB_RSP_UPGRADE_GRANT: begin
        if (txns[t].kind != TXN_READ || txns[t].op != NB_REQ_UPGRADE || !txns[t].sent ||
            txns[t].done) begin
          error(line, $sformatf("UpgradeGrant for txn %0d, which has no Upgrade outstanding", t));
          return;
        end
        if (!lines.exists(line) || lines[line].state != NB_MESI_S) begin
          error(line, "UpgradeGrant after the shared copy was invalidated");
          return;
        end
        lines[line].state = msg.dirty ? NB_MESI_M : NB_MESI_E;
        u_sb.sb_upgrade(CORE, line, lines[line].state);
        ack.msg.core = nb_core_t'(CORE);
        ack.msg.trk  = msg.trk;
        ack.line     = line;
        ack_q.push_back(ack);
        ack_pending[line] = ack_pending.exists(line) ? ack_pending[line] + 1 : 1;
        apply_access(line, txns[t].access, txns[t].addr, txns[t].value, result, poison);
        txns[t].result = result;
        txns[t].done   = 1'b1;
        line_txn.delete(line);
        outstanding--;
      end
      NB_RSP_ERROR: begin
        if (txns[t].kind != TXN_READ || txns[t].op != NB_REQ_ATOMIC || !txns[t].sent ||
            txns[t].done) begin
          error(line, $sformatf("error response for txn %0d, which has no atomic outstanding", t));
          return;
        end
        txns[t].error = 1'b1;
        txns[t].done  = 1'b1;
        line_txn.delete(line);
        outstanding--;
        u_sb.sb_atomic_done(CORE, t, '0, 1'b0, 1'b1);
      end
      default: error(line, $sformatf("RSP with opcode %0d", msg.op));
    endcase
  endfunction

  // Snoops are checked when they arrive and answered after their delay
  function automatic void take_snoop(input nb_snp_msg_t msg);
    snoop_t entry;
    if (int'(msg.core) != CORE)
      error(msg.line, $sformatf("SNP for core %0d routed here", msg.core));
    if (ack_pending.exists(msg.line)) begin
      error(msg.line, "snoop before this core's CompAck for the line was accepted");
    end
    if (line_txn.exists(msg.line) && txns[line_txn[msg.line]].beats != 0) begin
      error(msg.line, "snoop between the two DAT beats of this core's fill");
    end
    stat_snoops++;
    entry.msg = msg;
    entry.due = cycle + pick(snoop_delay_min, snoop_delay_max);
    snoop_q.push_back(entry);
  endfunction

  function automatic void answer_snoop(input nb_snp_msg_t msg);
    nb_snprsp_msg_t       flit;
    nb_line_addr_t        line = msg.line;
    line_data_t           data = '0;
    logic           [1:0] poison = '0;

    flit.core         = nb_core_t'(CORE);
    flit.trk          = msg.trk;
    flit.final_shared = 1'b0;
    flit.has_data     = 1'b0;
    flit.dirty        = 1'b0;

    if (lines.exists(line)) begin
      nb_mesi_e state = lines[line].state;
      if (state == NB_MESI_S) begin
        if (msg.op == NB_SNP_SHARED) flit.final_shared = 1'b1;
      end else begin
        flit.has_data     = 1'b1;
        flit.dirty        = state == NB_MESI_M;
        flit.final_shared = msg.op == NB_SNP_SHARED;
        data              = lines[line].data;
        poison            = lines[line].poison;
      end
      if (flit.final_shared) begin
        if (state != NB_MESI_S) begin
          lines[line].state = NB_MESI_S;
          u_sb.sb_state(CORE, line, NB_MESI_S);
        end
      end else begin
        lines.delete(line);
        u_sb.sb_state(CORE, line, NB_MESI_I);
      end
    end else if (evbuf.exists(line)) begin
      if (evbuf[line].state != NB_MESI_S) begin
        flit.has_data = 1'b1;
        flit.dirty    = evbuf[line].state == NB_MESI_M;
        data          = evbuf[line].data;
        poison        = evbuf[line].poison;
      end
    end

    if (flit.has_data) begin
      stat_snoop_data++;
      flit.data   = data[255:0];
      flit.poison = poison[0];
      flit.last   = 1'b0;
      snprsp_q.push_back(flit);
      flit.data   = data[511:256];
      flit.poison = poison[1];
    end else begin
      flit.data   = '0;
      flit.poison = 1'b0;
    end
    flit.last = 1'b1;
    snprsp_q.push_back(flit);
  endfunction


  // Commands from the cluster, run by one process each
  typedef struct {
    int          id;
    string       kind;
    nb_addr_t    addr;
    logic [63:0] value;
    nb_amo_op_e  op;
    logic        dword;
    logic [63:0] compare;
    int          count;
    int          lines_used;
    int          store_pct;
    int          seed;
  } command_t;

  typedef struct {
    logic [63:0] value;
    logic        flag;
  } result_t;

  command_t commands[$];
  result_t  results [int];

  function automatic void post_command(
      input int id, input string kind, input nb_addr_t addr, input logic [63:0] value,
      input nb_amo_op_e op, input logic dword, input logic [63:0] compare, input int count,
      input int lines_used, input int store_pct, input int seed);
    command_t c;
    c.id         = id;
    c.kind       = kind;
    c.addr       = addr;
    c.value      = value;
    c.op         = op;
    c.dword      = dword;
    c.compare    = compare;
    c.count      = count;
    c.lines_used = lines_used;
    c.store_pct  = store_pct;
    c.seed       = seed;
    commands.push_back(c);
  endfunction

  // Results of the model's own commands by ID, and of the cluster's in order
  result_t finished   [$];
  int      finished_id[$];

  function automatic void take_result(input int id, output logic [63:0] value, output logic flag,
                                      output bit done);
    done = results.exists(id);
    if (!done) return;
    value = results[id].value;
    flag  = results[id].flag;
    results.delete(id);
  endfunction

  function automatic void pop_finished(output int id, output logic [63:0] value, output logic flag,
                                       output bit got);
    got = finished.size() != 0;
    if (!got) return;
    id    = finished_id.pop_front();
    value = finished[0].value;
    flag  = finished[0].flag;
    void'(finished.pop_front());
  endfunction

  initial begin
    forever begin
      while (commands.size() == 0) @(posedge clk);
      begin
        automatic command_t next = commands.pop_front();
        fork
          begin
            logic [63:0] value;
            logic        flag;
            run_command(next.kind, next.addr, next.value, next.op, next.dword, next.compare,
                        next.count, next.lines_used, next.store_pct, next.seed, value, flag);
            if (next.id < 0) begin
              results[next.id] = '{value: value, flag: flag};
            end else begin
              finished.push_back('{value: value, flag: flag});
              finished_id.push_back(next.id);
            end
          end
        join_none
      end
    end
  end

  task automatic run_command(input string kind, input nb_addr_t addr, input logic [63:0] value,
                             input nb_amo_op_e op, input logic dword, input logic [63:0] compare,
                             input int count, input int lines_used, input int store_pct,
                             input int seed, output logic [63:0] result, output logic flag);
    access_e access;
    result = '0;
    flag   = 1'b0;
    case (kind)
      "load", "store", "prefetch": begin
        access = kind == "load" ? ACC_LOAD : kind == "store" ? ACC_STORE : ACC_PREFETCH;
        access_line(access, addr, value, result, flag);
      end
      "atomic":  atomic_op(addr, op, dword, value, compare, result, flag);
      "evict":   evict_line(addr);
      "flush":   flush_all();
      "traffic": random_traffic(count, addr, lines_used, store_pct, seed);
      default:   core_error($sformatf("unknown command %s", kind));
    endcase
    if (serial) wait_idle();
  endtask

  // Every credit is back once nothing is outstanding, because the slice returns
  // it before it answers
  function automatic void check_credits();
    if (rst_n && idle() && credits != REQ_CREDITS) begin
      core_error($sformatf("%0d REQ credits held while idle", credits));
    end
  endfunction

  function automatic void idle_now(output bit result);
    result = !rst_n || (idle() && commands.size() == 0 && finished.size() == 0);
  endfunction

  function automatic void holds(input nb_addr_t addr, output nb_mesi_e state);
    nb_line_addr_t line = line_of(addr);
    state = lines.exists(line) ? lines[line].state : NB_MESI_I;
  endfunction

  function automatic void held_lines(output int count);
    count = 0;
    foreach (lines[line]) if (lines[line].state != NB_MESI_I) count++;
  endfunction

  function automatic void set_snoop_delay(input int low, input int high);
    snoop_delay_min = low;
    snoop_delay_max = high;
  endfunction

  // Held snoops fall due at once
  function automatic void release_snoops();
    foreach (snoop_q[i]) if (snoop_q[i].due > cycle) snoop_q[i].due = cycle;
  endfunction

  function automatic void held_snoops(output int count);
    count = snoop_q.size();
  endfunction

  function automatic void set_backpressure(input int snp_pct, input int rsp_pct, input int dat_pct);
    snp_stall_pct = snp_pct;
    rsp_stall_pct = rsp_pct;
    dat_stall_pct = dat_pct;
  endfunction

  function automatic void set_capacity(input int count);
    capacity = count < 1 ? 1 : count;
  endfunction

  function automatic void set_obey_verdicts(input bit on);
    obey_verdicts = on;
  endfunction

  // A test can make this L2 act on a vector of its own until the next pulse
  function automatic void set_verdict(input logic [NB_VERDICT_W-1:0] vector);
    verdict = vector;
  endfunction

  function automatic void set_partition(input nb_part_t part);
    partition = part;
  endfunction

  function automatic void set_outstanding(input int limit);
    max_outstanding = limit < 1 ? 1 : limit;
  endfunction

  function automatic void set_traffic_mix(input int prefetch, input int evict, input int atomic);
    prefetch_pct = prefetch;
    evict_pct    = evict;
    atomic_pct   = atomic;
  endfunction

  function automatic void set_serial(input bit on);
    serial = on;
  endfunction

  function automatic void set_rule_breaks(input bit in_sample_sets, input bit clean_as_writeback);
    dead_in_sample_sets     = in_sample_sets;
    dead_clean_as_writeback = clean_as_writeback;
  endfunction

  function automatic void summary();
    $display(
        "[%0t] L2 core %2d: %0d loads %0d stores %0d hits %0d misses %0d upgrades %0d atomics, %0d WriteBacks %0d EvictNotices (%0d dead), %0d snoops (%0d with data), %0d verdicts, %0d lines held",
        $time, CORE, stat_loads, stat_stores, stat_hits, stat_misses, stat_upgrades, stat_atomics,
        stat_writebacks, stat_notices, stat_dead, stat_snoops, stat_snoop_data, stat_verdicts,
        lines.size());
  endfunction

  // Random traffic

  function automatic logic [63:0] xorshift(input logic [63:0] x);
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  endfunction

  // The worker queues its operations as commands, so that the access tasks are
  // expanded only in the command process.
  int local_command_next;

  task automatic traffic_worker(input int ops, input nb_addr_t base, input int count,
                                input int store_pct, input logic [63:0] seed);
    logic [63:0] rng = seed == '0 ? 64'h9E37_79B9_7F4A_7C15 : seed;
    for (int i = 0; i < ops; i++) begin
      nb_addr_t           addr;
      int unsigned        roll;
      string              kind;
      logic               dword;
      logic        [63:0] value;
      logic        [63:0] compare;
      logic               flag;
      bit                 done;
      int                 id;
      rng     = xorshift(rng);
      addr    = base + nb_addr_t'(64 * (rng[31:0] % count)) + nb_addr_t'(8 * rng[34:32]);
      roll    = rng[63:40] % 100;
      dword   = 1'b1;
      compare = '0;
      if (roll < atomic_pct) begin
        kind  = "atomic";
        dword = rng[35];
        if (!dword) addr = addr + nb_addr_t'(4 * rng[36]);
        rng     = xorshift(rng);
        compare = rng[3] ? rng : '0;
      end else if (roll < atomic_pct + evict_pct) begin
        kind = "evict";
      end else if (roll < atomic_pct + evict_pct + prefetch_pct) begin
        kind = "prefetch";
      end else begin
        rng  = xorshift(rng);
        kind = rng[6:0] % 100 < store_pct ? "store" : "load";
      end
      value = xorshift(rng);
      id    = --local_command_next;
      post_command(id, kind, addr, value, nb_amo_op_e'(rng[2:0] % 7), dword, compare, 0, 0, 0, 0);
      done = 1'b0;
      while (!done) begin
        @(posedge clk);
        take_result(id, value, flag, done);
      end
    end
  endtask

  task automatic random_traffic(input int ops, input nb_addr_t base, input int count,
                                input int store_pct, input int seed);
    int parts = serial ? 1 : int'(workers);
    if (count < 1) count = 1;
    for (int w = 0; w < parts; w++) begin
      fork
        automatic int id = w;
        automatic int share = ops / parts + (w < ops % parts ? 1 : 0);
        traffic_worker(share, base, count, store_pct,
                       {32'(seed), 16'(CORE), 16'(id)} ^ 64'hD1B5_4A32_D192_ED03);
      join_none
    end
    wait fork;
  endtask

  // Channel drivers and receivers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_slice_req_valid    <= 1'b0;
      l2_slice_wb_valid     <= 1'b0;
      l2_slice_snprsp_valid <= 1'b0;
      l2_slice_ack_valid    <= 1'b0;
      l2_slice_snp_ready    <= 1'b0;
      l2_slice_rsp_ready    <= 1'b0;
      l2_slice_dat_ready    <= 1'b0;
      l2_slice_req_msg      <= '0;
      l2_slice_wb_msg       <= '0;
      l2_slice_snprsp_msg   <= '0;
      l2_slice_ack_msg      <= '0;
      if (lines.size() != 0 || live_txns() != 0 || evbuf.size() != 0 || req_q.size() != 0 ||
          wb_q.size() != 0) begin
        epoch++;
      end
      lines.delete();
      evbuf.delete();
      line_txn.delete();
      ack_pending.delete();
      foreach (txns[i]) txns[i] = empty_txn();
      req_q.delete();
      wb_q.delete();
      snprsp_q.delete();
      ack_q.delete();
      snoop_q.delete();
      outstanding   = 0;
      pending_fills = 0;
      credits       = REQ_CREDITS;
      verdict       = '0;
      dat_open_txn  = -1;
    end else begin
      cycle++;

      // Outgoing handshakes from the previous cycle
      if (l2_slice_req_valid && slice_l2_req_ready) begin
        txns[int'(req_q[0].txn)].sent = 1'b1;
        void'(req_q.pop_front());
        credits--;
      end
      if (l2_slice_wb_valid && slice_l2_wb_ready) begin
        automatic nb_wb_msg_t flit = wb_q.pop_front();
        if (flit.last && evbuf.exists(flit.line)) evbuf[flit.line].sent = 1'b1;
      end
      if (l2_slice_snprsp_valid && slice_l2_snprsp_ready) void'(snprsp_q.pop_front());
      if (l2_slice_ack_valid && slice_l2_ack_ready) begin
        automatic ack_t ack = ack_q.pop_front();
        if (--ack_pending[ack.line] == 0) ack_pending.delete(ack.line);
      end

      // Incoming
      if (slice_l2_credit_valid) begin
        credits++;
        if (credits > REQ_CREDITS) begin
          core_error("REQ credit returned with no request in the slice");
          credits = REQ_CREDITS;
        end
      end
      if (slice_l2_verdict_valid) begin
        verdict = slice_l2_verdict;
        stat_verdicts++;
      end
      if (slice_l2_snp_valid && l2_slice_snp_ready) take_snoop(slice_l2_snp_msg);
      if (slice_l2_rsp_valid && l2_slice_rsp_ready) take_rsp(slice_l2_rsp_msg);
      if (slice_l2_dat_valid && l2_slice_dat_ready) take_dat(slice_l2_dat_msg);

      // Snoop answers in arrival order
      while (snoop_q.size() != 0 && snoop_q[0].due <= cycle) begin
        automatic snoop_t entry = snoop_q.pop_front();
        answer_snoop(entry.msg);
      end

      // Present the next flits
      l2_slice_req_valid <= req_q.size() != 0 && credits > 0;
      if (req_q.size() != 0) l2_slice_req_msg <= req_q[0];
      l2_slice_wb_valid <= wb_q.size() != 0;
      if (wb_q.size() != 0) l2_slice_wb_msg <= wb_q[0];
      l2_slice_snprsp_valid <= snprsp_q.size() != 0;
      if (snprsp_q.size() != 0) l2_slice_snprsp_msg <= snprsp_q[0];
      l2_slice_ack_valid <= ack_q.size() != 0;
      if (ack_q.size() != 0) l2_slice_ack_msg <= ack_q[0].msg;

      l2_slice_snp_ready <= pick(0, 99) >= snp_stall_pct;
      l2_slice_rsp_ready <= pick(0, 99) >= rsp_stall_pct;
      l2_slice_dat_ready <= pick(0, 99) >= dat_stall_pct;
    end
  end

endmodule
