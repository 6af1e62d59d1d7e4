// Unit test of nb_amo_modify against a line-buffer model and a reference of every atomic and merge

module tb_amo_modify;
  import nb_pkg::*;
  import nb_io_pkg::*;

  localparam int unsigned Watchdog = 3000000;
  localparam int unsigned StuckLimit = 20000;
  localparam int unsigned ModifyTarget = 6000;
  localparam int unsigned WantDelayMin = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = !clk;

  nb_io_mshr_vec_t            trk_mod_want;
  nb_mod_ctl_t                trk_mod_payload   [NB_MSHRS];
  nb_io_mshr_vec_t            mod_trk_load;
  logic                       mod_trk_done_valid;
  nb_trk_t                    mod_trk_done_id;
  logic                       arb_mod_alloc_p0;
  logic         [NB_MSHR_W-1:0] arb_mod_alloc_id_p0;
  nb_amo_args_t               arb_mod_args_p0;
  logic                       alu_lb_rd_valid;
  logic                       lb_alu_rd_ready;
  nb_lb_rd_t                  alu_lb_rd;
  logic                       lb_alu_rdata_valid;
  nb_lb_rdata_t               lb_alu_rdata;
  logic                       alu_lb_wr_valid;
  logic                       lb_alu_wr_ready;
  nb_lb_wr_t                  alu_lb_wr;
  logic                       mod_io_rd_valid;
  nb_io_slot_t                mod_io_rd_slot;
  nb_io_wline_t               io_mod_rd_line;
  logic                       egr_lb_rd_valid;
  logic                       lb_egr_rd_ready;
  nb_lb_rd_t                  egr_lb_rd;
  logic                       egr_lb_rd_atomic;
  logic                       lb_egr_rdata_valid;
  nb_lb_rdata_t               lb_egr_rdata;
  logic                       amo_lb_rd_valid;
  logic                       lb_amo_rd_ready;
  nb_lb_rd_t                  amo_lb_rd;
  logic                       lb_amo_rdata_valid;
  nb_lb_rdata_t               lb_amo_rdata;

  nb_amo_modify u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_mod_want       (trk_mod_want),
      .trk_mod_payload    (trk_mod_payload),
      .mod_trk_load       (mod_trk_load),
      .mod_trk_done_valid (mod_trk_done_valid),
      .mod_trk_done_id    (mod_trk_done_id),
      .arb_mod_alloc_p0   (arb_mod_alloc_p0),
      .arb_mod_alloc_id_p0(arb_mod_alloc_id_p0),
      .arb_mod_args_p0    (arb_mod_args_p0),
      .alu_lb_rd_valid    (alu_lb_rd_valid),
      .lb_alu_rd_ready    (lb_alu_rd_ready),
      .alu_lb_rd          (alu_lb_rd),
      .lb_alu_rdata_valid (lb_alu_rdata_valid),
      .lb_alu_rdata       (lb_alu_rdata),
      .alu_lb_wr_valid    (alu_lb_wr_valid),
      .lb_alu_wr_ready    (lb_alu_wr_ready),
      .alu_lb_wr          (alu_lb_wr),
      .mod_io_rd_valid    (mod_io_rd_valid),
      .mod_io_rd_slot     (mod_io_rd_slot),
      .io_mod_rd_line     (io_mod_rd_line),
      .egr_lb_rd_valid    (egr_lb_rd_valid),
      .lb_egr_rd_ready    (lb_egr_rd_ready),
      .egr_lb_rd          (egr_lb_rd),
      .egr_lb_rd_atomic   (egr_lb_rd_atomic),
      .lb_egr_rdata_valid (lb_egr_rdata_valid),
      .lb_egr_rdata       (lb_egr_rdata),
      .amo_lb_rd_valid    (amo_lb_rd_valid),
      .lb_amo_rd_ready    (lb_amo_rd_ready),
      .amo_lb_rd          (amo_lb_rd),
      .lb_amo_rdata_valid (lb_amo_rdata_valid),
      .lb_amo_rdata       (lb_amo_rdata)
  );

  // ---------------------------------------------------------------------------
  // Random numbers

  logic [63:0] rng_state = 64'h9e6c_63d0_676a_9a99;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  function automatic nb_data_t rnd_data();
    nb_data_t value;
    for (int i = 0; i < NB_DATA_W / 32; i++) begin
      value[32*i+:32] = rnd();
    end
    return value;
  endfunction

  int unsigned cycle = 0;
  int unsigned errors = 0;
  string       fail_reason = "";

  function automatic void fail(string reason);
    errors += 1;
    if (errors <= 60) begin
      $display("ERROR cycle %0d: %s", cycle, reason);
    end
    if (fail_reason == "") begin
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Case counts. Every name below must be seen at least once.

  int unsigned cases[string];

  function automatic void count(string name);
    if (cases.exists(name)) begin
      cases[name] += 1;
    end else begin
      cases[name] = 1;
    end
  endfunction

  string required_cases[$] = '{
      "atomic, word beat clean",
      "atomic, word beat poisoned as read",
      "atomic, other beat poisoned",
      "atomic, force_poison",
      "atomic, force_poison, word in beat 1",
      "atomic, force_poison and poisoned beat",
      "atomic 32-bit",
      "atomic 64-bit",
      "CAS, old equals compare",
      "CAS, old differs",
      "min or max, old equals operand",
      "merge, partial",
      "merge, full line",
      "merge, partial with old poison",
      "merge, partial with force_poison",
      "merge, full line with force_poison",
      "merge beat, all 32 bytes written",
      "merge beat, no byte written",
      "merge beat, some bytes written",
      "DAT read from the old value",
      "DAT read, poisoned old value",
      "DAT read in the cycle after done",
      "plain read through the egress port",
      "plain read of an MSHR last used by an atomic",
      "atomic retired with its DAT unread",
      "plain read of an MSHR whose atomic left its DAT unread",
      "plain beat-0 read of an atomic MSHR before its DAT",
      "plain beat-1 read of an atomic MSHR before its DAT",
      "allocation in a slot load cycle",
      "reset under traffic",
      "two reads on the line buffer in one cycle, one held",
      "read held by backpressure",
      "write held by backpressure"
  };

  function automatic string op_name(int op);
    case (op)
      0: return "ADD";
      1: return "SWAP";
      2: return "CAS";
      3: return "SMIN";
      4: return "SMAX";
      5: return "UMIN";
      6: return "UMAX";
      default: return "reserved";
    endcase
  endfunction

  // Atomic coverage by operation, size, word index in the beat and beat
  int unsigned combo[7][2][8][2];

  // ---------------------------------------------------------------------------
  // Models

  typedef enum {
    S_FREE,
    S_ALLOC,
    S_WANT,
    S_SLOT,
    S_DONE
  } mshr_state_e;

  typedef enum {
    J_ATOMIC,
    J_MERGE,
    J_READ
  } job_e;

  // Line buffer of every MSHR
  nb_data_t     buf_data       [NB_MSHRS] [2];
  logic         buf_poison     [NB_MSHRS] [2];

  // Tracker side
  mshr_state_e  state          [NB_MSHRS];
  job_e         job            [NB_MSHRS];
  job_e         last_job       [NB_MSHRS];
  bit           dat_unread     [NB_MSHRS];
  nb_amo_args_t args           [NB_MSHRS];
  nb_mod_ctl_t  ctl            [NB_MSHRS];
  int unsigned  want_at        [NB_MSHRS];
  int unsigned  since          [NB_MSHRS];
  int unsigned  retire_at      [NB_MSHRS];
  int unsigned  egress_left    [NB_MSHRS];
  nb_data_t     expect_data    [NB_MSHRS] [2];
  logic         expect_poison  [NB_MSHRS] [2];
  bit           expect_write   [NB_MSHRS] [2];
  bit           written        [NB_MSHRS] [2];
  logic [63:0]  expect_old     [NB_MSHRS];
  logic         expect_old_poison [NB_MSHRS];
  int unsigned  done_cycle     [NB_MSHRS];

  // I/O staging lines by slot
  nb_io_wline_t stage          [NB_IO_SLOTS];
  bit           slot_busy      [NB_IO_SLOTS];

  // Egress reads still to make. atomic marks the one-beat DAT of an atomic.
  typedef struct {
    int unsigned mshr;
    bit          beat;
    bit          atomic;
  } egress_read_t;

  egress_read_t egress_q[$];

  // Reads granted in the previous cycle, answered in this one
  bit           alu_due = 1'b0;
  nb_lb_rdata_t alu_due_data;
  bit           amo_due = 1'b0;
  nb_lb_rdata_t amo_due_data;
  bit           io_due = 1'b0;
  nb_io_slot_t  io_due_slot;
  bit           egress_due = 1'b0;
  egress_read_t egress_due_read;
  bit           egress_due_redirect;
  nb_lb_rdata_t egress_due_data;

  int unsigned  modify_done = 0;
  int unsigned  reads_done = 0;
  int unsigned  done_same_cycle = 0;
  int unsigned  io_reads = 0;

  // Knobs
  int unsigned  p_alloc = 40;
  int unsigned  p_atomic = 55;
  int unsigned  p_merge = 30;
  int unsigned  p_poison = 15;
  int unsigned  p_force = 20;
  int unsigned  want_delay_max = 40;
  int unsigned  retire_delay_max = 20;
  int unsigned  p_egress = 60;
  int unsigned  p_skip_dat = 10;
  int unsigned  p_extra_read = 10;
  int unsigned  p_rd_ready = 70;
  int unsigned  p_wr_ready = 70;
  int unsigned  p_amo_ready = 70;
  int unsigned  p_share = 50;
  bit           traffic_on = 1'b0;

  // Ready terms, registered here and combined with the valids below. With
  // share set the ALU and egress readers take turns on one array, as they do
  // on the MSHR array of the real line buffer.
  logic         rd_allow_q = 1'b0;
  logic         amo_allow_q = 1'b0;
  logic         share_q = 1'b0;
  logic         amo_first_q = 1'b0;

  assign lb_alu_rd_ready = rd_allow_q && !(share_q && amo_first_q && amo_lb_rd_valid);
  assign lb_amo_rd_ready = amo_allow_q && !(share_q && !amo_first_q && alu_lb_rd_valid);

  // ---------------------------------------------------------------------------
  // Reference of the ALU

  function automatic logic [63:0] word_of(nb_data_t data, logic [4:0] offset, logic dword);
    int unsigned bit_index = 8 * int'(offset);
    return dword ? data[bit_index+:64] : {32'd0, data[bit_index+:32]};
  endfunction

  function automatic nb_data_t put_word(nb_data_t data, logic [4:0] offset, logic dword,
                                        logic [63:0] word);
    int unsigned bit_index = 8 * int'(offset);
    if (dword) begin
      data[bit_index+:64] = word;
    end else begin
      data[bit_index+:32] = word[31:0];
    end
    return data;
  endfunction

  function automatic logic [63:0] amo_result(nb_amo_args_t a, logic [63:0] old);
    logic [63:0] operand = a.operand;
    logic [63:0] compare = a.compare;
    logic [63:0] result;
    if (!a.dword) begin
      logic [31:0] old32 = old[31:0];
      logic [31:0] op32 = operand[31:0];
      logic [31:0] res32;
      case (a.op)
        NB_AMO_ADD:  res32 = old32 + op32;
        NB_AMO_SWAP: res32 = op32;
        NB_AMO_CAS:  res32 = (old32 == compare[31:0]) ? op32 : old32;
        NB_AMO_SMIN: res32 = ($signed(old32) < $signed(op32)) ? old32 : op32;
        NB_AMO_SMAX: res32 = ($signed(old32) > $signed(op32)) ? old32 : op32;
        NB_AMO_UMIN: res32 = (old32 < op32) ? old32 : op32;
        NB_AMO_UMAX: res32 = (old32 > op32) ? old32 : op32;
        default:     res32 = old32;
      endcase
      result = {32'd0, res32};
    end else begin
      case (a.op)
        NB_AMO_ADD:  result = old + operand;
        NB_AMO_SWAP: result = operand;
        NB_AMO_CAS:  result = (old == compare) ? operand : old;
        NB_AMO_SMIN: result = ($signed(old) < $signed(operand)) ? old : operand;
        NB_AMO_SMAX: result = ($signed(old) > $signed(operand)) ? old : operand;
        NB_AMO_UMIN: result = (old < operand) ? old : operand;
        NB_AMO_UMAX: result = (old > operand) ? old : operand;
        default:     result = old;
      endcase
    end
    return result;
  endfunction

  // Operand values that reach the edges of the compare and add paths
  function automatic logic [63:0] edge_value();
    case (rnd_range(0, 7))
      0: return 64'd0;
      1: return 64'hffff_ffff_ffff_ffff;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      4: return 64'hffff_ffff_8000_0000 ^ (rnd64() & 64'hffff_ffff_0000_0000);
      5: return {rnd(), 32'h7fff_ffff};
      6: return 64'd1;
      default: return rnd64();
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs

  function automatic nb_mod_ctl_t random_ctl();
    nb_mod_ctl_t value;
    value = nb_mod_ctl_t'(rnd());
    return value;
  endfunction

  function automatic int free_slot();
    int unsigned start = rnd_range(0, NB_IO_SLOTS - 1);
    for (int i = 0; i < NB_IO_SLOTS; i++) begin
      automatic int s = (start + i) % NB_IO_SLOTS;
      if (!slot_busy[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic int free_mshr();
    int unsigned start = rnd_range(0, NB_MSHRS - 1);
    for (int i = 0; i < NB_MSHRS; i++) begin
      automatic int m = (start + i) % NB_MSHRS;
      if (state[m] == S_FREE) begin
        return m;
      end
    end
    return -1;
  endfunction

  // Take MSHR m as the arbiter does and choose its job. An atomic's slot
  // field carries txn bits of a core request, so it is random, but full is
  // set only for an I/O write of the whole line. A plain read has kind MERGE,
  // as the tracker derives kind from op.
  task automatic allocate(int m);
    nb_amo_args_t a = '0;
    nb_mod_ctl_t  c = random_ctl();
    int           slot = -1;
    int unsigned  pick = rnd_range(0, 99);
    job_e         j;
    if (pick < p_atomic) begin
      j = J_ATOMIC;
    end else if (pick < p_atomic + p_merge) begin
      slot = free_slot();
      j = (slot >= 0) ? J_MERGE : J_READ;
    end else begin
      j = J_READ;
    end

    if (j == J_ATOMIC) begin
      a.op = nb_amo_op_e'(rnd_range(0, 6));
      a.dword = 1'(rnd());
      a.offset = a.dword ? 5'(8 * rnd_range(0, 3)) : 5'(4 * rnd_range(0, 7));
      a.operand = chance(30) ? edge_value() : rnd64();
      a.compare = rnd64();
      c.kind = NB_MOD_ATOMIC;
      c.full = 1'b0;
      c.beat = 1'(rnd());
      c.force_poison = chance(p_force);
    end else if (j == J_MERGE) begin
      c.kind = NB_MOD_MERGE;
      c.slot = nb_io_slot_t'(slot);
      c.full = chance(25);
      c.force_poison = chance(p_force);
      slot_busy[slot] = 1'b1;
      stage[slot] = make_stage(c.full);
    end else begin
      c.kind = NB_MOD_MERGE;
    end

    if (mod_trk_load != '0) begin
      count("allocation in a slot load cycle");
    end
    arb_mod_alloc_p0 <= 1'b1;
    arb_mod_alloc_id_p0 <= NB_MSHR_W'(m);
    arb_mod_args_p0 <= a;
    trk_mod_payload[m] <= c;
    args[m] = a;
    ctl[m] = c;
    job[m] = j;
    state[m] = S_ALLOC;
    since[m] = cycle;
    want_at[m] = cycle + rnd_range(WantDelayMin, want_delay_max);
  endtask

  function automatic nb_io_wline_t random_stage();
    nb_io_wline_t line;
    line.strb = {rnd(), rnd()};
    line.data = {rnd_data(), rnd_data()};
    return line;
  endfunction

  function automatic nb_io_wline_t make_stage(logic full);
    nb_io_wline_t line;
    for (int b = 0; b < 2; b++) begin
      line.data[b] = rnd_data();
      if (full) begin
        line.strb[b] = '1;
      end else begin
        case (rnd_range(0, 4))
          0: line.strb[b] = '1;
          1: line.strb[b] = '0;
          2: line.strb[b] = NB_STRB_W'(32'hffff_ffff << rnd_range(1, 31));
          3: line.strb[b] = NB_STRB_W'(rnd()) & NB_STRB_W'(rnd());
          default: line.strb[b] = NB_STRB_W'(rnd());
        endcase
      end
    end
    if (!full && line.strb[0] == '1 && line.strb[1] == '1) begin
      line.strb[rnd_range(0, 1)][rnd_range(0, NB_STRB_W - 1)] = 1'b0;
    end
    return line;
  endfunction

  // The line is gathered: fill the buffer, work out the expected result and
  // ask for the modify step
  task automatic gather(int m);
    for (int b = 0; b < 2; b++) begin
      buf_data[m][b]   = rnd_data();
      buf_poison[m][b] = chance(p_poison);
      expect_data[m][b] = buf_data[m][b];
      expect_poison[m][b] = buf_poison[m][b];
      expect_write[m][b] = 1'b0;
      written[m][b] = 1'b0;
    end

    if (job[m] == J_ATOMIC) begin
      automatic nb_amo_args_t a = args[m];
      automatic bit b = ctl[m].beat;
      automatic logic [63:0] old;
      automatic bit poisoned;
      // Old words that make compare, min and max meet their edges
      if (a.op == NB_AMO_CAS && chance(50)) begin
        buf_data[m][b] = put_word(buf_data[m][b], a.offset, a.dword, a.compare);
      end else if (a.op >= NB_AMO_SMIN && chance(20)) begin
        buf_data[m][b] = put_word(buf_data[m][b], a.offset, a.dword, a.operand);
      end else if (chance(20)) begin
        buf_data[m][b] = put_word(buf_data[m][b], a.offset, a.dword, edge_value());
      end
      expect_data[m][b] = buf_data[m][b];
      old = word_of(buf_data[m][b], a.offset, a.dword);
      poisoned = buf_poison[m][b] || ctl[m].force_poison;
      expect_old[m] = old;
      expect_old_poison[m] = poisoned;
      expect_write[m][b] = 1'b1;
      if (ctl[m].force_poison) begin
        expect_write[m][!b] = 1'b1;
        expect_poison[m][0] = 1'b1;
        expect_poison[m][1] = 1'b1;
      end
      if (!poisoned) begin
        expect_data[m][b] = put_word(buf_data[m][b], a.offset, a.dword, amo_result(a, old));
      end

      count($sformatf("op %s", op_name(int'(a.op))));
      combo[a.op][a.dword][a.offset[4:2]][b] += 1;
      count(a.dword ? "atomic 64-bit" : "atomic 32-bit");
      if (ctl[m].force_poison) begin
        count("atomic, force_poison");
        if (b) count("atomic, force_poison, word in beat 1");
        if (buf_poison[m][0] || buf_poison[m][1]) count("atomic, force_poison and poisoned beat");
      end else if (buf_poison[m][b]) begin
        count("atomic, word beat poisoned as read");
      end else begin
        count("atomic, word beat clean");
        if (buf_poison[m][!b]) count("atomic, other beat poisoned");
      end
      if (a.op == NB_AMO_CAS) begin
        automatic bit equal = a.dword ? (old == a.compare) : (old[31:0] == a.compare[31:0]);
        count(equal ? "CAS, old equals compare" : "CAS, old differs");
      end
      if (a.op >= NB_AMO_SMIN && (a.dword ? old == a.operand : old[31:0] == a.operand[31:0])) begin
        count("min or max, old equals operand");
      end

    end else if (job[m] == J_MERGE) begin
      automatic nb_io_wline_t line = stage[ctl[m].slot];
      automatic bit old_poison = 1'b0;
      for (int b = 0; b < 2; b++) begin
        expect_write[m][b] = 1'b1;
        for (int i = 0; i < NB_STRB_W; i++) begin
          if (line.strb[b][i]) begin
            expect_data[m][b][8*i+:8] = line.data[b][8*i+:8];
          end
        end
        if (line.strb[b] == '1) begin
          expect_poison[m][b] = 1'b0;
          count("merge beat, all 32 bytes written");
        end else begin
          old_poison |= buf_poison[m][b];
          expect_poison[m][b] = buf_poison[m][b] || ctl[m].force_poison;
          count((line.strb[b] == '0) ? "merge beat, no byte written" :
                                       "merge beat, some bytes written");
        end
      end
      if (ctl[m].full) begin
        count("merge, full line");
        if (ctl[m].force_poison) count("merge, full line with force_poison");
      end else begin
        count("merge, partial");
        if (old_poison) count("merge, partial with old poison");
        if (ctl[m].force_poison) count("merge, partial with force_poison");
      end

    end else begin
      for (int b = 0; b < 2; b++) begin
        egress_q.push_back('{mshr: m, beat: 1'(b), atomic: 1'b0});
      end
      egress_left[m] = 2;
      if (last_job[m] == J_ATOMIC) begin
        count("plain read of an MSHR last used by an atomic");
        if (dat_unread[m]) count("plain read of an MSHR whose atomic left its DAT unread");
      end
      state[m] = S_DONE;
      since[m] = cycle;
      retire_at[m] = cycle + rnd_range(0, retire_delay_max);
      return;
    end

    trk_mod_want[m] <= 1'b1;
    state[m] = S_WANT;
    since[m] = cycle;
  endtask

  task automatic retire(int m);
    state[m] = S_FREE;
    if (job[m] != J_ATOMIC) begin
      dat_unread[m] = 1'b0;
    end
    last_job[m] = job[m];
    if (job[m] == J_MERGE) begin
      slot_busy[ctl[m].slot] = 1'b0;
      stage[ctl[m].slot] = random_stage();
    end
    // A free tracker's table row holds whatever its last owner left
    trk_mod_payload[m] <= random_ctl();
    if (job[m] == J_READ) begin
      reads_done += 1;
    end
  endtask

  task automatic clear_models();
    for (int m = 0; m < NB_MSHRS; m++) begin
      state[m] = S_FREE;
      job[m] = J_READ;
      last_job[m] = J_READ;
      dat_unread[m] = 1'b0;
      egress_left[m] = 0;
    end
    for (int s = 0; s < NB_IO_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      stage[s] = random_stage();
    end
    egress_q.delete();
    alu_due = 1'b0;
    amo_due = 1'b0;
    io_due = 1'b0;
    egress_due = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Clock edge: monitors with the values before the edge, then new inputs

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      drive_idle();
    end else begin
      monitor();
      drive();
    end
  end

  task automatic drive_idle();
    trk_mod_want <= '0;
    for (int m = 0; m < NB_MSHRS; m++) begin
      trk_mod_payload[m] <= random_ctl();
    end
    arb_mod_alloc_p0 <= 1'b0;
    egr_lb_rd_valid <= 1'b0;
    egr_lb_rd_atomic <= 1'b0;
    lb_alu_rdata_valid <= 1'b0;
    lb_amo_rdata_valid <= 1'b0;
    lb_alu_wr_ready <= 1'b0;
    rd_allow_q <= 1'b0;
    amo_allow_q <= 1'b0;
  endtask

  function automatic bit in_slot(int m);
    return m < NB_MSHRS && state[m] == S_SLOT;
  endfunction

  task automatic monitor();
    // Egress data of the read granted in the previous cycle
    if (egress_due) begin
      automatic int m = egress_due_read.mshr;
      if (!lb_egr_rdata_valid) begin
        fail($sformatf("egress read of MSHR %0d beat %0d got no data the next cycle", m,
                       egress_due_read.beat));
      end else if (egress_due_redirect) begin
        if (lb_egr_rdata.poison != expect_old_poison[m]) begin
          fail($sformatf("DAT read of atomic MSHR %0d: poison %0d, expected %0d", m,
                         lb_egr_rdata.poison, expect_old_poison[m]));
        end else if (!expect_old_poison[m] && lb_egr_rdata.data[63:0] != expect_old[m]) begin
          fail($sformatf("DAT read of atomic MSHR %0d: old value %h, expected %h (op %s, %0d-bit)",
                         m, lb_egr_rdata.data[63:0], expect_old[m], op_name(int'(args[m].op)),
                         args[m].dword ? 64 : 32));
        end
      end else if (lb_egr_rdata != egress_due_data) begin
        fail($sformatf("egress read of MSHR %0d beat %0d: data%s differ from the line buffer", m,
                       egress_due_read.beat,
                       (lb_egr_rdata.poison != egress_due_data.poison) ? " and poison" : ""));
      end
    end else if (lb_egr_rdata_valid) begin
      fail("egress read data without a read");
    end
    egress_due = 1'b0;

    // Reads granted this cycle take the buffer before this cycle's writes
    alu_due = 1'b0;
    if (alu_lb_rd_valid && lb_alu_rd_ready) begin
      automatic int m = int'(alu_lb_rd.trk);
      if (!in_slot(m)) begin
        fail($sformatf("modify read of tracker %0d, which is not loaded in the slot", m));
      end else begin
        alu_due = 1'b1;
        alu_due_data = '{data: buf_data[m][alu_lb_rd.beat], poison: buf_poison[m][alu_lb_rd.beat]};
      end
    end
    if (alu_lb_rd_valid && !lb_alu_rd_ready) begin
      count("read held by backpressure");
    end

    amo_due = 1'b0;
    if (amo_lb_rd_valid && lb_amo_rd_ready) begin
      automatic int m = int'(amo_lb_rd.trk);
      if (m >= NB_MSHRS) begin
        fail($sformatf("egress read passed on for tracker %0d, not an MSHR", m));
      end else begin
        amo_due = 1'b1;
        amo_due_data = '{data: buf_data[m][amo_lb_rd.beat], poison: buf_poison[m][amo_lb_rd.beat]};
      end
    end
    if (share_q && alu_lb_rd_valid && amo_lb_rd_valid) begin
      count("two reads on the line buffer in one cycle, one held");
    end

    if (egr_lb_rd_valid && lb_egr_rd_ready) begin
      automatic int m = int'(egr_lb_rd.trk);
      egress_due = 1'b1;
      egress_due_read = '{mshr: m, beat: egr_lb_rd.beat, atomic: egr_lb_rd_atomic};
      egress_due_redirect = egr_lb_rd_atomic;
      egress_due_data = '{data: buf_data[m][egr_lb_rd.beat], poison: buf_poison[m][egr_lb_rd.beat]};
      if (egress_due_redirect) begin
        count("DAT read from the old value");
        if (expect_old_poison[m]) count("DAT read, poisoned old value");
        if (done_cycle[m] + 1 == cycle) count("DAT read in the cycle after done");
      end else begin
        count("plain read through the egress port");
        if (job[m] == J_ATOMIC && egress_left[m] > 1) begin
          count(egr_lb_rd.beat ? "plain beat-1 read of an atomic MSHR before its DAT" :
                                 "plain beat-0 read of an atomic MSHR before its DAT");
        end
      end
      egress_left[m] -= 1;
    end

    io_due = 1'b0;
    if (mod_io_rd_valid) begin
      io_due = 1'b1;
      io_due_slot = mod_io_rd_slot;
      io_reads += 1;
    end

    // Writes back into the buffer
    if (alu_lb_wr_valid && !lb_alu_wr_ready) begin
      count("write held by backpressure");
    end
    if (alu_lb_wr_valid && lb_alu_wr_ready) begin
      automatic int m = int'(alu_lb_wr.trk);
      automatic bit b = alu_lb_wr.beat;
      if (!in_slot(m)) begin
        fail($sformatf("modify write of tracker %0d, which is not in the modify step", m));
      end else if (!expect_write[m][b]) begin
        fail($sformatf("%s MSHR %0d wrote beat %0d, which it must leave alone%s", job_name(m), m,
                       b, ctl[m].force_poison ? " (force_poison)" : ""));
      end else if (written[m][b]) begin
        fail($sformatf("MSHR %0d wrote beat %0d twice", m, b));
      end else begin
        written[m][b] = 1'b1;
        if (alu_lb_wr.poison != expect_poison[m][b]) begin
          fail($sformatf("%s MSHR %0d beat %0d written with poison %0d, expected %0d%s",
                         job_name(m), m, b, alu_lb_wr.poison, expect_poison[m][b],
                         ctl[m].force_poison ? " (force_poison)" : ""));
        end
        if (alu_lb_wr.data != expect_data[m][b]) begin
          fail($sformatf("%s MSHR %0d beat %0d written with wrong data%s", job_name(m), m, b,
                         (job[m] == J_ATOMIC) ? $sformatf(
                             " (op %s, %0d-bit, offset %0d, word %h, expected %h)",
                             op_name(int'(args[m].op)), args[m].dword ? 64 : 32,
                             32 * int'(ctl[m].beat) + int'(args[m].offset),
                             word_of(alu_lb_wr.data, args[m].offset, args[m].dword),
                             word_of(expect_data[m][b], args[m].offset, args[m].dword)) : ""));
        end
      end
      if (m < NB_MSHRS) begin
        buf_data[m][b]   = alu_lb_wr.data;
        buf_poison[m][b] = alu_lb_wr.poison;
      end
    end

    // Done reports, after the last write of the MSHR
    if (mod_trk_done_valid) begin
      automatic int m = int'(mod_trk_done_id);
      if (!in_slot(m)) begin
        fail($sformatf("done for tracker %0d, which is not in the modify step (lost or duplicated)",
                       m));
      end else begin
        for (int b = 0; b < 2; b++) begin
          if (expect_write[m][b] && !written[m][b]) begin
            fail($sformatf("done for %s MSHR %0d before beat %0d was written%s", job_name(m), m, b,
                           ctl[m].force_poison ? " (force_poison)" : ""));
          end
          if (buf_data[m][b] != expect_data[m][b] || buf_poison[m][b] != expect_poison[m][b]) begin
            fail($sformatf("%s MSHR %0d beat %0d at done differs from the reference", job_name(m),
                           m, b));
          end
        end
        if (alu_lb_wr_valid && lb_alu_wr_ready && int'(alu_lb_wr.trk) == m) begin
          done_same_cycle += 1;
        end
        state[m] = S_DONE;
        since[m] = cycle;
        done_cycle[m] = cycle;
        modify_done += 1;
        retire_at[m] = cycle + rnd_range(0, retire_delay_max);
        egress_left[m] = 0;
        if (job[m] == J_ATOMIC) begin
          // Reads the slice does not make: an atomic that retires with its
          // DAT unread, and plain reads of either beat ahead of that DAT.
          // Only the DAT itself may be answered from the old value.
          dat_unread[m] = chance(p_skip_dat);
          if (dat_unread[m]) begin
            count("atomic retired with its DAT unread");
          end else begin
            egress_q.push_back('{mshr: m, beat: 1'b0, atomic: 1'b1});
            egress_left[m] = 1;
            if (chance(p_extra_read)) begin
              egress_q.push_back('{mshr: m, beat: 1'(rnd()), atomic: 1'b0});
              egress_left[m] += 1;
            end
          end
        end
      end
    end

    // Slot loads
    if (mod_trk_load != '0) begin
      if (!$onehot(mod_trk_load)) begin
        fail($sformatf("slot loads several MSHRs at once (%h)", mod_trk_load));
      end
      for (int m = 0; m < NB_MSHRS; m++) begin
        if (mod_trk_load[m]) begin
          if (state[m] != S_WANT || !trk_mod_want[m]) begin
            fail($sformatf("slot loaded MSHR %0d, which does not want the modify step", m));
          end else begin
            state[m] = S_SLOT;
            since[m] = cycle;
            trk_mod_want[m] <= 1'b0;
          end
        end
      end
    end

    for (int m = 0; m < NB_MSHRS; m++) begin
      if ((state[m] == S_WANT || state[m] == S_SLOT) && cycle - since[m] > StuckLimit) begin
        fail($sformatf("%s MSHR %0d stuck in the modify step for %0d cycles", job_name(m), m,
                       StuckLimit));
        since[m] = cycle;
      end
    end
  endtask

  function automatic string job_name(int m);
    case (job[m])
      J_ATOMIC: return $sformatf("atomic %s", op_name(int'(args[m].op)));
      J_MERGE:  return ctl[m].full ? "full merge" : "partial merge";
      default:  return "read";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers

  task automatic drive();
    // Line buffer and staging answers, garbage when no read was granted
    lb_alu_rdata_valid <= alu_due;
    lb_alu_rdata <= alu_due ? alu_due_data : '{data: rnd_data(), poison: 1'(rnd())};
    lb_amo_rdata_valid <= amo_due;
    lb_amo_rdata <= amo_due ? amo_due_data : '{data: rnd_data(), poison: 1'(rnd())};
    io_mod_rd_line <= io_due ? stage[io_due_slot] : random_stage();

    rd_allow_q <= chance(p_rd_ready);
    amo_allow_q <= chance(p_amo_ready);
    lb_alu_wr_ready <= chance(p_wr_ready);
    share_q <= chance(p_share);
    amo_first_q <= 1'(rnd());

    // Operand rows
    arb_mod_alloc_p0 <= 1'b0;
    arb_mod_args_p0 <= nb_amo_args_t'({rnd64(), rnd64(), 9'(rnd())});
    arb_mod_alloc_id_p0 <= NB_MSHR_W'(rnd());
    if (traffic_on && chance(p_alloc)) begin
      automatic int m = free_mshr();
      if (m >= 0) begin
        allocate(m);
      end
    end

    // Trackers whose line is in
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (state[m] == S_ALLOC && cycle >= want_at[m]) begin
        gather(m);
      end
    end

    // Egress reads, each held until taken
    if (!egr_lb_rd_valid || lb_egr_rd_ready) begin
      egr_lb_rd_valid <= 1'b0;
      egr_lb_rd <= '{trk: nb_trk_t'(rnd()), beat: 1'b0};
      egr_lb_rd_atomic <= 1'(rnd());
      if (egress_q.size() > 0 && chance(p_egress)) begin
        automatic int unsigned i = rnd_range(0, egress_q.size() - 1);
        egr_lb_rd_valid <= 1'b1;
        egr_lb_rd <= '{trk: nb_trk_t'(egress_q[i].mshr), beat: egress_q[i].beat};
        egr_lb_rd_atomic <= egress_q[i].atomic;
        egress_q.delete(i);
      end
    end

    // Retirement once the DAT is out
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (state[m] == S_DONE && egress_left[m] == 0 && cycle >= retire_at[m] &&
          !(egr_lb_rd_valid && int'(egr_lb_rd.trk) == m)) begin
        retire(m);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases

  function automatic bit idle();
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (state[m] != S_FREE) begin
        return 1'b0;
      end
    end
    return !egr_lb_rd_valid && egress_q.size() == 0;
  endfunction

  task automatic drain(string phase);
    int unsigned waited = 0;
    traffic_on = 1'b0;
    while (!idle() && waited < 4 * StuckLimit) begin
      @(posedge clk);
      waited += 1;
    end
    if (!idle()) begin
      fail($sformatf("%s: traffic did not drain", phase));
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_models();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_random_knobs();
    p_alloc = rnd_range(5, 90);
    p_atomic = rnd_range(30, 70);
    p_merge = rnd_range(10, 100 - p_atomic);
    p_poison = rnd_range(0, 30);
    p_force = rnd_range(5, 40);
    want_delay_max = rnd_range(WantDelayMin, 80);
    retire_delay_max = rnd_range(0, 40);
    p_egress = rnd_range(20, 100);
    p_skip_dat = rnd_range(0, 30);
    p_extra_read = rnd_range(0, 30);
    p_rd_ready = rnd_range(15, 100);
    p_wr_ready = rnd_range(15, 100);
    p_amo_ready = rnd_range(15, 100);
    p_share = rnd_range(0, 100);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    automatic int unsigned seed = 1;
    automatic int unsigned round = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = 64'h9e6c_63d0_676a_9a99 ^ {32'(seed), 32'(seed) * 32'h9e37_79b9};
    end
    for (int i = 0; i < 8; i++) begin
      void'(rnd());
    end
    $display("tb_amo_modify: seed %0d, %0d modify jobs", seed, ModifyTarget);

    for (int m = 0; m < NB_MSHRS; m++) begin
      for (int b = 0; b < 2; b++) begin
        buf_data[m][b]   = rnd_data();
        buf_poison[m][b] = 1'(rnd());
      end
      done_cycle[m] = 0;
    end
    apply_reset(4);

    // Everything ready, traffic from the first cycle after reset
    p_alloc = 100;
    p_rd_ready = 100;
    p_wr_ready = 100;
    p_amo_ready = 100;
    p_share = 0;
    traffic_on = 1'b1;
    repeat (3000) @(posedge clk);
    drain("all ready");

    while ((round < 4 || modify_done < ModifyTarget) && fail_reason == "") begin
      set_random_knobs();
      traffic_on = 1'b1;
      repeat (rnd_range(1000, 4000)) @(posedge clk);
      if (round % 4 == 3) begin
        count("reset under traffic");
        apply_reset(rnd_range(1, 5));
      end else begin
        drain($sformatf("round %0d", round));
      end
      round += 1;
    end
    drain("end");

    $display("%0d modify jobs done, %0d plain reads, %0d staging reads, %0d rounds", modify_done,
             reads_done, io_reads, round);
    $display("done in the cycle of the last write: %0d", done_same_cycle);
    foreach (cases[name]) begin
      $display("  %-52s %0d", name, cases[name]);
    end
    foreach (required_cases[i]) begin
      if (!cases.exists(required_cases[i])) begin
        fail($sformatf("case never seen: %s", required_cases[i]));
      end
    end
    for (int op = 0; op < 7; op++) begin
      if (!cases.exists($sformatf("op %s", op_name(op)))) begin
        fail($sformatf("case never seen: op %s", op_name(op)));
      end
      for (int size = 0; size < 2; size++) begin
        for (int word = 0; word < 8; word += size + 1) begin
          for (int b = 0; b < 2; b++) begin
            if (combo[op][size][word][b] == 0) begin
              fail($sformatf("atomic %s %0d-bit at offset %0d never run", op_name(op),
                             (size != 0) ? 64 : 32, 32 * b + 4 * word));
            end
          end
        end
      end
    end

    if (fail_reason == "") begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors, first at %s", errors, fail_reason);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d%s", cycle,
               (fail_reason == "") ? "" : {", first error ", fail_reason});
      $fatal(1);
    end
  end

endmodule
