// Transaction-level reference model of the slice, one operation at a time

`ifndef NB_REF_SLICE
`define NB_REF_SLICE u_dut
`endif

module nb_ref_model
  import nb_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) ();

  localparam int LLC_ROWS = LLC_SETS / NB_BANKS;
  localparam int SF_ROWS = 2 * LLC_SETS / NB_BANKS;
  localparam int LLC_WAY_BITS = NB_LLC_ENTRY_W + NB_ENTRY_CHECK_W;
  localparam int SF_WAY_BITS = NB_SF_ENTRY_W + NB_ENTRY_CHECK_W;
  localparam int LLC_ROW_BITS = NB_LLC_WAYS * LLC_WAY_BITS + 3;
  localparam int SF_ROW_BITS = NB_SF_WAYS * SF_WAY_BITS + 3;
  localparam logic [NB_SF_WAYS-1:0] SF_ALL_NRU = '1;

  typedef logic [LLC_ROW_BITS-1:0] llc_row_t;
  typedef logic [SF_ROW_BITS-1:0] sf_row_t;

  typedef enum int {
    OP_READ_SHARED,
    OP_READ_UNIQUE,
    OP_UPGRADE,
    OP_ATOMIC,
    OP_BACK_INVALIDATE,
    OP_IO_WRITE,
    OP_IO_READ
  } op_kind_e;

  typedef enum int {
    EXP_DAT_READ,
    EXP_DAT_ATOMIC,
    EXP_RSP_GRANT,
    EXP_RSP_ERROR,
    EXP_RSP_WB_ACK
  } expect_kind_e;

  typedef struct {
    op_kind_e      kind;
    int            core;
    int            txn;
    nb_line_addr_t line;
    nb_part_t      part;
    nb_snp_op_e    snoop_op;
    nb_core_mask_t snoops_due;
    nb_core_mask_t answers_due;
    int            owner;
    bit            owner_data;
    bit            owner_dirty;
    bit            owner_kept;
    bit            any_dirty;
    bit            maint;
    bit            stash;
    bit            full_write;
    int            response;
  } op_t;

  typedef struct {
    expect_kind_e  kind;
    nb_line_addr_t line;
    int            core;
    int            txn;
    nb_mesi_e      state;
    bit            state_known;
    bit            c4;
    bit            dirty;
    int            op;
  } expect_t;

  // Features that the slice may not have yet
  bit enabled = 1'b0;
  bit learning_on = 1'b0;
  bit bypass_on = 1'b0;
  bit partitions_on = 1'b0;
  bit check_ecc = 1'b1;
  bit compare_llc = 1'b1;
  bit compare_sf = 1'b1;

  // Arrays
  nb_llc_entry_t llc[NB_BANKS][LLC_ROWS][NB_LLC_WAYS];
  nb_sf_entry_t sf[NB_BANKS][SF_ROWS][NB_SF_WAYS];
  int sf_pointer[NB_BANKS];

  // Registers and counters
  logic [15:0] part_mask[NB_PARTS];
  logic [15:0] part_limit[NB_PARTS];
  int unsigned occupancy[NB_PARTS];
  logic [7:0] learn_l[NB_CORES][4];
  logic [7:0] learn_e[NB_CORES][NB_CLASSES];
  logic [6:0] sample_count[NB_CORES];
  logic [NB_VERDICT_W-1:0] verdict;
  int unsigned verdict_count;
  bit static_mode;
  int unsigned static_n;
  int unsigned stat_hits[NB_CLASSES];
  int unsigned stat_allocs[NB_CLASSES];
  int unsigned stat_bypasses[NB_CLASSES];
  int unsigned stat_dead_hints[NB_CLASSES];
  int unsigned memory_writes;

  // Operations and answers in flight
  op_t ops[int];
  int op_next;
  expect_t expects[$];
  logic [NB_VERDICT_W-1:0] verdicts_due[$];
  int trk_op[int];
  bit wb_open;
  bit snprsp_open[NB_CORES];
  bit dat_open;
  nb_mesi_e core_state[nb_line_addr_t][NB_CORES];

  int unsigned mismatches;

  // Observed transfers and test calls are queued and handled by one process of
  // the model, in the order they were made.
  typedef enum int {
    IN_REQ,
    IN_WB,
    IN_SNPRSP,
    IN_ACK,
    IN_SNP,
    IN_RSP,
    IN_DAT,
    IN_VERDICT,
    IN_IO_WRITE,
    IN_IO_READ,
    IN_FLUSH
  } input_kind_e;

  typedef struct {
    input_kind_e             kind;
    nb_req_msg_t             req;
    nb_wb_msg_t              wb;
    nb_snprsp_msg_t          snprsp;
    nb_ack_msg_t             ack;
    nb_snp_msg_t             snp;
    nb_rsp_msg_t             rsp;
    nb_dat_msg_t             dat;
    logic [NB_VERDICT_W-1:0] vector;
    nb_line_addr_t           line;
    bit                      stash;
    nb_part_t                part;
  } input_t;

  input_t inbox[$];
  event inbox_kick;

  string first_mismatch;

  function automatic void fail(input string what);
    mismatches++;
    if (mismatches == 1) first_mismatch = what;
    if (mismatches <= 40) $display("[%0t] ERROR reference model: %s", $time, what);
  endfunction

  // Geometry

  function automatic int bank_of(input nb_line_addr_t line);
    return int'(line[NB_BANK_W-1:0]);
  endfunction

  function automatic int llc_row_of(input nb_line_addr_t line);
    return int'(nb_llc_set_of(line, LLC_SETS) >> NB_BANK_W);
  endfunction

  function automatic int sf_row_of(input nb_line_addr_t line);
    return int'(nb_sf_set_of(line, LLC_SETS) >> NB_BANK_W);
  endfunction

  // Sample sets: address bits [13:8] repeat bits [7:6], at both sizes
  function automatic bit sample (input nb_line_addr_t line);
    return line[7:2] == {3{line[1:0]}};
  endfunction

  function automatic nb_line_addr_t sf_line(input int bank, input int row,
                                            input logic [NB_SF_TAG_W-1:0] tag);
    logic [NB_SF_SET_W-1:0] set = NB_SF_SET_W'(row * NB_BANKS + bank);
    return {tag, set[NB_SF_TAG_LSB-1:0]};
  endfunction

  function automatic int llc_find(input nb_line_addr_t line);
    int b = bank_of(line);
    int r = llc_row_of(line);
    for (int w = 0; w < NB_LLC_WAYS; w++) begin
      if (llc[b][r][w].valid && llc[b][r][w].tag == nb_llc_tag_of(line)) return w;
    end
    return -1;
  endfunction

  function automatic int sf_find(input nb_line_addr_t line);
    int b = bank_of(line);
    int r = sf_row_of(line);
    for (int w = 0; w < NB_SF_WAYS; w++) begin
      if (sf[b][r][w].valid && sf[b][r][w].tag == nb_sf_tag_of(line)) return w;
    end
    return -1;
  endfunction

  // Reset and registers

  function automatic void ref_reset();
    foreach (llc[b, r, w]) llc[b][r][w] = '0;
    foreach (sf[b, r, w]) sf[b][r][w] = '0;
    foreach (sf_pointer[b]) sf_pointer[b] = 0;
    foreach (part_mask[p]) begin
      part_mask[p]  = 16'hFFFF;
      part_limit[p] = 16'hFFFF;
      occupancy[p]  = 0;
    end
    foreach (learn_l[c, k]) learn_l[c][k] = '0;
    foreach (learn_e[c, k]) learn_e[c][k] = '0;
    foreach (sample_count[c]) sample_count[c] = '0;
    foreach (stat_hits[k]) begin
      stat_hits[k]       = 0;
      stat_allocs[k]     = 0;
      stat_bypasses[k]   = 0;
      stat_dead_hints[k] = 0;
    end
    verdict       = '0;
    verdict_count = 0;
    static_mode   = 1'b0;
    static_n      = 3;
    memory_writes = 0;
    inbox.delete();
    ops.delete();
    expects.delete();
    verdicts_due.delete();
    trk_op.delete();
    core_state.delete();
    wb_open  = 1'b0;
    dat_open = 1'b0;
    foreach (snprsp_open[c]) snprsp_open[c] = 1'b0;
  endfunction

  initial ref_reset();

  function automatic void ref_enable(input bit on);
    enabled = on;
  endfunction

  function automatic void ref_set_features(input bit learning, input bit bypass,
                                           input bit partitions);
    learning_on   = learning;
    bypass_on     = bypass;
    partitions_on = partitions;
  endfunction

  // Mirrors an APB write that the test makes, for the registers the model uses
  function automatic void ref_reg_write(input logic [11:0] addr, input logic [31:0] data);
    if (addr == 12'h100) begin
      static_mode = data[0];
      static_n    = data[7:4] > 4'd8 ? 8 : int'(data[7:4]);
    end else if (addr == 12'h110) begin
      if (data[0]) begin
        foreach (stat_hits[k]) begin
          stat_hits[k]       = 0;
          stat_allocs[k]     = 0;
          stat_bypasses[k]   = 0;
          stat_dead_hints[k] = 0;
        end
      end
    end else if (addr >= 12'h500 && addr < 12'h600 && partitions_on) begin
      int p = int'(addr[7:4]);
      if (addr[3:0] == 4'h0) part_mask[p] = data[15:0];
      if (addr[3:0] == 4'h4) part_limit[p] = data[15:0];
    end
  endfunction

  // Predicted value of a register the model knows; known is 0 for the others
  function automatic logic [31:0] ref_reg_predict(input logic [11:0] addr, output bit known);
    known = 1'b1;
    if (addr == 12'h100) return {24'd0, 4'(static_n), 3'd0, static_mode};
    if (addr == 12'h104) return verdict[31:0];
    if (addr == 12'h108) return verdict[63:32];
    if (addr == 12'h10C) return verdict_count;
    if (addr >= 12'h140 && addr < 12'h190) begin
      int k = int'((addr - 12'h140) >> 4);
      case (addr[3:0])
        4'h0: return stat_hits[k];
        4'h4: return stat_allocs[k];
        4'h8: return stat_bypasses[k];
        default: return stat_dead_hints[k];
      endcase
    end
    if (addr >= 12'h500 && addr < 12'h600 && addr[3:0] != 4'hC) begin
      int p = int'(addr[7:4]);
      if (addr[3:0] == 4'h0) return {16'd0, part_mask[p]};
      if (addr[3:0] == 4'h4) return {16'd0, part_limit[p]};
      return {16'd0, 16'(occupancy[p])};
    end
    if (addr >= 12'h600 && addr < 12'h700 && addr[3:0] != 4'hC) begin
      int c = int'(addr[7:4]);
      if (addr[3:0] == 4'h0) return {learn_l[c][3], learn_l[c][2], learn_l[c][1], learn_l[c][0]};
      if (addr[3:0] == 4'h4) return {learn_e[c][3], learn_e[c][2], learn_e[c][1], learn_e[c][0]};
      return {17'd0, sample_count[c], learn_e[c][4]};
    end
    known = 1'b0;
    return '0;
  endfunction

  // Learning

  function automatic logic [7:0] bump(input logic [7:0] value);
    return value == 8'hFF ? value : value + 8'd1;
  endfunction

  function automatic int msb(input int unsigned value);
    for (int i = 31; i >= 0; i--) if (value[i]) return i;
    return -1;
  endfunction

  function automatic logic [3:0] core_verdict(input int c);
    logic [3:0] dead = '0;
    int unsigned total = 0;
    int unsigned n;
    for (int k = 0; k < NB_CLASSES; k++) total += learn_e[c][k];
    if (static_mode) n = static_n;
    else if (learn_e[c][4] != 0) n = msb(total) - msb(learn_e[c][4]);
    else n = 8;
    for (int k = 0; k < 4; k++) begin
      longint unsigned scaled = longint'(learn_l[c][k]) << n;
      dead[k] = learn_e[c][k] != 0 && scaled < longint'(learn_e[c][k]);
    end
    return dead;
  endfunction

  function automatic void learn_eviction(input int c, input int k);
    if (!learning_on) return;
    learn_e[c][k]   = bump(learn_e[c][k]);
    sample_count[c] = sample_count[c] + 7'd1;
    if (sample_count[c] != 0) return;
    verdict[4*c+:4] = core_verdict(c);
    for (int i = 0; i < 4; i++) learn_l[c][i] = learn_l[c][i] >> 1;
    for (int i = 0; i < NB_CLASSES; i++) learn_e[c][i] = learn_e[c][i] >> 1;
    verdict_count++;
    verdicts_due.push_back(verdict);
  endfunction

  // Read hit: counters, statistics, then C4 at RRPV 0
  function automatic void read_hit(input int c, input nb_line_addr_t line, input int way,
                                   input bit clean);
    int b = bank_of(line);
    int r = llc_row_of(line);
    int k = int'(llc[b][r][way].cls);
    if (k < NB_CLASSES) stat_hits[k]++;
    if (learning_on && sample (line) && k < 4) learn_l[c][k] = bump(learn_l[c][k]);
    llc[b][r][way].cls  = NB_CLASS_C4;
    llc[b][r][way].rrpv = '0;
    if (clean) llc[b][r][way].dirty = 1'b0;
  endfunction

  // LLC victim choice and allocation

  function automatic logic [15:0] allowed_ways(input nb_part_t p);
    return partitions_on ? part_mask[p] : 16'hFFFF;
  endfunction

  function automatic bit below_limit(input nb_part_t p);
    return !partitions_on || occupancy[p] < int'(part_limit[p]);
  endfunction

  // Returns the way taken, or -1 for a bypass
  function automatic int llc_victim(input nb_line_addr_t line, input nb_part_t p,
                                    input bit invalid_only);
    int          b = bank_of(line);
    int          r = llc_row_of(line);
    logic [15:0] allowed = allowed_ways(p);
    logic [15:0] candidates = '0;
    int          largest = -1;
    int          victim = -1;

    if (below_limit(p)) begin
      for (int w = 0; w < NB_LLC_WAYS; w++) begin
        if (allowed[w] && !llc[b][r][w].valid) return w;
      end
      if (invalid_only) return -1;
      candidates = allowed;
    end else begin
      if (invalid_only) return -1;
      for (int w = 0; w < NB_LLC_WAYS; w++) begin
        candidates[w] = allowed[w] && llc[b][r][w].valid && llc[b][r][w].part == p;
      end
    end
    if (candidates == '0) return -1;

    for (int w = 0; w < NB_LLC_WAYS; w++) begin
      if (candidates[w] && int'(llc[b][r][w].rrpv) > largest) begin
        largest = int'(llc[b][r][w].rrpv);
        victim  = w;
      end
    end
    for (int w = 0; w < NB_LLC_WAYS; w++) begin
      if (candidates[w]) llc[b][r][w].rrpv = llc[b][r][w].rrpv + 2'(3 - largest);
    end
    return victim;
  endfunction

  function automatic void llc_drop(input int b, input int r, input int w);
    if (!llc[b][r][w].valid) return;
    if (llc[b][r][w].dirty) memory_writes++;
    if (occupancy[llc[b][r][w].part] != 0) occupancy[llc[b][r][w].part]--;
    llc[b][r][w] = '0;
  endfunction

  function automatic void llc_install(input nb_line_addr_t line, input int way,
                                      input nb_class_e cls, input nb_part_t p, input bit dirty,
                                      input logic [1:0] rrpv);
    int b = bank_of(line);
    int r = llc_row_of(line);
    llc_drop(b, r, way);
    llc[b][r][way].valid = 1'b1;
    llc[b][r][way].dirty = dirty;
    llc[b][r][way].cls   = cls;
    llc[b][r][way].part  = p;
    llc[b][r][way].rrpv  = rrpv;
    llc[b][r][way].tag   = nb_llc_tag_of(line);
    occupancy[p]++;
    if (int'(cls) < NB_CLASSES) stat_allocs[cls]++;
  endfunction

  // Allocation of dirty data under the usual victim choice; memory without a candidate
  function automatic bit allocate(input nb_line_addr_t line, input nb_class_e cls,
                                  input nb_part_t p, input bit dirty, input logic [1:0] rrpv,
                                  input bit invalid_only);
    int way = llc_victim(line, p, invalid_only);
    if (way < 0) begin
      if (dirty) memory_writes++;
      return 1'b0;
    end
    llc_install(line, way, cls, p, dirty, rrpv);
    return 1'b1;
  endfunction

  // SF entries

  // Sets a way's NRU bit, clearing the others when all twelve would be set
  function automatic void sf_touch(input int b, input int r, input int w);
    logic [NB_SF_WAYS-1:0] bits;
    for (int i = 0; i < NB_SF_WAYS; i++) bits[i] = sf[b][r][i].nru;
    bits[w] = 1'b1;
    if (bits == SF_ALL_NRU) begin
      for (int i = 0; i < NB_SF_WAYS; i++) sf[b][r][i].nru = i == w;
    end else begin
      sf[b][r][w].nru = 1'b1;
    end
  endfunction

  function automatic int sf_victim(input int b, input int r);
    for (int w = 0; w < NB_SF_WAYS; w++) if (!sf[b][r][w].valid) return w;
    for (int i = 0; i < NB_SF_WAYS; i++) begin
      int w = (sf_pointer[b] + i) % NB_SF_WAYS;
      if (!sf[b][r][w].nru) begin
        sf_pointer[b] = (w + 1) % NB_SF_WAYS;
        return w;
      end
    end
    begin
      int w = sf_pointer[b];
      sf_pointer[b] = (w + 1) % NB_SF_WAYS;
      return w;
    end
  endfunction

  // Finds or takes the line's SF entry. A valid victim starts a back-invalidation.
  function automatic int sf_take(input nb_line_addr_t line, input nb_part_t p);
    int b = bank_of(line);
    int r = sf_row_of(line);
    int w = sf_find(line);
    if (w >= 0) begin
      sf_touch(b, r, w);
      return w;
    end
    w = sf_victim(b, r);
    if (sf[b][r][w].valid) begin
      op_t bi = new_op(OP_BACK_INVALIDATE, -1, -1, sf_line(b, r, sf[b][r][w].tag), p);
      bi.snoop_op    = NB_SNP_INVALIDATE;
      bi.snoops_due  = sf[b][r][w].presence;
      bi.answers_due = sf[b][r][w].presence;
      void'(start_op(bi));
    end
    sf[b][r][w]       = '0;
    sf[b][r][w].valid = 1'b1;
    sf[b][r][w].tag   = nb_sf_tag_of(line);
    sf_touch(b, r, w);
    return w;
  endfunction

  function automatic void sf_set(input nb_line_addr_t line, input int w,
                                 input nb_core_mask_t presence, input bit excl);
    int b = bank_of(line);
    int r = sf_row_of(line);
    if (presence == '0) begin
      sf[b][r][w] = '0;
      return;
    end
    sf[b][r][w].presence = presence;
    sf[b][r][w].excl     = excl;
  endfunction

  // Operations

  function automatic op_t new_op(input op_kind_e kind, input int core, input int txn,
                                 input nb_line_addr_t line, input nb_part_t p);
    op_t o;
    o.kind        = kind;
    o.core        = core;
    o.txn         = txn;
    o.line        = line;
    o.part        = p;
    o.snoop_op    = NB_SNP_INVALIDATE;
    o.snoops_due  = '0;
    o.answers_due = '0;
    o.owner       = -1;
    o.owner_data  = 1'b0;
    o.owner_dirty = 1'b0;
    o.owner_kept  = 1'b0;
    o.any_dirty   = 1'b0;
    o.maint       = 1'b0;
    o.stash       = 1'b0;
    o.full_write  = 1'b0;
    o.response    = -1;
    return o;
  endfunction

  function automatic int start_op(input op_t o);
    int id = op_next++;
    ops[id] = o;
    return id;
  endfunction

  function automatic int expect_answer(
      input expect_kind_e kind, input nb_line_addr_t line, input int core, input int txn,
      input nb_mesi_e state, input bit known, input bit c4, input bit dirty, input int op);
    expect_t e;
    e.kind        = kind;
    e.line        = line;
    e.core        = core;
    e.txn         = txn;
    e.state       = state;
    e.state_known = known;
    e.c4          = c4;
    e.dirty       = dirty;
    e.op          = op;
    expects.push_back(e);
    return expects.size() - 1;
  endfunction

  function automatic void set_holder(input nb_line_addr_t line, input int core,
                                     input nb_mesi_e state);
    if (!core_state.exists(line)) begin
      for (int c = 0; c < NB_CORES; c++) core_state[line][c] = NB_MESI_I;
    end
    core_state[line][core] = state;
  endfunction

  // Work that waits for every snoop answer of an operation
  function automatic void finish_op(input int id);
    op_t o = ops[id];
    int  b = bank_of(o.line);
    int  r = sf_row_of(o.line);
    int  lr = llc_row_of(o.line);
    int  sw;
    int  lw;

    case (o.kind)
      OP_READ_SHARED: begin
        if (o.owner >= 0 && !o.owner_kept) begin
          sw = sf_find(o.line);
          if (sw >= 0) sf_set(o.line, sw, sf[b][r][sw].presence & ~(16'd1 << o.owner), 1'b0);
        end
        if (o.owner_dirty) memory_writes++;
      end
      OP_READ_UNIQUE: begin
        if (o.owner >= 0) begin
          foreach (expects[i]) begin
            if (expects[i].op == id) begin
              expects[i].state = o.owner_data && o.owner_dirty ? NB_MESI_M : NB_MESI_E;
              expects[i].state_known = 1'b1;
            end
          end
        end
      end
      OP_ATOMIC: begin
        lw = llc_find(o.line);
        if (lw >= 0) llc[b][lr][lw].dirty = 1'b1;
        else void'(allocate(o.line, NB_CLASS_C3, o.part, 1'b1, 2'd2, 1'b0));
      end
      OP_IO_WRITE: begin
        lw = llc_find(o.line);
        if (lw >= 0) begin
          llc[b][lr][lw].dirty = 1'b1;
          if (o.stash) begin
            llc[b][lr][lw].cls  = NB_CLASS_C4;
            llc[b][lr][lw].rrpv = '0;
          end
        end else if (o.stash) begin
          void'(allocate(o.line, NB_CLASS_C4, o.part, 1'b1, 2'd0, 1'b0));
        end else begin
          memory_writes++;
        end
      end
      OP_IO_READ: begin
        if (o.owner >= 0 && !o.owner_kept) begin
          sw = sf_find(o.line);
          if (sw >= 0) sf_set(o.line, sw, sf[b][r][sw].presence & ~(16'd1 << o.owner), 1'b0);
        end
        if (o.owner_dirty) memory_writes++;
      end
      OP_BACK_INVALIDATE: begin
        if (o.any_dirty) begin
          lw = llc_find(o.line);
          if (o.maint) begin
            memory_writes++;
            if (lw >= 0) llc_drop(b, lr, lw);
          end else if (lw >= 0) begin
            llc[b][lr][lw].dirty = 1'b1;
          end else begin
            void'(allocate(o.line, NB_CLASS_C2, o.part, 1'b1, 2'd3, 1'b1));
          end
        end
      end
      default: ;
    endcase
    ops.delete(id);
  endfunction

  // Reads and Upgrade, at the pass
  function automatic void pass_read(input nb_req_msg_t msg);
    nb_line_addr_t line = msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
    int            c = int'(msg.core);
    int            b = bank_of(line);
    int            r = sf_row_of(line);
    int            lr = llc_row_of(line);
    int            sw = sf_find(line);
    int            lw = llc_find(line);
    nb_core_mask_t presence = sw >= 0 ? sf[b][r][sw].presence : '0;
    nb_core_mask_t others = presence & ~(16'd1 << c);
    bit            owned = sw >= 0 && sf[b][r][sw].excl && others != '0;
    op_kind_e      kind;
    op_t           o;
    int            id;
    nb_mesi_e      grant = NB_MESI_E;
    bit            known = 1'b1;
    bit            c4 = 1'b0;

    case (msg.op)
      NB_REQ_READ_SHARED: kind = OP_READ_SHARED;
      NB_REQ_UPGRADE: kind = presence[c] ? OP_UPGRADE : OP_READ_UNIQUE;
      default: kind = OP_READ_UNIQUE;
    endcase
    o  = new_op(kind, c, int'(msg.txn), line, msg.part);
    sw = sf_take(line, msg.part);

    if (kind == OP_UPGRADE) begin
      bit dirty = lw >= 0 && llc[b][lr][lw].dirty;
      o.snoops_due  = others;
      o.answers_due = others;
      if (lw >= 0) llc[b][lr][lw].dirty = 1'b0;
      sf_set(line, sw, 16'd1 << c, 1'b1);
      id = op_next;
      o.response = expect_answer(EXP_RSP_GRANT, line, c, o.txn, dirty ? NB_MESI_M : NB_MESI_E, 1'b1,
                                 1'b0, dirty, id);
      void'(start_op(o));
      return;
    end

    if (owned) begin
      o.owner       = $clog2(others);
      o.snoop_op    = kind == OP_READ_SHARED ? NB_SNP_SHARED : NB_SNP_INVALIDATE;
      o.snoops_due  = others;
      o.answers_due = others;
      if (kind == OP_READ_SHARED) begin
        grant = NB_MESI_S;
        if (lw >= 0) llc_drop(b, lr, lw);
        sf_set(line, sw, others | (16'd1 << c), 1'b0);
      end else begin
        known = 1'b0;
        sf_set(line, sw, 16'd1 << c, 1'b1);
      end
    end else begin
      if (kind == OP_READ_UNIQUE) begin
        o.snoop_op    = NB_SNP_INVALIDATE;
        o.snoops_due  = others;
        o.answers_due = others;
      end
      if (lw >= 0) begin
        c4 = 1'b1;
        if (kind == OP_READ_SHARED && others != '0) begin
          grant = NB_MESI_S;
          read_hit(c, line, lw, 1'b0);
        end else begin
          grant = llc[b][lr][lw].dirty ? NB_MESI_M : NB_MESI_E;
          read_hit(c, line, lw, 1'b1);
        end
      end else begin
        grant = kind == OP_READ_SHARED && others != '0 ? NB_MESI_S : NB_MESI_E;
      end
      if (kind == OP_READ_SHARED && others != '0) sf_set(line, sw, presence | (16'd1 << c), 1'b0);
      else sf_set(line, sw, 16'd1 << c, 1'b1);
    end

    id = op_next;
    o.response = expect_answer(EXP_DAT_READ, line, c, o.txn, grant, known, c4, 1'b0, id);
    void'(start_op(o));
  endfunction

  function automatic void pass_atomic(input nb_req_msg_t msg);
    nb_line_addr_t line = msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
    int            c = int'(msg.core);
    int            b = bank_of(line);
    int            r = sf_row_of(line);
    int            sw;
    op_t           o;
    bit            bad = msg.amo_dword ? msg.addr[2:0] != 0 : msg.addr[1:0] != 0;

    if (bad || int'(msg.amo_op) > 6) begin
      void'(expect_answer(EXP_RSP_ERROR, line, c, int'(msg.txn), NB_MESI_I, 1'b1, 1'b0, 1'b0, -1));
      return;
    end
    o  = new_op(OP_ATOMIC, c, int'(msg.txn), line, msg.part);
    sw = sf_find(line);
    if (sw >= 0) begin
      o.snoops_due  = sf[b][r][sw].presence;
      o.answers_due = sf[b][r][sw].presence;
      sf[b][r][sw]  = '0;
    end
    void'(expect_answer(EXP_DAT_ATOMIC, line, c, o.txn, NB_MESI_I, 1'b1, 1'b0, 1'b0, op_next));
    void'(start_op(o));
  endfunction

  function automatic void pass_evict(input nb_wb_msg_t msg);
    nb_line_addr_t line = msg.line;
    int            c = int'(msg.core);
    int            b = bank_of(line);
    int            r = sf_row_of(line);
    int            lr = llc_row_of(line);
    int            sw = sf_find(line);
    int            lw = llc_find(line);
    int            k = int'(msg.cls);
    bit            in_sample = sample (line);
    bit            dead = msg.dead && !in_sample && bypass_on;
    bit            stored = 1'b0;

    set_holder(line, c, NB_MESI_I);
    void'(expect_answer(EXP_RSP_WB_ACK, line, c, int'(msg.txn), NB_MESI_I, 1'b1, 1'b0, 1'b0, -1));
    if (sw < 0 || !sf[b][r][sw].presence[c]) return;
    sf_set(line, sw, sf[b][r][sw].presence & ~(16'd1 << c), 1'b0);

    if (in_sample && k < NB_CLASSES) learn_eviction(c, k);
    if (msg.dead && !in_sample && k < NB_CLASSES) stat_dead_hints[k]++;

    if (msg.op == NB_WB_EVICT_NOTICE) begin
      if (lw >= 0 && dead) llc[b][lr][lw].rrpv = 2'd3;
      return;
    end
    if (lw >= 0) begin
      llc[b][lr][lw].dirty = llc[b][lr][lw].dirty | msg.dirty;
      llc[b][lr][lw].cls   = msg.cls;
      if (dead) llc[b][lr][lw].rrpv = 2'd3;
      stored = 1'b1;
    end else if (!dead) begin
      stored = allocate(line, msg.cls, msg.part, msg.dirty, 2'd2, 1'b0);
    end else if (msg.dirty) begin
      stored = allocate(line, msg.cls, msg.part, 1'b1, 2'd3, 1'b1);
    end
    if (!stored && k < NB_CLASSES) stat_bypasses[k]++;
  endfunction

  function automatic void on_io_write(input nb_line_addr_t line, input bit stash,
                                      input nb_part_t p);
    int  b = bank_of(line);
    int  r = sf_row_of(line);
    int  sw = sf_find(line);
    op_t o = new_op(OP_IO_WRITE, -1, -1, line, p);
    o.stash = stash;
    if (sw >= 0) begin
      o.snoops_due  = sf[b][r][sw].presence;
      o.answers_due = sf[b][r][sw].presence;
      sf[b][r][sw]  = '0;
    end
    void'(start_op(o));
  endfunction

  function automatic void on_io_read(input nb_line_addr_t line);
    int            b = bank_of(line);
    int            r = sf_row_of(line);
    int            lr = llc_row_of(line);
    int            sw = sf_find(line);
    int            lw = llc_find(line);
    op_t           o = new_op(OP_IO_READ, -1, -1, line, '0);
    nb_core_mask_t presence;
    if (sw >= 0 && sf[b][r][sw].excl) begin
      presence          = sf[b][r][sw].presence;
      o.owner           = $clog2(presence);
      o.snoop_op        = NB_SNP_SHARED;
      o.snoops_due      = presence;
      o.answers_due     = presence;
      sf[b][r][sw].excl = 1'b0;
      if (lw >= 0) llc_drop(b, lr, lw);
    end
    void'(start_op(o));
  endfunction

  // Full flush: the LLC walk, then the SF walk
  function automatic void on_flush_all();
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int r = 0; r < LLC_ROWS; r++) begin
        for (int w = 0; w < NB_LLC_WAYS; w++) llc_drop(b, r, w);
      end
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int r = 0; r < SF_ROWS; r++) begin
        for (int w = 0; w < NB_SF_WAYS; w++) begin
          if (sf[b][r][w].valid) begin
            op_t bi = new_op(OP_BACK_INVALIDATE, -1, -1, sf_line(b, r, sf[b][r][w].tag), '0);
            bi.maint       = 1'b1;
            bi.snoops_due  = sf[b][r][w].presence;
            bi.answers_due = sf[b][r][w].presence;
            sf[b][r][w]    = '0;
            void'(start_op(bi));
          end
        end
      end
    end
    foreach (occupancy[p]) occupancy[p] = 0;
  endfunction

  // Observed transfers

  function automatic void on_req(input nb_req_msg_t msg);
    if (msg.op == NB_REQ_ATOMIC) pass_atomic(msg);
    else if (int'(msg.op) <= 2) pass_read(msg);
    else
      void'(expect_answer(
          EXP_RSP_ERROR,
          msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W],
          msg.core,
          msg.txn,
          NB_MESI_I,
          1'b1,
          1'b0,
          1'b0,
          -1
      ));
  endfunction

  function automatic void on_wb(input nb_wb_msg_t msg);
    if (!wb_open) pass_evict(msg);
    wb_open = !msg.last;
  endfunction

  function automatic void on_snp(input nb_snp_msg_t msg);
    int c = int'(msg.core);
    foreach (ops[id]) begin
      if (ops[id].line == msg.line && ops[id].snoops_due[c]) begin
        if (msg.op != ops[id].snoop_op) begin
          fail($sformatf(
               "%s to core %0d for line 0x%011h, expected %s",
               msg.op.name(),
               c,
               msg.line,
               ops[id].snoop_op.name()
               ));
        end
        ops[id].snoops_due[c] = 1'b0;
        trk_op[int'(msg.trk)] = id;
        return;
      end
    end
    fail($sformatf("unexpected %s to core %0d for line 0x%011h", msg.op.name(), c, msg.line));
  endfunction

  function automatic void on_snprsp(input nb_snprsp_msg_t msg);
    int c = int'(msg.core);
    int id;
    if (snprsp_open[c]) begin
      snprsp_open[c] = !msg.last;
      return;
    end
    snprsp_open[c] = !msg.last;
    if (!trk_op.exists(
            int'(msg.trk)
        ) || !ops.exists(
            trk_op[int'(msg.trk)]
        ) || !ops[trk_op[int'(msg.trk)]].answers_due[c]) begin
      fail($sformatf(
           "snoop answer from core %0d for trk %0d that the model does not expect", c, msg.trk));
      return;
    end
    id = trk_op[int'(msg.trk)];
    ops[id].answers_due[c] = 1'b0;
    if (msg.has_data && msg.dirty) ops[id].any_dirty = 1'b1;
    if (c == ops[id].owner) begin
      ops[id].owner_data  = msg.has_data;
      ops[id].owner_dirty = msg.has_data && msg.dirty;
      ops[id].owner_kept  = msg.final_shared;
    end
    set_holder(ops[id].line, c, msg.final_shared ? NB_MESI_S : NB_MESI_I);
  endfunction

  function automatic int find_expect(input expect_kind_e kind, input int core, input int txn);
    foreach (expects[i]) begin
      if (expects[i].kind == kind && expects[i].core == core && expects[i].txn == txn) return i;
    end
    return -1;
  endfunction

  function automatic void on_dat(input nb_dat_msg_t msg);
    int           i;
    expect_kind_e kind = msg.op == NB_DAT_ATOMIC ? EXP_DAT_ATOMIC : EXP_DAT_READ;
    if (dat_open) begin
      dat_open = !msg.last;
      return;
    end
    dat_open = !msg.last;
    i = find_expect(kind, int'(msg.core), int'(msg.txn));
    if (i < 0) begin
      fail($sformatf("unexpected DAT %s to core %0d txn %0d", msg.op.name(), msg.core, msg.txn));
      return;
    end
    if (expects[i].op >= 0 && ops.exists(
            expects[i].op
        ) && ops[expects[i].op].answers_due != '0) begin
      fail($sformatf("DAT to core %0d txn %0d before every snoop answer", msg.core, msg.txn));
    end
    if (msg.state != expects[i].state || msg.c4 != expects[i].c4) begin
      fail($sformatf(
           "DAT to core %0d txn %0d is %s c4 %0d, expected %s c4 %0d",
           msg.core,
           msg.txn,
           msg.state.name(),
           msg.c4,
           expects[i].state.name(),
           expects[i].c4
           ));
    end
    if (kind == EXP_DAT_READ) set_holder(expects[i].line, int'(msg.core), msg.state);
    expects.delete(i);
  endfunction

  function automatic void on_rsp(input nb_rsp_msg_t msg);
    int           i;
    expect_kind_e kind;
    case (msg.op)
      NB_RSP_WB_ACK: kind = EXP_RSP_WB_ACK;
      NB_RSP_UPGRADE_GRANT: kind = EXP_RSP_GRANT;
      default: kind = EXP_RSP_ERROR;
    endcase
    i = find_expect(kind, int'(msg.core), int'(msg.txn));
    if (i < 0) begin
      fail($sformatf("unexpected RSP %s to core %0d txn %0d", msg.op.name(), msg.core, msg.txn));
      return;
    end
    if (kind == EXP_RSP_GRANT) begin
      set_holder(expects[i].line, int'(msg.core), msg.dirty ? NB_MESI_M : NB_MESI_E);
      if (expects[i].op >= 0 && ops.exists(
              expects[i].op
          ) && ops[expects[i].op].answers_due != '0) begin
        fail($sformatf(
             "UpgradeGrant to core %0d txn %0d before every snoop answer", msg.core, msg.txn));
      end
      if (msg.dirty != expects[i].dirty) begin
        fail($sformatf(
             "UpgradeGrant to core %0d txn %0d dirty %0d, expected %0d",
             msg.core,
             msg.txn,
             msg.dirty,
             expects[i].dirty
             ));
      end
    end
    expects.delete(i);
  endfunction

  function automatic void on_ack(input nb_ack_msg_t msg);
    if (int'(msg.core) >= NB_CORES) fail("CompAck from a core out of range");
  endfunction

  function automatic void on_verdict(input logic [NB_VERDICT_W-1:0] vector);
    logic [NB_VERDICT_W-1:0] wanted;
    if (verdicts_due.size() == 0) begin
      fail($sformatf("verdict pulse %h that the model does not expect", vector));
      return;
    end
    wanted = verdicts_due.pop_front();
    if (vector != wanted) fail($sformatf("verdict %h, expected %h", vector, wanted));
  endfunction


  function automatic input_t blank(input input_kind_e kind);
    input_t i;
    i.kind   = kind;
    i.req    = '0;
    i.wb     = '0;
    i.snprsp = '0;
    i.ack    = '0;
    i.snp    = '0;
    i.rsp    = '0;
    i.dat    = '0;
    i.vector = '0;
    i.line   = '0;
    i.stash  = 1'b0;
    i.part   = '0;
    return i;
  endfunction

  function automatic void queue(input input_t i);
    inbox.push_back(i);
    ->inbox_kick;
  endfunction

  function automatic void ref_req(input nb_req_msg_t msg);
    input_t i = blank(IN_REQ);
    i.req = msg;
    queue(i);
  endfunction

  function automatic void ref_wb(input nb_wb_msg_t msg);
    input_t i = blank(IN_WB);
    i.wb = msg;
    queue(i);
  endfunction

  function automatic void ref_snprsp(input nb_snprsp_msg_t msg);
    input_t i = blank(IN_SNPRSP);
    i.snprsp = msg;
    queue(i);
  endfunction

  function automatic void ref_ack(input nb_ack_msg_t msg);
    input_t i = blank(IN_ACK);
    i.ack = msg;
    queue(i);
  endfunction

  function automatic void ref_snp(input nb_snp_msg_t msg);
    input_t i = blank(IN_SNP);
    i.snp = msg;
    queue(i);
  endfunction

  function automatic void ref_rsp(input nb_rsp_msg_t msg);
    input_t i = blank(IN_RSP);
    i.rsp = msg;
    queue(i);
  endfunction

  function automatic void ref_dat(input nb_dat_msg_t msg);
    input_t i = blank(IN_DAT);
    i.dat = msg;
    queue(i);
  endfunction

  function automatic void ref_verdict(input logic [NB_VERDICT_W-1:0] vector);
    input_t i = blank(IN_VERDICT);
    i.vector = vector;
    queue(i);
  endfunction

  // I/O line operations, called by the test when it issues them
  function automatic void ref_io_write(input nb_line_addr_t line, input bit stash,
                                       input nb_part_t p);
    input_t i = blank(IN_IO_WRITE);
    i.line  = line;
    i.stash = stash;
    i.part  = p;
    queue(i);
  endfunction

  function automatic void ref_io_read(input nb_line_addr_t line);
    input_t i = blank(IN_IO_READ);
    i.line = line;
    queue(i);
  endfunction

  // A full flush started after traffic has stopped
  function automatic void ref_flush_all();
    queue(blank(IN_FLUSH));
  endfunction

  // Operations whose snoop answers are all in complete here, in the order
  // they started
  function automatic void finish_ready();
    int ready[$];
    foreach (ops[id]) if (ops[id].answers_due == '0) ready.push_back(id);
    foreach (ready[k]) finish_op(ready[k]);
  endfunction

  always @(inbox_kick) begin
    while (inbox.size() != 0) begin
      input_t i;
      i = inbox.pop_front();
      case (i.kind)
        IN_REQ:      on_req(i.req);
        IN_WB:       on_wb(i.wb);
        IN_SNPRSP:   on_snprsp(i.snprsp);
        IN_ACK:      on_ack(i.ack);
        IN_SNP:      on_snp(i.snp);
        IN_RSP:      on_rsp(i.rsp);
        IN_DAT:      on_dat(i.dat);
        IN_VERDICT:  on_verdict(i.vector);
        IN_IO_WRITE: on_io_write(i.line, i.stash, i.part);
        IN_IO_READ:  on_io_read(i.line);
        default:     on_flush_all();
      endcase
      finish_ready();
    end
  end

  // Nothing is still owed by either side
  function automatic void ref_check_quiet();
    if (inbox.size() != 0) fail("transfers still queued for the model at a quiet point");
    foreach (ops[id]) begin
      fail($sformatf(
           "%s of line 0x%011h still waits for snoops %h and answers %h",
           ops[id].kind.name(),
           ops[id].line,
           ops[id].snoops_due,
           ops[id].answers_due
           ));
    end
    foreach (expects[i]) begin
      fail($sformatf(
           "expected %s to core %0d txn %0d never came",
           expects[i].kind.name(),
           expects[i].core,
           expects[i].txn
           ));
    end
    foreach (verdicts_due[i]) fail($sformatf("expected verdict %h never came", verdicts_due[i]));
  endfunction

  // Check bits

  // Columns: odd-weight values of weight 3 and up, by weight, then by value
  logic [7:0] columns7[64];
  logic [7:0] columns8[64];

  function automatic void make_columns(input int r);
    int n = 0;
    for (int weight = 3; weight <= r; weight += 2) begin
      for (int value = 0; value < (1 << r); value++) begin
        if ($countones(value) == weight && n < 64) begin
          if (r == 7) columns7[n] = 8'(value);
          else columns8[n] = 8'(value);
          n++;
        end
      end
    end
  endfunction

  // Built once at time zero. A test of the columns' first entry would not do,
  // because arrays start random under --x-initial unique.
  initial begin
    make_columns(7);
    make_columns(8);
  end

  function automatic logic [7:0] hsiao(input int r, input int width, input logic [63:0] data);
    logic [7:0] check = '0;
    for (int i = 0; i < width; i++) begin
      if (data[i]) check ^= r == 7 ? columns7[i] : columns8[i];
    end
    return check;
  endfunction

  // Row images as the tag and SF arrays store them

  function automatic llc_row_t llc_row_image(input int b, input int r);
    llc_row_t row = '0;
    for (int w = 0; w < NB_LLC_WAYS; w++) begin
      row[LLC_WAY_BITS*w+:LLC_WAY_BITS] = {
        7'(hsiao(7, NB_LLC_ENTRY_W, 64'(llc[b][r][w]))), llc[b][r][w]
      };
    end
    return row;
  endfunction

  function automatic sf_row_t sf_row_image(input int b, input int r);
    sf_row_t row = '0;
    for (int w = 0; w < NB_SF_WAYS; w++) begin
      row[SF_WAY_BITS*w+:SF_WAY_BITS] = {
        7'(hsiao(7, NB_SF_ENTRY_W, 64'(sf[b][r][w]))), sf[b][r][w]
      };
    end
    return row;
  endfunction

  // Backdoor reads; without the slice's arrays a comparison cannot run

`ifdef NB_SLICE_BACKDOOR
  function automatic llc_row_t backdoor_llc(input int b, input int r);
    case (b)
      0: return llc_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[0].u_llc_ram.bd_read(r));
      1: return llc_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[1].u_llc_ram.bd_read(r));
      2: return llc_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[2].u_llc_ram.bd_read(r));
      default: return llc_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[3].u_llc_ram.bd_read(r));
    endcase
  endfunction

  function automatic sf_row_t backdoor_sf(input int b, input int r);
    case (b)
      0: return sf_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[0].u_sf_ram.bd_read(r));
      1: return sf_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[1].u_sf_ram.bd_read(r));
      2: return sf_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[2].u_sf_ram.bd_read(r));
      default: return sf_row_t'(`NB_REF_SLICE.u_tag_pipe.g_bank[3].u_sf_ram.bd_read(r));
    endcase
  endfunction

  function automatic logic [287:0] backdoor_data(input int b, input int r, input int w,
                                                 input int beat);
    int index = (r << (NB_LLC_WAY_W + 1)) | (w << 1) | beat;
    case (b)
      0: return 288'(`NB_REF_SLICE.u_data_array.g_bank[0].u_data_ram.bd_read(index));
      1: return 288'(`NB_REF_SLICE.u_data_array.g_bank[1].u_data_ram.bd_read(index));
      2: return 288'(`NB_REF_SLICE.u_data_array.g_bank[2].u_data_ram.bd_read(index));
      default: return 288'(`NB_REF_SLICE.u_data_array.g_bank[3].u_data_ram.bd_read(index));
    endcase
  endfunction
`endif

  function automatic string llc_text(input nb_llc_entry_t e);
    return $sformatf("v%0d d%0d c%0d p%0d rrpv%0d tag %h", e.valid, e.dirty, e.cls, e.part, e.rrpv,
                     e.tag);
  endfunction

  function automatic string sf_text(input nb_sf_entry_t e);
    return
        $sformatf("v%0d x%0d nru%0d presence %h tag %h", e.valid, e.excl, e.nru, e.presence, e.tag);
  endfunction

  // Compares LLC tag row and SF row number row of one bank with the slice.
  // Returns the number of ways that differ.
  function automatic int compare_rows_now(input int bank, input int row);
    int differ = 0;
`ifdef NB_SLICE_BACKDOOR
    if (compare_llc && row < LLC_ROWS) begin
      llc_row_t wanted = llc_row_image(bank, row);
      llc_row_t seen = backdoor_llc(bank, row);
      for (int w = 0; w < NB_LLC_WAYS; w++) begin
        nb_llc_entry_t e = wanted[LLC_WAY_BITS*w+:NB_LLC_ENTRY_W];
        nb_llc_entry_t s = seen[LLC_WAY_BITS*w+:NB_LLC_ENTRY_W];
        logic [6:0] ec = wanted[LLC_WAY_BITS*w+NB_LLC_ENTRY_W+:7];
        logic [6:0] sc = seen[LLC_WAY_BITS*w+NB_LLC_ENTRY_W+:7];
        if (e != s || (check_ecc && ec != sc)) begin
          differ++;
          fail($sformatf(
               "LLC bank %0d row %0d way %0d: expected %s check %h, seen %s check %h",
               bank,
               row,
               w,
               llc_text(
                   e
               ),
               ec,
               llc_text(
                   s
               ),
               sc
               ));
        end
      end
      if (seen[LLC_ROW_BITS-1-:3] != 3'b000) begin
        differ++;
        fail($sformatf(
             "LLC bank %0d row %0d has damaged mark %b", bank, row, seen[LLC_ROW_BITS-1-:3]));
      end
    end
    if (compare_sf && row < SF_ROWS) begin
      sf_row_t wanted = sf_row_image(bank, row);
      sf_row_t seen = backdoor_sf(bank, row);
      for (int w = 0; w < NB_SF_WAYS; w++) begin
        nb_sf_entry_t e = wanted[SF_WAY_BITS*w+:NB_SF_ENTRY_W];
        nb_sf_entry_t s = seen[SF_WAY_BITS*w+:NB_SF_ENTRY_W];
        logic [6:0] ec = wanted[SF_WAY_BITS*w+NB_SF_ENTRY_W+:7];
        logic [6:0] sc = seen[SF_WAY_BITS*w+NB_SF_ENTRY_W+:7];
        if (e != s || (check_ecc && ec != sc)) begin
          differ++;
          fail($sformatf(
               "SF bank %0d row %0d way %0d: expected %s check %h, seen %s check %h",
               bank,
               row,
               w,
               sf_text(
                   e
               ),
               ec,
               sf_text(
                   s
               ),
               sc
               ));
        end
      end
      if (seen[SF_ROW_BITS-1-:3] != 3'b000) begin
        differ++;
        fail($sformatf("SF bank %0d row %0d has damaged mark %b", bank, row, seen[SF_ROW_BITS-1-:3]
             ));
      end
    end
`else
    fail("row comparison needs the slice arrays: build with +define+NB_SLICE_BACKDOOR");
    differ = 1;
`endif
    return differ;
  endfunction

  function automatic int compare_all_now();
    int differ = 0;
    ref_check_quiet();
    foreach (core_state[line]) begin
      for (int c = 0; c < NB_CORES; c++) begin
        int w = sf_find(line);
        if (core_state[line][c] != NB_MESI_I && (w < 0 || !sf[bank_of(
                line
            )][sf_row_of(
                line
            )][w].presence[c])) begin
          fail($sformatf(
               "model holds core %0d in %s for line 0x%011h outside its own SF",
               c,
               core_state[line][c].name(),
               line
               ));
        end
      end
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int r = 0; r < SF_ROWS; r++) differ += compare_rows_now(b, r);
    end
    return differ;
  endfunction

  // The comparisons run in a process of their own, so that a test can call
  // them from many places without each call expanding the whole comparison.
  // compare_differ holds the number of ways that differed in the last one.
  int   compare_differ;
  int   compare_asked;
  int   compare_done;
  int   compare_bank;
  int   compare_row;
  event compare_kick;

  always @(compare_kick) begin
    if (compare_bank < 0) compare_differ = compare_all_now();
    else compare_differ = compare_rows_now(compare_bank, compare_row);
    compare_done = compare_asked;
  end

  task automatic ref_compare_rows(input int bank, input int row);
    int ticket;
    while (compare_done != compare_asked) #1;
    ticket       = ++compare_asked;
    compare_bank = bank;
    compare_row  = row;
    ->compare_kick;
    wait (compare_done == ticket);
  endtask

  // Every row of every bank, and nothing still owed by either side
  task automatic ref_compare_all();
    ref_compare_rows(-1, 0);
  endtask

  // Replay of logged messages, without the answers of the L2s. Every
  // operation completes at once, as a conforming L2 answers when its own
  // state is not known here: an owner keeps S and returns clean data, and
  // back-invalidated holders return no dirty data. Only the LLC policy and
  // the counters are of use afterwards.
  int unsigned replay_read_hits;

  // With replay_from_states set, the L2s instead answer from the states that
  // the replay granted them, as the L2 models do: E or M answers with data,
  // dirty in M, and a SnpShared leaves any holder in S. A requester that
  // stores (ReadUnique, Upgrade) then holds M, and replay_store marks a
  // silent store to an E line.
  bit replay_from_states = 1'b0;

  function automatic nb_mesi_e replay_state(input nb_line_addr_t line, input int c);
    return core_state.exists(line) ? core_state[line][c] : NB_MESI_I;
  endfunction

  function automatic void replay_answer(input int id);
    for (int c = 0; c < NB_CORES; c++) begin
      if (ops[id].answers_due[c]) begin
        nb_mesi_e state = replay_state(ops[id].line, c);
        bit has_data = state == NB_MESI_E || state == NB_MESI_M;
        bit dirty = state == NB_MESI_M;
        bit kept = ops[id].snoop_op == NB_SNP_SHARED && state != NB_MESI_I;
        if (has_data && dirty) ops[id].any_dirty = 1'b1;
        if (c == ops[id].owner) begin
          ops[id].owner_data  = has_data;
          ops[id].owner_dirty = has_data && dirty;
          ops[id].owner_kept  = kept;
        end
        set_holder(ops[id].line, c, kept ? NB_MESI_S : NB_MESI_I);
      end
    end
  endfunction

  function automatic void replay_complete();
    int ids[$];
    foreach (ops[id]) ids.push_back(id);
    foreach (ids[i]) begin
      if (replay_from_states) begin
        replay_answer(ids[i]);
      end else if (ops[ids[i]].owner >= 0) begin
        ops[ids[i]].owner_data = 1'b1;
        ops[ids[i]].owner_kept = ops[ids[i]].snoop_op == NB_SNP_SHARED;
      end
      ops[ids[i]].answers_due = '0;
      finish_op(ids[i]);
    end
    if (replay_from_states) begin
      foreach (expects[i]) begin
        if (expects[i].kind == EXP_DAT_READ) set_holder(expects[i].line, expects[i].core,
                                                        expects[i].state);
        if (expects[i].kind == EXP_RSP_GRANT) set_holder(expects[i].line, expects[i].core,
                                                         expects[i].dirty ? NB_MESI_M : NB_MESI_E);
      end
    end
    expects.delete();
    verdicts_due.delete();
  endfunction

  function automatic void replay_req(input nb_req_msg_t msg);
    int unsigned hits_earlier = 0;
    int unsigned hits_later = 0;
    nb_line_addr_t line = msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
    foreach (stat_hits[k]) hits_earlier += stat_hits[k];
    on_req(msg);
    foreach (stat_hits[k]) hits_later += stat_hits[k];
    replay_read_hits += hits_later - hits_earlier;
    replay_complete();
    if (replay_from_states && msg.op inside {NB_REQ_READ_UNIQUE, NB_REQ_UPGRADE})
      set_holder(line, int'(msg.core), NB_MESI_M);
  endfunction

  function automatic void replay_wb(input nb_wb_msg_t msg);
    pass_evict(msg);
    replay_complete();
  endfunction

  function automatic void replay_io_write(input nb_line_addr_t line, input bit stash,
                                          input nb_part_t p);
    on_io_write(line, stash, p);
    replay_complete();
  endfunction

  function automatic void replay_io_read(input nb_line_addr_t line);
    on_io_read(line);
    replay_complete();
  endfunction

  function automatic void replay_store(input int c, input nb_line_addr_t line);
    if (replay_state(line, c) == NB_MESI_E) set_holder(line, c, NB_MESI_M);
  endfunction

  // Predicted state for tests
  function automatic nb_llc_entry_t ref_llc_way(input int bank, input int row, input int way);
    return llc[bank][row][way];
  endfunction

  function automatic nb_sf_entry_t ref_sf_way(input int bank, input int row, input int way);
    return sf[bank][row][way];
  endfunction

endmodule
