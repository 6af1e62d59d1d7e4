// Unit test of nb_mem_port against a random AXI slave and a line-buffer model

module tb_mem_port;
  import nb_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned IdSpace = 1 << NB_MEM_ID_W;
  localparam int unsigned PerfLatency = 60;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [1:0] RespExokay = 2'b01;

  function automatic logic [1:0] error_resp();
    case (rnd() % 3)
      0: return RespSlverr;
      1: return RespDecerr;
      default: return RespExokay;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = !clk;

  logic                           trk_mem_rd_valid;
  logic                           mem_trk_rd_ready;
  nb_mem_req_t                    trk_mem_rd;
  logic                           mem_trk_rd_done_valid;
  nb_trk_t                        mem_trk_rd_done_id;
  logic                           mem_trk_rd_done_err;
  logic                           trk_mem_wr_valid;
  logic                           mem_trk_wr_ready;
  nb_mem_req_t                    trk_mem_wr;
  logic                           mem_trk_wr_done_valid;
  nb_trk_t                        mem_trk_wr_done_id;
  logic                           mem_lb_wr_valid;
  logic                           lb_mem_wr_ready;
  nb_lb_wr_t                      mem_lb_wr;
  logic                           mem_lb_rd_valid;
  logic                           lb_mem_rd_ready;
  nb_lb_rd_t                      mem_lb_rd;
  logic                           lb_mem_rdata_valid;
  nb_lb_rdata_t                   lb_mem_rdata;
  logic         [            5:0] reg_mem_rd_cap;
  logic         [            5:0] reg_mem_wr_cap;
  logic                           mem_reg_err_valid[NB_MEM_ERR_SOURCES];
  nb_err_evt_t                    mem_reg_err      [NB_MEM_ERR_SOURCES];
  logic                           slice_mem_awvalid;
  logic                           mem_slice_awready;
  logic         [NB_MEM_ID_W-1:0] slice_mem_awid;
  nb_addr_t                       slice_mem_awaddr;
  logic         [            7:0] slice_mem_awlen;
  logic         [            2:0] slice_mem_awsize;
  logic         [            1:0] slice_mem_awburst;
  logic         [            3:0] slice_mem_awcache;
  logic         [            2:0] slice_mem_awprot;
  logic                           slice_mem_wvalid;
  logic                           mem_slice_wready;
  nb_data_t                       slice_mem_wdata;
  logic         [  NB_STRB_W-1:0] slice_mem_wstrb;
  logic                           slice_mem_wlast;
  logic                           slice_mem_wuser;
  logic                           mem_slice_bvalid;
  logic                           slice_mem_bready;
  logic         [NB_MEM_ID_W-1:0] mem_slice_bid;
  logic         [            1:0] mem_slice_bresp;
  logic                           slice_mem_arvalid;
  logic                           mem_slice_arready;
  logic         [NB_MEM_ID_W-1:0] slice_mem_arid;
  nb_addr_t                       slice_mem_araddr;
  logic         [            7:0] slice_mem_arlen;
  logic         [            2:0] slice_mem_arsize;
  logic         [            1:0] slice_mem_arburst;
  logic         [            3:0] slice_mem_arcache;
  logic         [            2:0] slice_mem_arprot;
  logic                           mem_slice_rvalid;
  logic                           slice_mem_rready;
  logic         [NB_MEM_ID_W-1:0] mem_slice_rid;
  nb_data_t                       mem_slice_rdata;
  logic         [            1:0] mem_slice_rresp;
  logic                           mem_slice_rlast;
  logic                           mem_slice_ruser;

  nb_mem_port u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_id   (mem_trk_rd_done_id),
      .mem_trk_rd_done_err  (mem_trk_rd_done_err),
      .trk_mem_wr_valid     (trk_mem_wr_valid),
      .mem_trk_wr_ready     (mem_trk_wr_ready),
      .trk_mem_wr           (trk_mem_wr),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_id   (mem_trk_wr_done_id),
      .mem_lb_wr_valid      (mem_lb_wr_valid),
      .lb_mem_wr_ready      (lb_mem_wr_ready),
      .mem_lb_wr            (mem_lb_wr),
      .mem_lb_rd_valid      (mem_lb_rd_valid),
      .lb_mem_rd_ready      (lb_mem_rd_ready),
      .mem_lb_rd            (mem_lb_rd),
      .lb_mem_rdata_valid   (lb_mem_rdata_valid),
      .lb_mem_rdata         (lb_mem_rdata),
      .reg_mem_rd_cap       (reg_mem_rd_cap),
      .reg_mem_wr_cap       (reg_mem_wr_cap),
      .mem_reg_err_valid    (mem_reg_err_valid),
      .mem_reg_err          (mem_reg_err),
      .mem_maint_wpt_valid  (),
      .slice_mem_awvalid    (slice_mem_awvalid),
      .mem_slice_awready    (mem_slice_awready),
      .slice_mem_awid       (slice_mem_awid),
      .slice_mem_awaddr     (slice_mem_awaddr),
      .slice_mem_awlen      (slice_mem_awlen),
      .slice_mem_awsize     (slice_mem_awsize),
      .slice_mem_awburst    (slice_mem_awburst),
      .slice_mem_awcache    (slice_mem_awcache),
      .slice_mem_awprot     (slice_mem_awprot),
      .slice_mem_wvalid     (slice_mem_wvalid),
      .mem_slice_wready     (mem_slice_wready),
      .slice_mem_wdata      (slice_mem_wdata),
      .slice_mem_wstrb      (slice_mem_wstrb),
      .slice_mem_wlast      (slice_mem_wlast),
      .slice_mem_wuser      (slice_mem_wuser),
      .mem_slice_bvalid     (mem_slice_bvalid),
      .slice_mem_bready     (slice_mem_bready),
      .mem_slice_bid        (mem_slice_bid),
      .mem_slice_bresp      (mem_slice_bresp),
      .slice_mem_arvalid    (slice_mem_arvalid),
      .mem_slice_arready    (mem_slice_arready),
      .slice_mem_arid       (slice_mem_arid),
      .slice_mem_araddr     (slice_mem_araddr),
      .slice_mem_arlen      (slice_mem_arlen),
      .slice_mem_arsize     (slice_mem_arsize),
      .slice_mem_arburst    (slice_mem_arburst),
      .slice_mem_arcache    (slice_mem_arcache),
      .slice_mem_arprot     (slice_mem_arprot),
      .mem_slice_rvalid     (mem_slice_rvalid),
      .slice_mem_rready     (slice_mem_rready),
      .mem_slice_rid        (mem_slice_rid),
      .mem_slice_rdata      (mem_slice_rdata),
      .mem_slice_rresp      (mem_slice_rresp),
      .mem_slice_rlast      (mem_slice_rlast),
      .mem_slice_ruser      (mem_slice_ruser)
  );

  // ---------------------------------------------------------------------------
  // Random numbers: xorshift on a seed from +seed, independent of the simulator

  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;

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

  function automatic nb_data_t rnd_data();
    nb_data_t value;
    for (int i = 0; i < NB_DATA_W / 32; i++) begin
      value[32*i+:32] = rnd();
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Failure reporting

  int unsigned cycle = 0;
  string       fail_reason = "";

  function automatic void fail(string reason);
    if (fail_reason == "") begin
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
      $display("ERROR %s", fail_reason);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs, set per phase

  int unsigned   p_rd_req = 30;
  int unsigned   p_wr_req = 30;
  int unsigned   p_arready = 70;
  int unsigned   p_awready = 70;
  // A slave may hold AWREADY until it has seen WVALID, which AXI allows
  bit            aw_waits_w = 1'b0;
  int unsigned   w_taken = 0;
  int unsigned   aw_taken = 0;
  int unsigned   w_before_aw = 0;
  int unsigned   p_wready = 70;
  int unsigned   p_rbeat = 70;
  int unsigned   p_bvalid = 70;
  int unsigned   p_lb_wr_ready = 70;
  int unsigned   p_lb_rd_ready = 70;
  int unsigned   p_rerr = 3;
  int unsigned   p_berr = 3;
  int unsigned   p_poison = 10;
  int unsigned   lat_min = 4;
  int unsigned   lat_max = 80;
  int unsigned   line_pool = 12;
  int unsigned   mshr_limit = NB_MSHRS;
  bit            perf_mode = 1'b0;
  bit            traffic_on = 1'b0;

  // B responses of writes to this line are held back while set
  bit            hold_b_line                 [nb_line_addr_t];

  nb_line_addr_t line_base = 42'h0_1234_5600;

  function automatic nb_line_addr_t pool_line(int unsigned index);
    // Spread over banks and sets while staying a small pool
    return line_base + nb_line_addr_t'(index * 37);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory contents: the slave's array, and the model's view of what it should hold

  typedef struct {
    nb_data_t data[2];
    logic     poison[2];
  } line_value_t;

  line_value_t slave_mem[nb_line_addr_t];
  line_value_t model_mem[nb_line_addr_t];

  function automatic line_value_t initial_value(nb_line_addr_t line);
    line_value_t value;
    for (int beat = 0; beat < 2; beat++) begin
      value.data[beat]   = {8{line[31:0] ^ 32'(beat * 32'h5a5a_0001)}};
      value.poison[beat] = 1'b0;
    end
    return value;
  endfunction

  function automatic line_value_t slave_get(nb_line_addr_t line);
    if (!slave_mem.exists(line)) begin
      slave_mem[line] = initial_value(line);
    end
    return slave_mem[line];
  endfunction

  function automatic line_value_t model_get(nb_line_addr_t line);
    if (!model_mem.exists(line)) begin
      model_mem[line] = initial_value(line);
    end
    return model_mem[line];
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker and line-buffer model

  typedef enum logic [1:0] {
    TRK_IDLE,
    TRK_READ,
    TRK_WRITE
  } trk_state_e;

  trk_state_e    trk_state   [NB_TRACKERS];
  nb_data_t      buf_data    [NB_TRACKERS] [2];
  logic          buf_poison  [NB_TRACKERS] [2];
  nb_line_addr_t trk_line    [NB_TRACKERS];
  line_value_t   rd_expect   [   NB_MSHRS];
  logic          rd_got      [   NB_MSHRS] [2];
  logic          rd_resp_err [   NB_MSHRS] [2];
  logic          rd_r_seen   [   NB_MSHRS] [2];
  logic          wr_beat_read[NB_TRACKERS] [2];
  longint        trk_start   [NB_TRACKERS];

  // Writes from acceptance to B, in acceptance order
  typedef struct {
    int unsigned   serial;
    nb_line_addr_t line;
    line_value_t   value;
    nb_trk_t       trk;
    bit            aw_shown;
    bit            aw_done;
    int            awid;
    longint        accepted;
  } write_rec_t;

  write_rec_t writes[$];
  int unsigned write_serial = 0;

  // Error events still to come, as kind and line
  typedef struct {
    nb_err_kind_e  kind;
    nb_line_addr_t line;
  } err_expect_t;

  err_expect_t err_expect[$];
  int          err_both_cycles = 0;

  // Statistics
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  int unsigned poison_reads = 0;
  int unsigned poison_writes = 0;
  int unsigned ordered_waits = 0;
  int unsigned rd_outstanding = 0;
  int unsigned wr_outstanding = 0;
  int unsigned rd_outstanding_max = 0;
  int unsigned wr_outstanding_max = 0;

  function automatic int unsigned cap_of(logic [5:0] value);
    return (value == 6'd0 || value > 6'd48) ? 48 : int'(value);
  endfunction

  function automatic bit line_has_read(nb_line_addr_t line);
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (trk_state[m] == TRK_READ && trk_line[m] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit line_has_write(nb_line_addr_t line);
    foreach (writes[i]) begin
      if (writes[i].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find_write(int unsigned serial);
    foreach (writes[i]) begin
      if (writes[i].serial == serial) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slave state

  typedef struct {
    bit            active;
    nb_line_addr_t line;
    line_value_t   value;
    longint        due;
    int unsigned   beat;
  } read_job_t;

  typedef struct {
    int          id;
    int unsigned serial;
  } aw_entry_t;

  typedef struct {
    int          id;
    int unsigned serial;
    longint      due;
  } b_job_t;

  read_job_t         read_jobs             [ IdSpace];
  aw_entry_t         w_expect              [       $];
  int unsigned       w_beat = 0;
  b_job_t            b_jobs                [       $];
  bit                b_busy                [ IdSpace];
  int                r_current = -1;
  int                b_current = -1;

  // Cap in force when the AR or AW register was loaded
  logic        [5:0] rd_cap_prev;
  logic        [5:0] wr_cap_prev;
  int unsigned       ar_cap_at_load = 48;
  int unsigned       aw_cap_at_load = 48;
  logic              ar_valid_prev = 1'b0;
  logic              ar_take_prev = 1'b0;
  logic              aw_valid_prev = 1'b0;
  logic              aw_take_prev = 1'b0;

  // Port latencies: request to AR, last R beat to read done
  longint            r_last_cycle          [NB_MSHRS];
  int unsigned       ar_latency_min = 1000;
  int unsigned       done_latency_max = 0;

  // Throughput counters
  int unsigned       perf_r_beats = 0;
  int unsigned       perf_cycles = 0;
  int unsigned       perf_r_stall = 0;
  int unsigned       ar_run = 0;
  int unsigned       ar_run_max = 0;
  bit                perf_count = 1'b0;

  // ---------------------------------------------------------------------------
  // Reset of the testbench side

  task automatic clear_models();
    for (int t = 0; t < NB_TRACKERS; t++) begin
      trk_state[t] = TRK_IDLE;
      wr_beat_read[t][0] = 1'b0;
      wr_beat_read[t][1] = 1'b0;
    end
    for (int m = 0; m < NB_MSHRS; m++) begin
      for (int beat = 0; beat < 2; beat++) begin
        rd_got[m][beat] = 1'b0;
        rd_resp_err[m][beat] = 1'b0;
        rd_r_seen[m][beat] = 1'b0;
      end
    end
    for (int id = 0; id < IdSpace; id++) begin
      read_jobs[id].active = 1'b0;
      b_busy[id] = 1'b0;
    end
    writes.delete();
    w_expect.delete();
    w_taken  = 0;
    aw_taken = 0;
    b_jobs.delete();
    err_expect.delete();
    w_beat = 0;
    r_current = -1;
    b_current = -1;
    rd_outstanding = 0;
    wr_outstanding = 0;
    hold_b_line.delete();
    // Memory keeps its contents across reset, and writes cut short may or
    // may not have landed, so the model takes the slave's array as it is
    model_mem.delete();
    foreach (slave_mem[line]) begin
      model_mem[line] = slave_mem[line];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Everything that happens at a clock edge. Handshakes are sampled with the
  // values before the edge, and new inputs are driven with nonblocking
  // assignments.

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      trk_mem_rd_valid   <= 1'b0;
      trk_mem_wr_valid   <= 1'b0;
      lb_mem_wr_ready    <= 1'b0;
      lb_mem_rd_ready    <= 1'b0;
      lb_mem_rdata_valid <= 1'b0;
      mem_slice_arready  <= 1'b0;
      mem_slice_awready  <= 1'b0;
      mem_slice_wready   <= 1'b0;
      mem_slice_rvalid   <= 1'b0;
      mem_slice_bvalid   <= 1'b0;
    end else begin
      step_monitors();
      step_drivers();
    end
  end

  task automatic step_monitors();
    // Write requests first: a write taken in the same cycle as a read of its
    // line is older than the read
    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      automatic int t = int'(trk_mem_wr.trk);
      automatic write_rec_t rec;
      if (trk_state[t] != TRK_WRITE) begin
        fail($sformatf("write accepted for tracker %0d not writing", t));
      end
      rec.serial = write_serial;
      write_serial += 1;
      rec.line = trk_mem_wr.line;
      rec.value.data[0] = buf_data[t][0];
      rec.value.data[1] = buf_data[t][1];
      rec.value.poison[0] = buf_poison[t][0];
      rec.value.poison[1] = buf_poison[t][1];
      rec.trk = trk_mem_wr.trk;
      rec.aw_shown = 1'b0;
      rec.aw_done = 1'b0;
      rec.awid = -1;
      rec.accepted = cycle;
      writes.push_back(rec);
      model_mem[rec.line] = rec.value;
    end

    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      automatic int m = int'(trk_mem_rd.trk);
      rd_expect[m] = model_get(trk_mem_rd.line);
      trk_start[m] = cycle;
      if (line_has_write(trk_mem_rd.line)) begin
        ordered_waits += 1;
      end
    end

    monitor_line_buffer();
    monitor_completions();
    monitor_axi();
    monitor_errors();
  endtask

  task automatic monitor_line_buffer();
    // R beats into the MSHR buffers
    if (mem_lb_wr_valid && lb_mem_wr_ready) begin
      automatic int m = int'(mem_lb_wr.trk);
      automatic int beat = int'(mem_lb_wr.beat);
      if (m >= NB_MSHRS || trk_state[m] != TRK_READ) begin
        fail($sformatf("line-buffer write for tracker %0d with no read", m));
      end else if (rd_got[m][beat] || !rd_r_seen[m][beat]) begin
        fail($sformatf("line-buffer write of MSHR %0d beat %0d twice or before its R beat", m, beat
             ));
      end else begin
        automatic logic poison = rd_expect[m].poison[beat] || rd_resp_err[m][beat];
        rd_got[m][beat] = 1'b1;
        buf_data[m][beat] = mem_lb_wr.data;
        buf_poison[m][beat] = mem_lb_wr.poison;
        if (mem_lb_wr.data != rd_expect[m].data[beat]) begin
          fail($sformatf(
               "MSHR %0d line %h beat %0d read data differs from the model", m, trk_line[m], beat));
        end
        if (mem_lb_wr.poison != poison) begin
          fail($sformatf(
               "MSHR %0d beat %0d poison %0b, expected %0b", m, beat, mem_lb_wr.poison, poison));
        end
        if (poison) begin
          poison_reads += 1;
        end
      end
    end

    // W data reads from any buffer
    if (mem_lb_rd_valid && lb_mem_rd_ready) begin
      automatic int t = int'(mem_lb_rd.trk);
      automatic int beat = int'(mem_lb_rd.beat);
      if (t >= NB_TRACKERS || trk_state[t] != TRK_WRITE) begin
        fail($sformatf("line-buffer read of tracker %0d with no write", t));
      end else begin
        if (wr_beat_read[t][beat]) begin
          fail($sformatf("tracker %0d beat %0d read twice", t, beat));
        end
        wr_beat_read[t][beat] = 1'b1;
      end
    end
  endtask

  task automatic monitor_completions();
    if (mem_trk_rd_done_valid) begin
      automatic int m = int'(mem_trk_rd_done_id);
      if (m >= NB_MSHRS || trk_state[m] != TRK_READ) begin
        fail($sformatf("read done for MSHR %0d with no read", m));
      end else begin
        automatic logic err = rd_resp_err[m][0] || rd_resp_err[m][1];
        if (!rd_got[m][0] || !rd_got[m][1]) begin
          fail($sformatf("read done for MSHR %0d before both beats", m));
        end
        if (mem_trk_rd_done_err != err) begin
          fail($sformatf(
               "read done for MSHR %0d with error %0b, expected %0b", m, mem_trk_rd_done_err, err));
        end
        if (perf_mode && cycle - r_last_cycle[m] > done_latency_max) begin
          done_latency_max = cycle - r_last_cycle[m];
        end
        trk_state[m] = TRK_IDLE;
        reads_done += 1;
      end
    end

    if (mem_trk_wr_done_valid) begin
      automatic int t = int'(mem_trk_wr_done_id);
      if (t >= NB_TRACKERS || trk_state[t] != TRK_WRITE) begin
        fail($sformatf("write done for tracker %0d with no write", t));
      end else begin
        if (!wr_beat_read[t][0] || !wr_beat_read[t][1]) begin
          fail($sformatf("write done for tracker %0d before both beats were read", t));
        end
        // The buffer is free now, so scribble on it to expose a late read
        buf_data[t][0] = rnd_data();
        buf_data[t][1] = rnd_data();
        trk_state[t]   = TRK_IDLE;
        writes_done += 1;
      end
    end
  endtask

  task automatic monitor_axi();
    automatic bit aw_shown_now = slice_mem_awvalid && (!aw_valid_prev || aw_take_prev);

    // Cap in force when each new AR or AW was loaded
    if (slice_mem_arvalid && (!ar_valid_prev || ar_take_prev)) begin
      ar_cap_at_load = cap_of(rd_cap_prev);
    end
    if (slice_mem_awvalid && (!aw_valid_prev || aw_take_prev)) begin
      aw_cap_at_load = cap_of(wr_cap_prev);
    end
    ar_valid_prev = slice_mem_arvalid;
    ar_take_prev  = slice_mem_arvalid && mem_slice_arready;
    aw_valid_prev = slice_mem_awvalid;
    aw_take_prev  = slice_mem_awvalid && mem_slice_awready;
    rd_cap_prev   = reg_mem_rd_cap;
    wr_cap_prev   = reg_mem_wr_cap;

    // AR
    if (slice_mem_arvalid && mem_slice_arready) begin
      automatic int id = int'(slice_mem_arid);
      automatic nb_line_addr_t line = slice_mem_araddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
      ar_run += 1;
      if (ar_run > ar_run_max) begin
        ar_run_max = ar_run;
      end
      if (slice_mem_arlen != 8'd1 || slice_mem_arsize != 3'd5 || slice_mem_arburst != 2'b01 ||
          slice_mem_arcache != 4'b0011 || slice_mem_arprot != 3'd0 ||
          slice_mem_araddr[5:0] != 6'd0) begin
        fail("AR attributes wrong");
      end
      if (id >= NB_MSHRS || trk_state[id] != TRK_READ || trk_line[id] != line) begin
        fail($sformatf("AR id %0d line %h matches no requested read", id, line));
      end else if (read_jobs[id].active) begin
        fail($sformatf("AR id %0d while its previous read is outstanding", id));
      end else begin
        // Every write of this line taken before the read must have its B
        foreach (writes[i]) begin
          if (writes[i].line == line && writes[i].accepted <= trk_start[id]) begin
            fail($sformatf("AR of line %h before the B of write %0d", line, writes[i].serial));
          end
        end
        if (cycle - trk_start[id] < ar_latency_min) begin
          ar_latency_min = cycle - trk_start[id];
        end
        read_jobs[id].active = 1'b1;
        read_jobs[id].line = line;
        read_jobs[id].value = slave_get(line);
        read_jobs[id].due = cycle + (perf_mode ? PerfLatency : rnd_range(lat_min, lat_max));
        read_jobs[id].beat = 0;
      end
      if (rd_outstanding >= ar_cap_at_load) begin
        fail($sformatf("read cap %0d exceeded", ar_cap_at_load));
      end
      rd_outstanding += 1;
      if (rd_outstanding > rd_outstanding_max) begin
        rd_outstanding_max = rd_outstanding;
      end
    end else begin
      ar_run = 0;
    end

    // R
    if (mem_slice_rvalid && slice_mem_rready) begin
      automatic int   id = int'(mem_slice_rid);
      automatic int   beat = int'(read_jobs[id].beat);
      automatic logic error = (mem_slice_rresp != RespOkay);
      if (!read_jobs[id].active || id >= NB_MSHRS) begin
        fail($sformatf("R beat taken for id %0d with no read", id));
      end
      rd_resp_err[id][beat] = error;
      rd_r_seen[id][beat]   = 1'b1;
      if (error) begin
        err_expect.push_back('{kind: NB_ERR_AXI_READ, line: read_jobs[id].line});
        read_errors += 1;
      end
      read_jobs[id].beat += 1;
      r_current = -1;
      if (perf_count) begin
        perf_r_beats += 1;
      end
      if (read_jobs[id].beat == 2) begin
        r_last_cycle[id] = cycle;
        read_jobs[id].active = 1'b0;
        rd_outstanding -= 1;
      end
    end
    if (perf_count) begin
      perf_cycles += 1;
      if (mem_slice_rvalid && !slice_mem_rready) begin
        perf_r_stall += 1;
      end
    end

    // A shown AW opens the W beats of its write, which may come before AWREADY
    if (aw_shown_now) begin
      automatic nb_line_addr_t line = slice_mem_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
      automatic int found = -1;
      foreach (writes[i]) begin
        if (found < 0 && writes[i].line == line && !writes[i].aw_shown) begin
          found = i;
        end
      end
      if (found >= 0) begin
        writes[found].aw_shown = 1'b1;
        w_expect.push_back('{id: int'(slice_mem_awid), serial: writes[found].serial});
      end
    end

    // AW: must be the oldest write of its line, every older one has had its B
    if (slice_mem_awvalid && mem_slice_awready) begin
      automatic int id = int'(slice_mem_awid);
      automatic nb_line_addr_t line = slice_mem_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
      automatic int found = -1;
      if (slice_mem_awlen != 8'd1 || slice_mem_awsize != 3'd5 || slice_mem_awburst != 2'b01 ||
          slice_mem_awcache != 4'b0011 || slice_mem_awprot != 3'd0 ||
          slice_mem_awaddr[5:0] != 6'd0) begin
        fail("AW attributes wrong");
      end
      if (id >= NB_WPT_ENTRIES || b_busy[id]) begin
        fail($sformatf("AW id %0d out of range or still outstanding", id));
      end
      foreach (writes[i]) begin
        if (found < 0 && writes[i].line == line) begin
          if (writes[i].aw_done) begin
            fail($sformatf("AW of line %h before the B of write %0d", line, writes[i].serial));
          end else begin
            found = i;
          end
        end
      end
      if (found < 0) begin
        fail($sformatf("AW of line %h that no tracker asked for", line));
      end else begin
        writes[found].aw_done = 1'b1;
        writes[found].awid = id;
        aw_taken += 1;
        if (w_taken > 2 * (aw_taken - 1)) begin
          w_before_aw += 1;
        end
      end
      b_busy[id] = 1'b1;
      if (wr_outstanding >= aw_cap_at_load) begin
        fail($sformatf("write cap %0d exceeded", aw_cap_at_load));
      end
      wr_outstanding += 1;
      if (wr_outstanding > wr_outstanding_max) begin
        wr_outstanding_max = wr_outstanding;
      end
    end

    // W: in AW order, data and poison from the buffer taken at acceptance
    if (slice_mem_wvalid && mem_slice_wready) begin
      w_taken += 1;
      if (w_expect.size() == 0) begin
        fail("W beat with no AW shown before it");
      end else begin
        automatic int index = find_write(w_expect[0].serial);
        if (slice_mem_wlast != (w_beat == 1) || slice_mem_wstrb != '1) begin
          fail("WLAST or WSTRB wrong");
        end
        if (index < 0) begin
          fail("W beat for a write that is gone");
        end else begin
          if (slice_mem_wdata != writes[index].value.data[w_beat] ||
              slice_mem_wuser != writes[index].value.poison[w_beat]) begin
            fail($sformatf(
                 "W beat %0d of line %h differs from the tracker's buffer",
                 w_beat,
                 writes[index].line
                 ));
          end
          if (slice_mem_wuser) begin
            poison_writes += 1;
          end
          if (w_beat == 1) begin
            slave_mem[writes[index].line] = writes[index].value;
            b_jobs.push_back('{id: w_expect[0].id, serial: w_expect[0].serial,
                             due: cycle + rnd_range(lat_min / 2, lat_max / 2)});
            void'(w_expect.pop_front());
          end
        end
        w_beat = (w_beat == 1) ? 0 : 1;
      end
    end

    // B
    if (mem_slice_bvalid && slice_mem_bready) begin
      automatic int index = -1;
      foreach (b_jobs[i]) begin
        if (index < 0 && b_jobs[i].id == int'(mem_slice_bid)) begin
          index = i;
        end
      end
      if (index < 0) begin
        fail("B with no job");
      end else begin
        automatic int rec = find_write(b_jobs[index].serial);
        if (mem_slice_bresp != RespOkay && rec >= 0) begin
          err_expect.push_back('{kind: NB_ERR_AXI_WRITE, line: writes[rec].line});
          write_errors += 1;
        end
        if (rec >= 0) begin
          writes.delete(rec);
        end
        b_busy[b_jobs[index].id] = 1'b0;
        b_jobs.delete(index);
        wr_outstanding -= 1;
      end
      b_current = -1;
    end
  endtask

  // Read errors come on line 0 and write errors on line 1
  task automatic monitor_errors();
    if (mem_reg_err_valid[0] && mem_reg_err_valid[1]) err_both_cycles += 1;
    for (int source = 0; source < NB_MEM_ERR_SOURCES; source++) begin
      if (mem_reg_err_valid[source]) begin
        automatic nb_line_addr_t line = mem_reg_err[source].line;
        automatic nb_err_kind_e kind = mem_reg_err[source].kind;
        automatic int found = -1;
        if (kind != ((source == 0) ? NB_ERR_AXI_READ : NB_ERR_AXI_WRITE)) begin
          fail($sformatf("error event %s on line %0d", kind.name(), source));
        end
        foreach (err_expect[i]) begin
          if (found < 0 && err_expect[i].kind == kind && err_expect[i].line == line) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("unexpected error event %s line %h", kind.name(), line));
        end else begin
          err_expect.delete(found);
        end
        // An AXI error fills the line address alone
        if (!mem_reg_err[source].addr_valid || mem_reg_err[source].bank != '0 ||
            mem_reg_err[source].row != '0 || mem_reg_err[source].way != '0) begin
          fail("error event fields other than the line address not zero");
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers

  task automatic step_drivers();
    drive_tracker_requests();

    // Line buffer
    lb_mem_wr_ready <= perf_mode || chance(p_lb_wr_ready);
    if (mem_lb_rd_valid && lb_mem_rd_ready) begin
      lb_mem_rdata_valid <= 1'b1;
      lb_mem_rdata <= '{
          data: buf_data[mem_lb_rd.trk][mem_lb_rd.beat],
          poison: buf_poison[mem_lb_rd.trk][mem_lb_rd.beat]
      };
    end else begin
      lb_mem_rdata_valid <= 1'b0;
      lb_mem_rdata <= '{data: rnd_data(), poison: 1'(rnd())};
    end
    lb_mem_rd_ready   <= perf_mode || chance(p_lb_rd_ready);

    // Slave ready signals
    mem_slice_arready <= perf_mode || chance(p_arready);
    mem_slice_awready <= (perf_mode || chance(p_awready)) && (!aw_waits_w || w_taken > 2 * aw_taken);
    mem_slice_wready  <= perf_mode || chance(p_wready);

    drive_r();
    drive_b();
  endtask

  task automatic drive_tracker_requests();
    // Reads: an idle MSHR, a line with no write waiting to be taken
    if (!trk_mem_rd_valid || mem_trk_rd_ready) begin
      automatic bit issue = 1'b0;
      if (traffic_on && chance(p_rd_req)) begin
        automatic int m = idle_tracker(mshr_limit);
        automatic
        nb_line_addr_t
        line = perf_mode ? line_base + nb_line_addr_t'(rnd()) : pool_line(
            rnd_range(0, line_pool - 1)
        );
        if (m >= 0 && !(trk_mem_wr_valid && trk_mem_wr.line == line && !mem_trk_wr_ready)) begin
          issue = 1'b1;
          start_read(m, line);
        end
      end
      if (!issue) begin
        trk_mem_rd_valid <= 1'b0;
      end
    end

    // Writes: an idle tracker, a line with no read in progress
    if (!trk_mem_wr_valid || mem_trk_wr_ready) begin
      automatic bit issue = 1'b0;
      if (traffic_on && !perf_mode && chance(p_wr_req)) begin
        automatic int t = idle_tracker(NB_TRACKERS);
        automatic nb_line_addr_t line = pool_line(rnd_range(0, line_pool - 1));
        if (t >= 0 && !line_has_read(
                line
            ) && !(trk_mem_rd_valid && trk_mem_rd.line == line && !mem_trk_rd_ready)) begin
          issue = 1'b1;
          start_write(t, line);
        end
      end
      if (!issue) begin
        trk_mem_wr_valid <= 1'b0;
      end
    end
  endtask

  // An idle tracker below the limit, scanning from a random start
  function automatic int idle_tracker(int unsigned limit);
    int unsigned start = rnd_range(0, limit - 1);
    for (int unsigned i = 0; i < limit; i++) begin
      automatic int t = int'((start + i) % limit);
      if (trk_state[t] == TRK_IDLE) begin
        return t;
      end
    end
    return -1;
  endfunction

  // Requests are placed with nonblocking assignments, while the tracker's
  // model state changes at once so that no other request picks it
  task automatic start_read(int m, nb_line_addr_t line);
    trk_state[m] = TRK_READ;
    trk_line[m]  = line;
    for (int beat = 0; beat < 2; beat++) begin
      rd_got[m][beat] = 1'b0;
      rd_resp_err[m][beat] = 1'b0;
      rd_r_seen[m][beat] = 1'b0;
    end
    trk_mem_rd_valid <= 1'b1;
    trk_mem_rd       <= '{trk: nb_trk_t'(m), line: line};
  endtask

  task automatic start_write(int t, nb_line_addr_t line);
    trk_state[t] = TRK_WRITE;
    trk_line[t]  = line;
    for (int beat = 0; beat < 2; beat++) begin
      buf_data[t][beat] = rnd_data();
      buf_poison[t][beat] = chance(p_poison);
      wr_beat_read[t][beat] = 1'b0;
    end
    trk_mem_wr_valid <= 1'b1;
    trk_mem_wr       <= '{trk: nb_trk_t'(t), line: line};
  endtask

  // R: a random due burst each beat, so beats of different IDs interleave
  task automatic drive_r();
    if (!mem_slice_rvalid || slice_mem_rready) begin
      automatic int candidates[$];
      for (int id = 0; id < IdSpace; id++) begin
        if (read_jobs[id].active && read_jobs[id].due <= cycle) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() > 0 && (perf_mode || chance(p_rbeat))) begin
        automatic int id = candidates[rnd()%candidates.size()];
        automatic int beat = int'(read_jobs[id].beat);
        automatic bit error = !perf_mode && chance(p_rerr);
        mem_slice_rvalid <= 1'b1;
        mem_slice_rid    <= NB_MEM_ID_W'(id);
        mem_slice_rdata  <= read_jobs[id].value.data[beat];
        mem_slice_ruser  <= read_jobs[id].value.poison[beat];
        mem_slice_rresp  <= error ? error_resp() : RespOkay;
        mem_slice_rlast  <= (beat == 1);
      end else begin
        mem_slice_rvalid <= 1'b0;
        mem_slice_rid    <= NB_MEM_ID_W'(rnd());
        mem_slice_rdata  <= rnd_data();
      end
    end
  endtask

  // B: a random due job, except writes to the held line
  task automatic drive_b();
    if (!mem_slice_bvalid || slice_mem_bready) begin
      automatic int candidates[$];
      foreach (b_jobs[i]) begin
        automatic int rec = find_write(b_jobs[i].serial);
        automatic bit held = rec >= 0 && hold_b_line.exists(writes[rec].line);
        automatic bit aw_open = rec >= 0 && !writes[rec].aw_done;
        if (b_jobs[i].due <= cycle && !held && !aw_open) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() > 0 && (perf_mode || chance(p_bvalid))) begin
        automatic int index = candidates[rnd()%candidates.size()];
        mem_slice_bvalid <= 1'b1;
        mem_slice_bid    <= NB_MEM_ID_W'(b_jobs[index].id);
        mem_slice_bresp  <= (!perf_mode && chance(p_berr)) ? error_resp() : RespOkay;
      end else begin
        mem_slice_bvalid <= 1'b0;
        mem_slice_bid    <= NB_MEM_ID_W'(rnd());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phase helpers

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (trk_state[t] != TRK_IDLE) begin
        return 1'b0;
      end
    end
    return !trk_mem_rd_valid && !trk_mem_wr_valid && writes.size() == 0 &&
           b_jobs.size() == 0 && rd_outstanding == 0;
  endfunction

  task automatic drain(string phase);
    int unsigned waited = 0;
    traffic_on = 1'b0;
    while (!idle() && waited < 20000) begin
      @(posedge clk);
      waited += 1;
    end
    // Error events may trail the last completion by a few cycles
    wait_cycles(8);
    if (!idle()) begin
      fail($sformatf("%s: traffic did not drain", phase));
    end
    if (err_expect.size() != 0) begin
      fail($sformatf("%s: %0d error events never reported", phase, err_expect.size()));
    end
  endtask

  // Reset is asserted and released at the falling edge, so the first cycle
  // after it can carry a request placed together with the release
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
  endtask

  task automatic set_random_knobs();
    p_rd_req      = rnd_range(10, 90);
    p_wr_req      = rnd_range(10, 90);
    p_arready     = rnd_range(30, 100);
    p_awready     = rnd_range(30, 100);
    p_wready      = rnd_range(30, 100);
    p_rbeat       = rnd_range(30, 100);
    p_bvalid      = rnd_range(30, 100);
    p_lb_wr_ready = rnd_range(30, 100);
    p_lb_rd_ready = rnd_range(30, 100);
    line_pool     = rnd_range(2, 24);
    aw_waits_w    = chance(30);
  endtask

  // Final memory check: every line the model knows equals the slave's
  task automatic check_memory(string phase);
    foreach (model_mem[line]) begin
      automatic line_value_t expect_value = model_mem[line];
      automatic line_value_t have = slave_get(line);
      if (expect_value.data[0] != have.data[0] || expect_value.data[1] != have.data[1] ||
          expect_value.poison[0] != have.poison[0] || expect_value.poison[1] != have.poison[1]) begin
        fail($sformatf("%s: memory line %h differs from the model", phase, line));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases

  // Directed requests are placed at the falling edge, where no clocked
  // process of the testbench runs
  task automatic quiesce();
    traffic_on = 1'b0;
    @(negedge clk);
    while (trk_mem_wr_valid || trk_mem_rd_valid) @(negedge clk);
  endtask

  task automatic wait_write_taken();
    @(negedge clk);
    while (trk_mem_wr_valid) @(negedge clk);
  endtask

  // A write to L with its B held, then a read of L: the AR must wait for the
  // B. Writes to other lines fill the lowest table entries first, with their
  // B held too and released earlier, so the read has to wait for the right
  // entry.
  task automatic directed_write_then_read(int unsigned gap, int unsigned others);
    nb_line_addr_t line = pool_line(100 + gap);
    int unsigned   reads_before = reads_done;
    int            m = 5;
    int            t = 60;
    quiesce();
    for (int unsigned i = 0; i < others; i++) begin
      hold_b_line[pool_line(300+i)] = 1'b1;
      start_write(61 + int'(i), pool_line(300 + i));
      wait_write_taken();
    end
    hold_b_line[line] = 1'b1;
    start_write(t, line);
    if (gap == 0) begin
      if (!mem_trk_wr_ready) begin
        fail("write port not ready for the same-cycle case");
      end
      start_read(m, line);
    end else begin
      wait_write_taken();
      repeat (gap - 1) @(negedge clk);
      start_read(m, line);
    end
    wait_cycles(20);
    for (int unsigned i = 0; i < others; i++) begin
      hold_b_line.delete(pool_line(300 + i));
    end
    // Keep B back long enough that an unordered AR would have its data
    wait_cycles(150);
    if (rd_r_seen[m][0]) begin
      fail($sformatf("read of line %h got data while the write's B was held", line));
    end
    hold_b_line.delete(line);
    while (reads_done == reads_before) @(posedge clk);
    if (buf_data[m][0] != model_mem[line].data[0] || buf_data[m][1] != model_mem[line].data[1]) begin
      fail("read after a held write did not return the written data");
    end
    drain("write then read");
  endtask

  // Two writes to L, the first one's B held: the second AW waits, memory ends
  // with the second
  task automatic directed_write_write(int unsigned gap);
    nb_line_addr_t line = pool_line(200 + gap);
    int unsigned   writes_before = writes_done;
    quiesce();
    hold_b_line[line] = 1'b1;
    start_write(50, line);
    wait_write_taken();
    repeat (gap) @(negedge clk);
    start_write(51, line);
    wait_cycles(150);
    if (writes_done - writes_before != 1) begin
      fail("second write to a line went out before the first one's B");
    end
    hold_b_line.delete(line);
    drain("write then write");
    check_memory("write then write");
  endtask

  // A write W1 to L with its B held, then a second write W2 to L and a read of
  // L taken in the same cycle. The read is looked up while W2 is still in the
  // write intake and W1 is the tail of L's chain, so it must wait for W2's
  // entry and return W2's data. With a lead of 0 or more, W1's B is let go
  // that many cycles before, so that one lead frees W1 in the lookup cycle.
  int unsigned   lookup_on_chain = 0;
  int unsigned   lookup_on_free = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_wr.read_alloc_hit) begin
      if (|u_dut.u_wr.read_match) begin
        lookup_on_chain += 1;
      end
      if (u_dut.u_wr.free_now && u_dut.u_wr.line_q[u_dut.u_wr.b_id_q] == u_dut.u_wr.rd_wr_look_line) begin
        lookup_on_free += 1;
      end
    end
  end

  task automatic directed_chain_read(int lead);
    nb_line_addr_t line = pool_line(400 + lead + 1);
    int unsigned   reads_before = reads_done;
    int unsigned   p_bvalid_before = p_bvalid;
    int            m = 7;
    quiesce();
    hold_b_line[line] = 1'b1;
    start_write(62, line);
    wait_write_taken();
    // W1's beats go out and its B falls due
    repeat (60) @(negedge clk);
    if (lead >= 0) begin
      p_bvalid = 100;
      hold_b_line.delete(line);
      repeat (lead) @(negedge clk);
    end
    if (!mem_trk_wr_ready) begin
      fail("write port not ready for the chained read case");
    end
    start_write(63, line);
    start_read(m, line);
    if (lead < 0) begin
      wait_cycles(150);
      if (rd_r_seen[m][0]) begin
        fail($sformatf("read of line %h got data while W1's B was held", line));
      end
      hold_b_line.delete(line);
    end
    while (reads_done == reads_before) @(posedge clk);
    if (buf_data[m][0] != model_mem[line].data[0] || buf_data[m][1] != model_mem[line].data[1]) begin
      fail("read behind a two-write chain did not return the second write's data");
    end
    p_bvalid = p_bvalid_before;
    drain("chained read");
    check_memory("chained read");
  endtask

  // ---------------------------------------------------------------------------
  // Throughput: back-to-back reads with an always-ready slave of fixed latency

  task automatic perf_phase(int unsigned mshrs);
    traffic_on = 1'b0;
    perf_mode = 1'b1;
    p_rd_req = 100;
    mshr_limit = mshrs;
    reg_mem_rd_cap = 6'd0;
    reg_mem_wr_cap = 6'd0;
    ar_run_max = 0;
    done_latency_max = 0;
    traffic_on = 1'b1;
    wait_cycles(400);
    perf_r_beats = 0;
    perf_cycles  = 0;
    perf_r_stall = 0;
    perf_count   = 1'b1;
    wait_cycles(3000);
    perf_count = 1'b0;
    drain("throughput");
    perf_mode  = 1'b0;
    mshr_limit = NB_MSHRS;
    $display(
        "throughput, %0d MSHRs, %0d-cycle memory: R busy %0d of %0d cycles (%0d.%01d%%), rready low %0d, longest AR run %0d",
        mshrs, PerfLatency, perf_r_beats, perf_cycles, perf_r_beats * 100 / perf_cycles,
        (perf_r_beats * 1000 / perf_cycles) % 10, perf_r_stall, ar_run_max);
    $display("latency: request to AR at least %0d cycles, last R beat to read done at most %0d",
             ar_latency_min, done_latency_max);
    if (perf_r_beats * 100 < perf_cycles * 85) begin
      fail("R channel below 85% busy with an always-ready slave");
    end
    if (perf_r_stall != 0) begin
      fail("rready dropped with the line buffer always ready");
    end
    if (mshrs == NB_MSHRS && ar_run_max < 32) begin
      fail($sformatf("AR never ran back to back (longest run %0d)", ar_run_max));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Caps: a small cap must be reached and never passed

  task automatic cap_phase(logic [5:0] rd_cap, logic [5:0] wr_cap);
    int unsigned expect_rd = cap_of(rd_cap);
    int unsigned expect_wr = cap_of(wr_cap);
    reg_mem_rd_cap = rd_cap;
    reg_mem_wr_cap = wr_cap;
    rd_outstanding_max = 0;
    wr_outstanding_max = 0;
    p_rd_req = 90;
    p_wr_req = 90;
    p_arready = 100;
    p_awready = 100;
    p_wready = 100;
    p_rbeat = 60;
    p_bvalid = 60;
    p_lb_wr_ready = 100;
    p_lb_rd_ready = 100;
    line_pool = 200;
    lat_min = 40;
    lat_max = 80;
    traffic_on = 1'b1;
    wait_cycles(3000);
    drain("caps");
    $display("caps %0d/%0d: most outstanding reads %0d, writes %0d", expect_rd, expect_wr,
             rd_outstanding_max, wr_outstanding_max);
    if (rd_outstanding_max != expect_rd && expect_rd <= 24) begin
      fail($sformatf("read cap %0d never reached (%0d)", expect_rd, rd_outstanding_max));
    end
    if (wr_outstanding_max != expect_wr && expect_wr <= 24) begin
      fail($sformatf("write cap %0d never reached (%0d)", expect_wr, wr_outstanding_max));
    end
    lat_min = 4;
    lat_max = 80;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    int unsigned seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'(seed), 32'(seed) * 32'h2545_f491};
    end
    for (int i = 0; i < 8; i++) begin
      void'(rnd());
    end
    $display("tb_mem_port: seed %0d", seed);

    reg_mem_rd_cap   = 6'd0;
    reg_mem_wr_cap   = 6'd0;
    trk_mem_rd_valid = 1'b0;
    trk_mem_wr_valid = 1'b0;
    clear_models();
    apply_reset(5);

    // Access in the first cycle after reset
    start_read(3, pool_line(1));
    start_write(70, pool_line(2));
    drain("first cycle after reset");
    check_memory("first cycle after reset");

    // Ordering with B held back, a write and a read taken in the same cycle
    // and a few cycles apart
    directed_write_then_read(0, 0);
    directed_write_then_read(0, 3);
    directed_write_then_read(1, 2);
    directed_write_then_read(4, 0);
    directed_write_write(0);
    directed_write_write(3);

    // A read looked up while a second write of its line is being allocated
    // behind the first, with the first's B held and with it arriving around
    // the lookup
    for (int lead = -1; lead <= 3; lead++) begin
      directed_chain_read(lead);
    end
    $display("chained reads: %0d looked up behind a chain, %0d in the cycle the first write was freed",
             lookup_on_chain, lookup_on_free);
    if (lookup_on_chain == 0 || lookup_on_free == 0) begin
      fail("the chained read cases never reached their lookup cycle");
    end

    // Throughput with every MSHR, and with the plan's 34 reads in flight
    perf_phase(NB_MSHRS);
    perf_phase(34);

    // Caps, including the values that mean 48
    cap_phase(6'd1, 6'd2);
    cap_phase(6'd7, 6'd3);
    cap_phase(6'd0, 6'd63);

    // A slave that takes no AW before its first W beat
    set_random_knobs();
    aw_waits_w = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(600);
    drain("AWREADY after WVALID");
    check_memory("AWREADY after WVALID");

    // Random traffic with backpressure, errors and poison, and caps that change under traffic
    for (int round = 0; round < 8; round++) begin
      set_random_knobs();
      reg_mem_rd_cap = 6'(rnd_range(0, 63));
      reg_mem_wr_cap = 6'(rnd_range(0, 63));
      traffic_on = 1'b1;
      for (int slice = 0; slice < 4; slice++) begin
        wait_cycles(rnd_range(300, 900));
        if (chance(50)) begin
          reg_mem_rd_cap = 6'(rnd_range(1, 10));
          reg_mem_wr_cap = 6'(rnd_range(1, 10));
        end else begin
          reg_mem_rd_cap = 6'd0;
          reg_mem_wr_cap = 6'd0;
        end
      end
      drain($sformatf("random round %0d", round));
      check_memory($sformatf("random round %0d", round));

      // Reset in mid-traffic every other round, then an access at once
      if (round % 2 == 1) begin
        traffic_on = 1'b1;
        wait_cycles(rnd_range(50, 400));
        apply_reset(rnd_range(1, 6));
        start_read(int'(rnd_range(0, NB_MSHRS - 1)), pool_line(rnd_range(0, line_pool - 1)));
        start_write(int'(rnd_range(NB_MSHRS, NB_TRACKERS - 1)), pool_line(line_pool + 1));
        drain($sformatf("reset in round %0d", round));
        check_memory($sformatf("reset in round %0d", round));
      end
    end

    $display(
        "reads %0d, writes %0d, read errors %0d, write errors %0d, cycles with both error lines %0d, poisoned beats in %0d out %0d, ordered waits %0d, AWs taken after their first W beat %0d",
        reads_done, writes_done, read_errors, write_errors, err_both_cycles, poison_reads,
        poison_writes, ordered_waits, w_before_aw);
    if (read_errors == 0 || write_errors == 0 || poison_reads == 0 || poison_writes == 0 ||
        ordered_waits == 0) begin
      fail("random traffic missed errors, poison or same-line ordering");
    end
    if (w_before_aw == 0) begin
      fail("no AW was taken after its first W beat");
    end

    if (fail_reason == "") begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", fail_reason);
      $fatal(1);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d%s", cycle,
               (fail_reason == "") ? "" : {", first error ", fail_reason});
      $fatal(1);
    end
  end

endmodule
