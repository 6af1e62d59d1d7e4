// Data array under test, with a line buffer model, a reference model of the
// banks' contents and scoreboards for every output

module nb_data_array_env
  import nb_pkg::*;
  import nb_ecc_ref_pkg::*;
#(
    parameter int unsigned LLC_SETS      = 256,
    parameter bit          FULL_PROGRAM  = 1'b1,
    parameter int unsigned RANDOM_CYCLES = 20000,
    parameter int unsigned SAMPLE_LINES  = 512
) (
    input  logic        clk,
    input  int unsigned seed,
    input  logic        start,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ROWS = LLC_SETS / NB_BANKS;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned LINES = ROWS * NB_LLC_WAYS;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned INJECT_QUIET = 32;

  // DUT
  logic               rst_n;
  logic               pipe_dat_req_valid_p4[       2];
  nb_bank_req_t       pipe_dat_req_p4      [       2];
  logic               dat_arb_credit_ret   [NB_BANKS];
  logic               dat_egr_valid        [NB_BANKS];
  nb_dat_msg_t        dat_egr_msg          [NB_BANKS];
  logic               dat_lb_fill_valid    [NB_BANKS];
  nb_lb_wr_t          dat_lb_fill          [NB_BANKS];
  logic               lb_dat_fill_room     [NB_BANKS];
  logic               dat_lb_rd_valid      [NB_BANKS];
  logic               lb_dat_rd_ready      [NB_BANKS];
  nb_lb_rd_t          dat_lb_rd            [NB_BANKS];
  logic               lb_dat_rdata_valid   [NB_BANKS];
  nb_lb_rdata_t       lb_dat_rdata         [NB_BANKS];
  logic               dat_trk_wr_done_valid[NB_BANKS];
  nb_trk_t            dat_trk_wr_done_id   [NB_BANKS];
  logic               dat_reg_err_valid    [NB_BANKS];
  nb_err_evt_t        dat_reg_err          [NB_BANKS];
  logic         [2:0] dat_reg_err_ce_words [NB_BANKS];
  logic         [2:0] dat_reg_err_ue_words [NB_BANKS];

  nb_data_array #(
      .LLC_SETS(LLC_SETS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_dat_req_valid_p4(pipe_dat_req_valid_p4),
      .pipe_dat_req_p4      (pipe_dat_req_p4),
      .dat_arb_credit_ret   (dat_arb_credit_ret),
      .dat_egr_valid        (dat_egr_valid),
      .dat_egr_msg          (dat_egr_msg),
      .dat_lb_fill_valid    (dat_lb_fill_valid),
      .dat_lb_fill          (dat_lb_fill),
      .lb_dat_fill_room     (lb_dat_fill_room),
      .dat_lb_rd_valid      (dat_lb_rd_valid),
      .lb_dat_rd_ready      (lb_dat_rd_ready),
      .dat_lb_rd            (dat_lb_rd),
      .lb_dat_rdata_valid   (lb_dat_rdata_valid),
      .lb_dat_rdata         (lb_dat_rdata),
      .dat_trk_wr_done_valid(dat_trk_wr_done_valid),
      .dat_trk_wr_done_id   (dat_trk_wr_done_id),
      .dat_reg_err_valid    (dat_reg_err_valid),
      .dat_reg_err          (dat_reg_err),
      .dat_reg_err_ce_words (dat_reg_err_ce_words),
      .dat_reg_err_ue_words (dat_reg_err_ue_words)
  );

  // Reference contents of every line, and the bit flips injected into the
  // RAM that no read has found yet
  logic        [255:0] model_data   [   NB_BANKS] [LINES] [2];
  logic                model_poison [   NB_BANKS] [LINES] [2];
  logic        [287:0] model_flip   [   NB_BANKS] [LINES] [2];
  nb_line_addr_t       model_addr   [   NB_BANKS] [LINES];
  int unsigned         line_pending [   NB_BANKS] [LINES];
  longint              line_touch   [   NB_BANKS] [LINES];

  // Line buffer contents seen by bank writes
  logic        [255:0] buffer_data  [NB_TRACKERS] [    2];
  logic                buffer_poison[NB_TRACKERS] [    2];
  bit                  buffer_busy  [NB_TRACKERS];

  // A request with the line address the test chose for it. The request
  // carries only the tag, and the address is what an error must report.
  typedef struct packed {
    nb_bank_req_t  req;
    nb_line_addr_t addr;
  } test_req_t;

  typedef struct packed {
    nb_err_kind_e kind;
    nb_line_addr_t line;
    logic [NB_LLC_ROW_W-1:0] row;
    nb_llc_way_t way;
    logic [2:0] ce_words;
    logic [2:0] ue_words;
  } err_exp_t;

  nb_dat_msg_t expect_egress      [NB_BANKS] [$];
  nb_lb_wr_t   expect_fill        [NB_BANKS] [$];
  nb_trk_t     expect_wr_done     [NB_BANKS] [$];
  err_exp_t    expect_err         [NB_BANKS] [$];
  int unsigned pushed_lines       [NB_BANKS] [$];
  int          credits            [NB_BANKS];

  longint      cycle;
  int unsigned seen_egress;
  int unsigned seen_fill;
  int unsigned seen_wr_done;
  int unsigned seen_ce;
  int unsigned seen_ue;
  int unsigned addr_checked_ce;
  int unsigned addr_checked_ue;
  nb_line_addr_t last_err_line[NB_BANKS];
  int unsigned pushes;
  int unsigned pair_pushes;
  int unsigned injections;
  int unsigned max_fill_level;
  longint      latency_push_cycle;
  int          latency_bank;
  int          measured_latency;

  // Line buffer side controls
  int unsigned rd_ready_percent;
  int unsigned drain_percent;
  bit          drain_now          [NB_BANKS];

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("%m [cycle %0d]: %s", cycle, message);
    end
  endfunction

  function automatic int unsigned line_index(nb_bank_req_t req);
    /* verilator no_inline_task */
    return int'(req.row) * NB_LLC_WAYS + int'(req.way);
  endfunction

  // Backdoor
  function automatic logic [287:0] ram_read(int bank, int unsigned row);
    case (bank)
      0: return u_dut.g_bank[0].u_data_ram.bd_read(row);
      1: return u_dut.g_bank[1].u_data_ram.bd_read(row);
      2: return u_dut.g_bank[2].u_data_ram.bd_read(row);
      default: return u_dut.g_bank[3].u_data_ram.bd_read(row);
    endcase
  endfunction

  function automatic void ram_write(int bank, int unsigned row, logic [287:0] value);
    case (bank)
      0: u_dut.g_bank[0].u_data_ram.bd_write(row, value);
      1: u_dut.g_bank[1].u_data_ram.bd_write(row, value);
      2: u_dut.g_bank[2].u_data_ram.bd_write(row, value);
      default: u_dut.g_bank[3].u_data_ram.bd_write(row, value);
    endcase
  endfunction

  function automatic logic [255:0] random_data();
    /* verilator no_inline_task */
    logic [255:0] value;
    for (int i = 0; i < 8; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic void store_line(int bank, int unsigned line);
    for (int beat = 0; beat < 2; beat++) begin
      ram_write(bank, line * 2 + beat, encode_beat(model_data[bank][line][beat], model_poison[bank][line][beat]
                ) ^ model_flip[bank][line][beat]);
    end
  endfunction

  // A read or scrub as the model sees it. A line with an error is repaired
  // before anything else touches it, so its contents become what was read.
  function automatic void model_read(int bank, int unsigned line, nb_line_addr_t addr, bit report,
                                     output ref_beat_t result[2]);
    bit any_error = 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      result[beat] = decode_beat(
          encode_beat(model_data[bank][line][beat], model_poison[bank][line][beat]) ^ model_flip[bank][line][beat]);
      if (result[beat].ce_words + result[beat].ue_words != 0) begin
        any_error = 1'b1;
        if (report) begin
          err_exp_t entry;
          entry.kind = result[beat].ue_words != 0 ? NB_ERR_DATA_UE : NB_ERR_DATA_CE;
          entry.line = addr;
          entry.row = NB_LLC_ROW_W'(line / NB_LLC_WAYS);
          entry.way = nb_llc_way_t'(line % NB_LLC_WAYS);
          entry.ce_words = 3'(result[beat].ce_words);
          entry.ue_words = 3'(result[beat].ue_words);
          expect_err[bank].push_back(entry);
        end
      end
    end
    if (any_error) begin
      for (int beat = 0; beat < 2; beat++) begin
        model_data[bank][line][beat]   = result[beat].data;
        model_poison[bank][line][beat] = result[beat].poison;
        model_flip[bank][line][beat]   = '0;
      end
    end
  endfunction

  // Effects of one pushed operation, in queue order
  function automatic void model_push(test_req_t test_req);
    nb_bank_req_t req;
    int bank;
    int unsigned line;
    ref_beat_t result[2];
    req  = test_req.req;
    bank = int'(req.bank);
    line = line_index(req);
    unique case (req.op)
      NB_BANK_READ_EGRESS: begin
        model_read(bank, line, test_req.addr, 1'b1, result);
        for (int beat = 0; beat < 2; beat++) begin
          nb_dat_msg_t msg;
          msg.core = req.hdr.core;
          msg.txn = req.hdr.txn;
          msg.trk = req.hdr.trk;
          msg.op = req.hdr.op;
          msg.state = req.hdr.state;
          msg.c4 = req.hdr.c4;
          msg.data = result[beat].data;
          msg.poison = result[beat].poison;
          msg.last = beat[0];
          expect_egress[bank].push_back(msg);
        end
      end
      NB_BANK_READ_BUF: begin
        model_read(bank, line, test_req.addr, 1'b1, result);
        for (int beat = 0; beat < 2; beat++) begin
          nb_lb_wr_t fill;
          fill.trk = req.trk;
          fill.beat = beat[0];
          fill.data = result[beat].data;
          fill.poison = result[beat].poison;
          expect_fill[bank].push_back(fill);
        end
      end
      NB_BANK_SCRUB: begin
        model_read(bank, line, test_req.addr, 1'b1, result);
      end
      default: begin
        for (int beat = 0; beat < 2; beat++) begin
          model_data[bank][line][beat]   = buffer_data[req.trk][beat];
          model_poison[bank][line][beat] = buffer_poison[req.trk][beat];
          model_flip[bank][line][beat]   = '0;
        end
        model_addr[bank][line] = test_req.addr;
        expect_wr_done[bank].push_back(req.trk);
        buffer_busy[req.trk] = 1'b1;
      end
    endcase
    line_pending[bank][line]++;
    pushed_lines[bank].push_back(line);
    credits[bank]--;
  endfunction

  // A line address that maps to this bank and row, with the given bits above them
  function automatic nb_line_addr_t place_addr(nb_line_addr_t upper, int bank, int unsigned line);
    /* verilator no_inline_task */
    nb_line_addr_t addr;
    addr = upper;
    addr[NB_BANK_W-1:0] = nb_bank_t'(bank);
    addr[NB_BANK_W+:ROW_BITS] = ROW_BITS'(line / NB_LLC_WAYS);
    return addr;
  endfunction

  function automatic nb_line_addr_t random_line_addr(int bank, int unsigned line);
    /* verilator no_inline_task */
    return place_addr(NB_LINE_ADDR_W'({$urandom(), $urandom()}), bank, line);
  endfunction

  // Reads and scrubs name the line held in the way, and a write brings a new one
  function automatic test_req_t make_req(nb_bank_op_e op, int bank, int unsigned line, nb_trk_t trk);
    test_req_t test_req;
    nb_bank_req_t req;
    test_req.addr = op == NB_BANK_WRITE_BUF ? random_line_addr(bank, line) : model_addr[bank][line];
    req.op = op;
    req.bank = nb_bank_t'(bank);
    req.row = NB_LLC_ROW_W'(line / NB_LLC_WAYS);
    req.way = nb_llc_way_t'(line % NB_LLC_WAYS);
    req.tag = test_req.addr[NB_LINE_ADDR_W-1:NB_LLC_TAG_LSB];
    req.trk = trk;
    req.hdr.core = nb_core_t'($urandom());
    req.hdr.txn = nb_txn_t'($urandom());
    req.hdr.trk = nb_trk_t'($urandom_range(NB_TRACKERS - 1));
    req.hdr.op = nb_dat_op_e'($urandom_range(1));
    req.hdr.state = nb_mesi_e'($urandom_range(3));
    req.hdr.c4 = $urandom_range(1);
    test_req.req = req;
    return test_req;
  endfunction

  // A write source: a free buffer filled with fresh data
  function automatic int pick_write_buffer(int unsigned poison_percent);
    int trk;
    for (int attempt = 0; attempt < 16; attempt++) begin
      trk = $urandom_range(NB_TRACKERS - 1);
      if (!buffer_busy[trk]) begin
        for (int beat = 0; beat < 2; beat++) begin
          buffer_data[trk][beat]   = random_data();
          buffer_poison[trk][beat] = $urandom_range(99) < poison_percent;
        end
        return trk;
      end
    end
    return -1;
  endfunction

  // One cycle of the P4 push port
  task automatic push(test_req_t first, bit two, test_req_t second);
    int bank;
    bank = int'(first.req.bank);
    while (credits[bank] < (two ? 2 : 1)) begin
      @(negedge clk);
    end
    pipe_dat_req_valid_p4[0] = 1'b1;
    pipe_dat_req_p4[0] = first.req;
    model_push(first);
    pipe_dat_req_valid_p4[1] = two;
    pipe_dat_req_p4[1] = second.req;
    if (two) begin
      model_push(second);
      pair_pushes++;
    end
    pushes++;
    @(negedge clk);
    pipe_dat_req_valid_p4[0] = 1'b0;
    pipe_dat_req_valid_p4[1] = 1'b0;
  endtask

  task automatic push_one(test_req_t req);
    push(req, 1'b0, req);
  endtask

  function automatic bit idle();
    for (int b = 0; b < NB_BANKS; b++) begin
      if (credits[b] != QUEUE_DEPTH || expect_egress[b].size() != 0 || expect_fill[b].size() != 0 ||
          expect_wr_done[b].size() != 0 || expect_err[b].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (!idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      fail($sformatf("outputs still owed after %0d cycles", limit));
    end
    repeat (INJECT_QUIET) @(negedge clk);
  endtask

  // Flip one bit (single) or two bits of one word (double), in data or
  // check bits, of an idle line
  function automatic void inject(int bank, int unsigned line, int beat, bit double_error);
    logic [287:0] mask;
    int word;
    int first_bit;
    int second_bit;
    mask = '0;
    word = $urandom_range(3);
    first_bit = $urandom_range(71);
    second_bit = (first_bit + 1 + $urandom_range(70)) % 72;
    mask[first_bit<64?word*64+first_bit : 256+word*8+first_bit-64] = 1'b1;
    if (double_error) begin
      mask[second_bit<64?word*64+second_bit : 256+word*8+second_bit-64] = 1'b1;
    end
    model_flip[bank][line][beat] ^= mask;
    ram_write(bank, line * 2 + beat, ram_read(bank, line * 2 + beat) ^ mask);
    injections++;
  endfunction

  function automatic bit line_quiet(int bank, int unsigned line);
    if (line_pending[bank][line] != 0 || cycle - line_touch[bank][line] < INJECT_QUIET) begin
      return 1'b0;
    end
    return model_flip[bank][line][0] == '0 && model_flip[bank][line][1] == '0;
  endfunction

  // Scoreboards and line buffer model
  bit          rd_granted_q    [NB_BANKS];
  nb_lb_rd_t   rd_granted_req_q[NB_BANKS];
  bit          rd_wait_q       [NB_BANKS];
  nb_lb_rd_t   rd_wait_req_q   [NB_BANKS];
  int unsigned fill_level      [NB_BANKS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NB_BANKS; b++) begin
        lb_dat_rdata_valid[b] <= 1'b0;
        lb_dat_fill_room[b]   <= 1'b1;
        fill_level[b] = 0;
        rd_wait_q[b]  = 1'b0;
      end
    end else begin
      cycle++;
      for (int b = 0; b < NB_BANKS; b++) begin
        int unsigned level;

        // Queue slots come back one per operation, in push order
        if (dat_arb_credit_ret[b]) begin
          credits[b]++;
          if (credits[b] > QUEUE_DEPTH) begin
            fail($sformatf("bank %0d returned a credit it never took", b));
          end
          if (pushed_lines[b].size() == 0) begin
            fail($sformatf("bank %0d returned a credit with nothing queued", b));
          end else begin
            int unsigned line;
            line = pushed_lines[b].pop_front();
            line_pending[b][line]--;
            line_touch[b][line] = cycle;
          end
        end

        if (dat_egr_valid[b]) begin
          seen_egress++;
          if (latency_bank == b && measured_latency < 0) begin
            measured_latency = int'(cycle - latency_push_cycle);
          end
          if (expect_egress[b].size() == 0) begin
            fail($sformatf("bank %0d sent an egress beat nobody asked for", b));
          end else begin
            nb_dat_msg_t expected;
            expected = expect_egress[b].pop_front();
            if (dat_egr_msg[b] !== expected) begin
              fail($sformatf("bank %0d egress beat %p, expected %p", b, dat_egr_msg[b], expected));
            end
          end
        end

        level = fill_level[b];
        if (dat_lb_fill_valid[b]) begin
          seen_fill++;
          level++;
          if (expect_fill[b].size() == 0) begin
            fail($sformatf("bank %0d sent a fill beat nobody asked for", b));
          end else begin
            nb_lb_wr_t expected;
            expected = expect_fill[b].pop_front();
            if (dat_lb_fill[b] !== expected) begin
              fail($sformatf(
                   "bank %0d fill beat trk %0d beat %0d poison %0d, expected trk %0d beat %0d poison %0d%s",
                   b,
                   dat_lb_fill[b].trk,
                   dat_lb_fill[b].beat,
                   dat_lb_fill[b].poison,
                   expected.trk,
                   expected.beat,
                   expected.poison,
                   dat_lb_fill[b].data !== expected.data ? ", data differs" : ""
                   ));
            end
          end
        end
        if (fill_level[b] != 0 && drain_now[b]) begin
          level--;
        end
        if (level > 2) begin
          fail($sformatf("bank %0d overflowed its two-beat fill FIFO", b));
        end
        if (level > max_fill_level) begin
          max_fill_level = level;
        end
        fill_level[b] = level;
        lb_dat_fill_room[b] <= level == 0;

        if (dat_trk_wr_done_valid[b]) begin
          seen_wr_done++;
          if (expect_wr_done[b].size() == 0) begin
            fail($sformatf("bank %0d reported a write nobody asked for", b));
          end else begin
            nb_trk_t expected;
            expected = expect_wr_done[b].pop_front();
            if (dat_trk_wr_done_id[b] !== expected) begin
              fail($sformatf("bank %0d write done for trk %0d, expected %0d", b, dat_trk_wr_done_id[b], expected));
            end
            buffer_busy[dat_trk_wr_done_id[b]] = 1'b0;
          end
        end

        if (dat_reg_err_valid[b]) begin
          if (dat_reg_err[b].kind == NB_ERR_DATA_UE) seen_ue++;
          else seen_ce++;
          if (expect_err[b].size() == 0) begin
            fail($sformatf("bank %0d reported an error nobody expected: %p", b, dat_reg_err[b]));
          end else begin
            err_exp_t expected;
            expected = expect_err[b].pop_front();
            if (dat_reg_err[b].kind !== expected.kind || dat_reg_err[b].bank !== nb_bank_t'(b) ||
                dat_reg_err[b].row !== NB_SF_ROW_W'(expected.row) || dat_reg_err[b].way !== expected.way ||
                dat_reg_err[b].line !== expected.line ||
                dat_reg_err_ce_words[b] !== expected.ce_words ||
                dat_reg_err_ue_words[b] !== expected.ue_words) begin
              fail($sformatf(
                   "bank %0d error %p ce %0d ue %0d, expected %p",
                   b,
                   dat_reg_err[b],
                   dat_reg_err_ce_words[b],
                   dat_reg_err_ue_words[b],
                   expected
                   ));
            end else if (expected.kind == NB_ERR_DATA_UE) begin
              addr_checked_ue++;
            end else begin
              addr_checked_ce++;
            end
          end
          last_err_line[b] = dat_reg_err[b].line;
        end

        // A buffer read waits with its request unchanged until granted
        if (rd_wait_q[b] && (!dat_lb_rd_valid[b] || dat_lb_rd[b] !== rd_wait_req_q[b])) begin
          fail($sformatf("bank %0d dropped or changed a buffer read before its grant", b));
        end
        rd_wait_q[b] = dat_lb_rd_valid[b] && !lb_dat_rd_ready[b];
        rd_wait_req_q[b] = dat_lb_rd[b];

        // Read data one cycle after the grant
        lb_dat_rdata_valid[b] <= dat_lb_rd_valid[b] && lb_dat_rd_ready[b];
        if (dat_lb_rd_valid[b] && lb_dat_rd_ready[b]) begin
          lb_dat_rdata[b].data   <= buffer_data[dat_lb_rd[b].trk][dat_lb_rd[b].beat];
          lb_dat_rdata[b].poison <= buffer_poison[dat_lb_rd[b].trk][dat_lb_rd[b].beat];
          if (!buffer_busy[dat_lb_rd[b].trk]) begin
            fail($sformatf("bank %0d read buffer %0d, which holds no queued write", b, dat_lb_rd[b].trk));
          end
        end else begin
          lb_dat_rdata[b] <= 'x;
        end
      end
    end
  end

  // Backpressure on the line buffer side, from its own generator so that
  // it follows the seed
  logic [31:0] pressure_state;

  function automatic int unsigned pressure_next();
    pressure_state ^= pressure_state << 13;
    pressure_state ^= pressure_state >> 17;
    pressure_state ^= pressure_state << 5;
    return pressure_state % 100;
  endfunction

  always @(negedge clk) begin
    for (int b = 0; b < NB_BANKS; b++) begin
      lb_dat_rd_ready[b] = pressure_next() < rd_ready_percent;
      drain_now[b] = pressure_next() < drain_percent;
    end
  end

  // Reset, and everything the reset throws away
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    pipe_dat_req_valid_p4[0] = 1'b0;
    pipe_dat_req_valid_p4[1] = 1'b0;
    // Lines with work in flight may hold old or new data, so the RAM is set
    // back to the model's view of them
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int unsigned line = 0; line < LINES; line++) begin
        if (line_pending[b][line] != 0 || cycle - line_touch[b][line] < INJECT_QUIET) begin
          for (int beat = 0; beat < 2; beat++) begin
            model_flip[b][line][beat] = '0;
          end
          store_line(b, line);
          line_pending[b][line] = 0;
        end
      end
      expect_egress[b].delete();
      expect_fill[b].delete();
      expect_wr_done[b].delete();
      expect_err[b].delete();
      pushed_lines[b].delete();
      credits[b] = QUEUE_DEPTH;
    end
    for (int t = 0; t < NB_TRACKERS; t++) begin
      buffer_busy[t] = 1'b0;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Random traffic. Half the lines come from a small hot set per bank so
  // that operations on one line meet in the queue.
  task automatic random_traffic(int unsigned cycles, bit with_injection, int unsigned reset_at);
    int unsigned hot[NB_BANKS][8];
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int i = 0; i < 8; i++) begin
        hot[b][i] = $urandom_range(LINES - 1);
      end
    end
    for (int unsigned step = 0; step < cycles; step++) begin
      int bank;
      int unsigned line;
      test_req_t first;
      test_req_t second;
      int pick;
      int trk;

      if (step % 2000 == 0) begin
        rd_ready_percent = $urandom_range(20, 100);
        drain_percent = $urandom_range(10, 100);
      end

      if (reset_at != 0 && step == reset_at) begin
        apply_reset($urandom_range(1, 4));
        // First cycle after the reset
        bank = $urandom_range(NB_BANKS - 1);
        push_one(make_req(NB_BANK_READ_EGRESS, bank, $urandom_range(LINES - 1), '0));
        continue;
      end

      if (with_injection && $urandom_range(49) == 0) begin
        bank = $urandom_range(NB_BANKS - 1);
        line = $urandom_range(1) ? hot[bank][$urandom_range(7)] : $urandom_range(LINES - 1);
        if (line_quiet(bank, line)) begin
          inject(bank, line, $urandom_range(1), $urandom_range(2) == 0);
        end
      end

      if ($urandom_range(99) >= 60) begin
        @(negedge clk);
        continue;
      end

      bank = $urandom_range(NB_BANKS - 1);
      line = $urandom_range(1) ? hot[bank][$urandom_range(7)] : $urandom_range(LINES - 1);
      pick = $urandom_range(99);
      if (pick < 25) begin
        // A victim read, then the write that replaces it
        trk = pick_write_buffer(10);
        if (trk < 0) begin
          @(negedge clk);
          continue;
        end
        first = make_req(NB_BANK_READ_BUF, bank, line, nb_trk_t'($urandom_range(NB_TRACKERS - 1)));
        second =
            make_req(NB_BANK_WRITE_BUF, bank, $urandom_range(1) ? line : $urandom_range(LINES - 1), nb_trk_t'(trk));
        push(first, 1'b1, second);
      end else if (pick < 30) begin
        // Two reads in one pass
        first = make_req(NB_BANK_READ_EGRESS, bank, line, '0);
        second =
            make_req(NB_BANK_READ_BUF, bank, $urandom_range(LINES - 1), nb_trk_t'($urandom_range(NB_TRACKERS - 1)));
        push(first, 1'b1, second);
      end else if (pick < 60) begin
        push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
      end else if (pick < 72) begin
        push_one(make_req(NB_BANK_READ_BUF, bank, line, nb_trk_t'($urandom_range(NB_TRACKERS - 1))));
      end else if (pick < 95) begin
        trk = pick_write_buffer(10);
        if (trk < 0) begin
          @(negedge clk);
          continue;
        end
        push_one(make_req(NB_BANK_WRITE_BUF, bank, line, nb_trk_t'(trk)));
      end else begin
        push_one(make_req(NB_BANK_SCRUB, bank, line, '0));
      end
    end
  endtask

  // Every stored row equals the model, with the flips not yet found
  task automatic check_rows();
    int unsigned bad = 0;
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int unsigned line = 0; line < LINES; line++) begin
        for (int beat = 0; beat < 2; beat++) begin
          logic [287:0] expected;
          logic [287:0] stored;
          expected = encode_beat(model_data[b][line][beat], model_poison[b][line][beat]) ^ model_flip[b][line][beat];
          stored   = ram_read(b, line * 2 + beat);
          if (stored !== expected) begin
            bad++;
            if (bad <= 3) begin
              fail($sformatf("bank %0d line %0d beat %0d stored %h, expected %h", b, line, beat, stored, expected));
            end
          end
        end
      end
    end
    if (bad != 0) begin
      fail($sformatf("%0d stored rows differ from the model", bad));
    end
  endtask

  // Clean contents for a directed error case, since a random line may hold
  // a poisoned beat, on which an injected error reads differently
  function automatic void fresh_line(int bank, int unsigned line);
    for (int beat = 0; beat < 2; beat++) begin
      model_data[bank][line][beat]   = random_data();
      model_poison[bank][line][beat] = 1'b0;
      model_flip[bank][line][beat]   = '0;
    end
    store_line(bank, line);
  endfunction

  // One report since count_before, and it named the line the test drove
  function automatic void expect_error_at(int bank, int unsigned line, int unsigned count_before,
                                          int unsigned count_after, string what);
    if (count_after != count_before + 1) begin
      fail($sformatf("%s: %0d reports with the driven address, expected 1", what, count_after - count_before));
    end else if (last_err_line[bank] !== model_addr[bank][line]) begin
      fail($sformatf("%s: reported line %h, drove %h", what, last_err_line[bank], model_addr[bank][line]));
    end
  endfunction

  // Directed cases
  task automatic directed();
    int bank;
    int unsigned line;
    int trk;
    int unsigned count_before;
    logic [287:0] row;
    test_req_t first;
    test_req_t second;

    rd_ready_percent = 100;
    drain_percent = 100;

    // Fresh check bits and the poison pattern, as the specification encodes
    bank = 1;
    line = 77;
    trk = pick_write_buffer(0);
    buffer_poison[trk][1] = 1'b1;
    push_one(make_req(NB_BANK_WRITE_BUF, bank, line, nb_trk_t'(trk)));
    drain(200);
    for (int beat = 0; beat < 2; beat++) begin
      row = ram_read(bank, line * 2 + beat);
      if (row !== encode_beat(buffer_data[trk][beat], beat == 1)) begin
        fail($sformatf("written beat %0d stored as %h", beat, row));
      end
    end
    for (int word = 0; word < 4; word++) begin
      if (row[256+word*8+:8] !== (encode_word(row[word*64+:64]) ^ 8'h7f)) begin
        fail($sformatf("poisoned beat word %0d lacks the 8'h7f pattern", word));
      end
    end

    // Poison out: a poisoned beat reads back poisoned, with no error
    push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
    drain(200);

    // Unloaded latency from the push to the first egress beat
    bank = 2;
    latency_bank = bank;
    measured_latency = -1;
    latency_push_cycle = cycle + 1;
    push_one(make_req(NB_BANK_READ_EGRESS, bank, 5, '0));
    drain(200);
    latency_bank = -1;
    if (measured_latency < 0 || measured_latency > 5) begin
      fail($sformatf("unloaded read latency %0d cycles, limit 5", measured_latency));
    end

    // A double-bit error is returned poisoned, reported once and rewritten
    // with the poison pattern
    bank = 0;
    line = 300;
    fresh_line(bank, line);
    inject(bank, line, 0, 1'b1);
    count_before = seen_ue;
    for (int i = 0; i < 3; i++) begin
      push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
    end
    drain(200);
    if (seen_ue != count_before + 1) begin
      fail($sformatf("double-bit error reported %0d times over three reads", seen_ue - count_before));
    end
    if (!decode_beat(ram_read(bank, line * 2)).poison || decode_beat(ram_read(bank, line * 2)).ue_words != 0) begin
      fail("double-bit error not rewritten with the poison pattern");
    end

    // Back-to-back reads of a line with an error: the second must wait for
    // the repair, so the error still counts once
    line = 301;
    fresh_line(bank, line);
    inject(bank, line, 1, 1'b0);
    count_before = seen_ce;
    first = make_req(NB_BANK_READ_EGRESS, bank, line, '0);
    second = make_req(NB_BANK_READ_BUF, bank, line, 7'd3);
    push(first, 1'b1, second);
    push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
    drain(200);
    if (seen_ce != count_before + 1) begin
      fail($sformatf("single-bit error reported %0d times over three reads", seen_ce - count_before));
    end

    // Single-bit errors in a data bit and in a check bit, found by a scrub
    for (int kind = 0; kind < 2; kind++) begin
      logic [287:0] mask;
      line = 400 + kind;
      fresh_line(bank, line);
      mask = '0;
      mask[kind==0?130 : 270] = 1'b1;
      model_flip[bank][line][1] = mask;
      ram_write(bank, line * 2 + 1, ram_read(bank, line * 2 + 1) ^ mask);
      injections++;
      count_before = seen_ce;
      push_one(make_req(NB_BANK_SCRUB, bank, line, '0));
      drain(200);
      if (seen_ce != count_before + 1) begin
        fail("scrub did not report a single-bit error");
      end
      if (ram_read(bank, line * 2 + 1) !== encode_beat(model_data[bank][line][1], model_poison[bank][line][1])) begin
        fail("scrub did not correct a single-bit error in place");
      end
    end

    // Scrub of a double-bit error, then a read that sees only poison
    line = 402;
    fresh_line(bank, line);
    inject(bank, line, 0, 1'b1);
    count_before = seen_ue;
    push_one(make_req(NB_BANK_SCRUB, bank, line, '0));
    push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
    drain(200);
    if (seen_ue != count_before + 1) begin
      fail("scrub and read of a double-bit error did not report it exactly once");
    end

    // Full line addresses in error reports: a corrected error on a buffer
    // read, an uncorrectable one on a hit read, a scrub with another read
    // queued behind it, and a line that a write has just replaced
    bank = 2;
    line = 500;
    fresh_line(bank, line);
    model_addr[bank][line] = place_addr('1, bank, line);
    inject(bank, line, 1, 1'b0);
    count_before = addr_checked_ce;
    push_one(make_req(NB_BANK_READ_BUF, bank, line, 7'd5));
    drain(200);
    expect_error_at(bank, line, count_before, addr_checked_ce, "corrected error on a buffer read");

    line = 501;
    fresh_line(bank, line);
    model_addr[bank][line] = place_addr(NB_LINE_ADDR_W'(42'h2AA_AAAA_AAAA), bank, line);
    inject(bank, line, 0, 1'b1);
    count_before = addr_checked_ue;
    push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
    drain(200);
    expect_error_at(bank, line, count_before, addr_checked_ue, "uncorrectable error on a hit read");

    line = 502;
    fresh_line(bank, line);
    fresh_line(bank, line + 1);
    model_addr[bank][line] = place_addr(NB_LINE_ADDR_W'(42'h155_5555_5555), bank, line);
    model_addr[bank][line+1] = place_addr('0, bank, line + 1);
    inject(bank, line, 1, 1'b0);
    count_before = addr_checked_ce;
    push_one(make_req(NB_BANK_SCRUB, bank, line, '0));
    push_one(make_req(NB_BANK_READ_EGRESS, bank, line + 1, '0));
    drain(200);
    expect_error_at(bank, line, count_before, addr_checked_ce, "corrected error found by a scrub");

    line = 504;
    trk = pick_write_buffer(0);
    push_one(make_req(NB_BANK_WRITE_BUF, bank, line, nb_trk_t'(trk)));
    drain(200);
    inject(bank, line, 0, 1'b1);
    count_before = addr_checked_ue;
    push_one(make_req(NB_BANK_READ_BUF, bank, line, 7'd6));
    drain(200);
    expect_error_at(bank, line, count_before, addr_checked_ue, "uncorrectable error after a write");

    // Victim read ahead of the write that replaces it, then a read of the
    // new line
    bank = 3;
    line = 123;
    trk = pick_write_buffer(0);
    first = make_req(NB_BANK_READ_BUF, bank, line, 7'd9);
    second = make_req(NB_BANK_WRITE_BUF, bank, line, nb_trk_t'(trk));
    push(first, 1'b1, second);
    push_one(make_req(NB_BANK_READ_EGRESS, bank, line, '0));
    drain(200);

    // Fill room: with the line buffer not draining, reads into buffers
    // wait while the other banks carry on
    drain_percent = 0;
    for (int i = 0; i < 4; i++) begin
      push_one(make_req(NB_BANK_READ_BUF, 0, 10 + i, nb_trk_t'(i)));
      push_one(make_req(NB_BANK_READ_EGRESS, 1, 10 + i, '0));
    end
    repeat (40) @(negedge clk);
    if (expect_egress[1].size() != 0) begin
      fail("a stalled fill in bank 0 held up bank 1");
    end
    if (expect_fill[0].size() != 6) begin
      fail($sformatf("bank 0 sent %0d fill beats into a full FIFO", 8 - expect_fill[0].size()));
    end
    drain_percent = 100;
    drain(400);

    // Write back to back, and write after write of one line
    bank = 2;
    for (int i = 0; i < 6; i++) begin
      trk = pick_write_buffer(20);
      push_one(make_req(NB_BANK_WRITE_BUF, bank, 600 + (i % 2), nb_trk_t'(trk)));
    end
    push_one(make_req(NB_BANK_READ_EGRESS, bank, 600, '0));
    push_one(make_req(NB_BANK_READ_EGRESS, bank, 601, '0));
    drain(400);
  endtask

  task automatic read_lines(int unsigned count, bit every);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned flat;
      flat = every ? i : $urandom_range(NB_BANKS * LINES - 1);
      push_one(make_req(NB_BANK_READ_EGRESS, flat % NB_BANKS, flat / NB_BANKS, '0));
    end
    drain(LINES * 4);
  endtask

  initial begin
    int unsigned local_seed;
    errors = 0;
    done = 1'b0;
    cycle = 0;
    pushes = 0;
    pair_pushes = 0;
    injections = 0;
    seen_egress = 0;
    seen_fill = 0;
    seen_wr_done = 0;
    seen_ce = 0;
    seen_ue = 0;
    addr_checked_ce = 0;
    addr_checked_ue = 0;
    max_fill_level = 0;
    latency_bank = -1;
    measured_latency = -1;
    rd_ready_percent = 100;
    drain_percent = 100;
    rst_n = 1'b0;
    pipe_dat_req_valid_p4[0] = 1'b0;
    pipe_dat_req_valid_p4[1] = 1'b0;
    pipe_dat_req_p4[0] = '0;
    pipe_dat_req_p4[1] = '0;
    for (int b = 0; b < NB_BANKS; b++) begin
      credits[b] = QUEUE_DEPTH;
      for (int unsigned line = 0; line < LINES; line++) begin
        line_pending[b][line] = 0;
        line_touch[b][line]   = -INJECT_QUIET;
      end
    end
    for (int t = 0; t < NB_TRACKERS; t++) begin
      buffer_busy[t] = 1'b0;
    end

    pressure_state = 32'h1234_5678;
    wait (start);
    local_seed = seed;
    void'($urandom(local_seed));
    pressure_state = 32'h9e37_79b9 ^ seed ^ LLC_SETS;

    // Data arrays start unknown; give every line random contents
    for (int b = 0; b < NB_BANKS; b++) begin
      for (int unsigned line = 0; line < LINES; line++) begin
        for (int beat = 0; beat < 2; beat++) begin
          model_data[b][line][beat]   = random_data();
          model_poison[b][line][beat] = $urandom_range(19) == 0;
          model_flip[b][line][beat]   = '0;
        end
        model_addr[b][line] = random_line_addr(b, line);
        store_line(b, line);
      end
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (FULL_PROGRAM) begin
      directed();
      read_lines(NB_BANKS * LINES, 1'b1);
      random_traffic(RANDOM_CYCLES, 1'b1, RANDOM_CYCLES / 2);
    end else begin
      read_lines(SAMPLE_LINES, 1'b0);
      random_traffic(RANDOM_CYCLES, 1'b1, 0);
    end
    drain(2000);
    check_rows();

    if (pushes < 100 || seen_egress == 0 || seen_fill == 0 || seen_wr_done == 0) begin
      fail($sformatf(
           "too little traffic: %0d pushes, %0d egress, %0d fill, %0d writes",
           pushes,
           seen_egress,
           seen_fill,
           seen_wr_done
           ));
    end
    if (FULL_PROGRAM && (addr_checked_ce == 0 || addr_checked_ue == 0 || max_fill_level < 2)) begin
      fail($sformatf(
           "no error case hit: %0d corrected, %0d uncorrectable with the driven address, fill level %0d",
           addr_checked_ce, addr_checked_ue, max_fill_level));
    end
    $display(
        "%m: LLC_SETS %0d: %0d pushes (%0d pairs), %0d egress and %0d fill beats, %0d writes, %0d injections, %0d corrected and %0d uncorrectable beats reported (%0d and %0d with the driven line address), read latency %0d",
        LLC_SETS, pushes, pair_pushes, seen_egress, seen_fill, seen_wr_done, injections, seen_ce, seen_ue,
        addr_checked_ce, addr_checked_ue, measured_latency);
    done = 1'b1;
  end

endmodule
