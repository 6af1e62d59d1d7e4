// Cover points seen at the slice's ports, bound into tb_top

module nb_cover_mon
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dut_init_done,

    input logic           l2_slice_req_valid,
    input logic           slice_l2_req_ready,
    input nb_req_msg_t    l2_slice_req_msg,
    input logic           l2_slice_wb_valid,
    input logic           slice_l2_wb_ready,
    input nb_wb_msg_t     l2_slice_wb_msg,
    input logic           l2_slice_snprsp_valid,
    input logic           slice_l2_snprsp_ready,
    input nb_snprsp_msg_t l2_slice_snprsp_msg,
    input logic           l2_slice_ack_valid,
    input logic           slice_l2_ack_ready,
    input logic           slice_l2_snp_valid,
    input logic           l2_slice_snp_ready,
    input nb_snp_msg_t    slice_l2_snp_msg,
    input logic           slice_l2_rsp_valid,
    input logic           l2_slice_rsp_ready,
    input nb_rsp_msg_t    slice_l2_rsp_msg,
    input logic           slice_l2_dat_valid,
    input logic           l2_slice_dat_ready,
    input nb_dat_msg_t    slice_l2_dat_msg,

    input logic                    slice_l2_verdict_valid,
    input logic [NB_VERDICT_W-1:0] slice_l2_verdict,

    input logic       slice_mem_awvalid,
    input logic       mem_slice_awready,
    input logic       slice_mem_wvalid,
    input logic       mem_slice_wready,
    input logic       slice_mem_wlast,
    input logic       slice_mem_wuser,
    input logic       mem_slice_bvalid,
    input logic       slice_mem_bready,
    input logic [1:0] mem_slice_bresp,
    input logic       slice_mem_arvalid,
    input logic       mem_slice_arready,
    input logic       mem_slice_rvalid,
    input logic       slice_mem_rready,
    input logic [1:0] mem_slice_rresp,
    input logic       mem_slice_rlast,

    input logic                      io_slice_awvalid,
    input logic                      slice_io_awready,
    input logic [    NB_IO_ID_W-1:0] io_slice_awid,
    input logic [NB_IO_AWUSER_W-1:0] io_slice_awuser,
    input logic                      io_slice_wvalid,
    input logic                      slice_io_wready,
    input logic [     NB_STRB_W-1:0] io_slice_wstrb,
    input logic                      slice_io_bvalid,
    input logic                      io_slice_bready,
    input logic [    NB_IO_ID_W-1:0] slice_io_bid,
    input logic [               1:0] slice_io_bresp,
    input logic                      io_slice_arvalid,
    input logic                      slice_io_arready,
    input logic                      slice_io_rvalid,
    input logic                      io_slice_rready,
    input logic [               1:0] slice_io_rresp,
    input logic                      slice_io_rlast,

    input logic                     apb_slice_psel,
    input logic                     apb_slice_penable,
    input logic                     apb_slice_pwrite,
    input logic [NB_APB_ADDR_W-1:0] apb_slice_paddr,
    input logic [             31:0] apb_slice_pwdata,
    input logic [             31:0] slice_apb_prdata,
    input logic                     slice_apb_pready,
    input logic                     slice_irq
);

  localparam int unsigned IO_IDS = 1 << NB_IO_ID_W;
  localparam int unsigned TXNS = 1 << NB_TXN_W;
  localparam logic [NB_APB_ADDR_W-1:0] STATUS = 12'h010;
  localparam logic [NB_APB_ADDR_W-1:0] MAINT_CMD = 12'h400;
  localparam logic [NB_APB_ADDR_W-1:0] ERROR_COUNTERS = 12'h200;

  // Transfers
  logic req_fire;
  logic wb_fire;
  logic snp_fire;
  logic rsp_fire;
  logic dat_fire;
  logic mem_aw_fire;
  logic mem_w_fire;
  logic mem_b_fire;
  logic mem_ar_fire;
  logic mem_r_fire;
  logic io_aw_fire;
  logic io_w_fire;
  logic io_b_fire;
  logic io_ar_fire;
  logic io_r_fire;
  logic apb_read;
  logic apb_write;

  assign req_fire    = l2_slice_req_valid && slice_l2_req_ready;
  assign wb_fire     = l2_slice_wb_valid && slice_l2_wb_ready;
  assign snp_fire    = slice_l2_snp_valid && l2_slice_snp_ready;
  assign rsp_fire    = slice_l2_rsp_valid && l2_slice_rsp_ready;
  assign dat_fire    = slice_l2_dat_valid && l2_slice_dat_ready;
  assign mem_aw_fire = slice_mem_awvalid && mem_slice_awready;
  assign mem_w_fire  = slice_mem_wvalid && mem_slice_wready;
  assign mem_b_fire  = mem_slice_bvalid && slice_mem_bready;
  assign mem_ar_fire = slice_mem_arvalid && mem_slice_arready;
  assign mem_r_fire  = mem_slice_rvalid && slice_mem_rready;
  assign io_aw_fire  = io_slice_awvalid && slice_io_awready;
  assign io_w_fire   = io_slice_wvalid && slice_io_wready;
  assign io_b_fire   = slice_io_bvalid && io_slice_bready;
  assign io_ar_fire  = io_slice_arvalid && slice_io_arready;
  assign io_r_fire   = slice_io_rvalid && io_slice_rready;
  assign apb_read    = apb_slice_psel && apb_slice_penable && slice_apb_pready && !apb_slice_pwrite;
  assign apb_write   = apb_slice_psel && apb_slice_penable && slice_apb_pready && apb_slice_pwrite;

  // Work in flight, counted from the handshakes
  int             reads_open;
  int             mem_reads_open;
  int             mem_writes_open;
  int             mem_read_bursts_half;
  logic           mem_write_burst_half;
  int             io_reads_open;
  int             io_writes_open;
  int             io_writes_by_id      [  IO_IDS];
  logic           io_same_id_write;
  logic           wb_open;
  logic           eviction_open        [NB_CORES] [TXNS];
  nb_line_addr_t  eviction_line        [NB_CORES] [TXNS];
  logic           eviction_notice      [NB_CORES] [TXNS];
  logic           notice_crossed;
  logic           writeback_crossed;
  logic           eviction_crossed_read;
  logic           flush_running;
  logic           reclaim_seen_busy;
  int             dat_run;
  int             mem_read_run;

  // A back-invalidation comes from a write-back buffer, a read's snoop from an MSHR
  function automatic logic [2:0] crossing(nb_snp_msg_t snoop);
    logic [2:0] found = '0;
    for (int txn = 0; txn < int'(TXNS); txn++) begin
      if (eviction_open[snoop.core][txn] && (eviction_line[snoop.core][txn] == snoop.line)) begin
        if (!nb_is_mshr(snoop.trk) && eviction_notice[snoop.core][txn]) found[0] = 1'b1;
        if (!nb_is_mshr(snoop.trk) && !eviction_notice[snoop.core][txn]) found[1] = 1'b1;
        if (nb_is_mshr(snoop.trk)) found[2] = 1'b1;
      end
    end
    return found;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open            <= 0;
      mem_reads_open        <= 0;
      mem_writes_open       <= 0;
      mem_read_bursts_half  <= 0;
      mem_write_burst_half  <= 1'b0;
      io_reads_open         <= 0;
      io_writes_open        <= 0;
      io_same_id_write      <= 1'b0;
      wb_open               <= 1'b0;
      notice_crossed        <= 1'b0;
      writeback_crossed     <= 1'b0;
      eviction_crossed_read <= 1'b0;
      flush_running         <= 1'b0;
      reclaim_seen_busy     <= 1'b0;
      dat_run               <= 0;
      mem_read_run          <= 0;
      for (int id = 0; id < int'(IO_IDS); id++) io_writes_by_id[id] <= 0;
      for (int core = 0; core < NB_CORES; core++) begin
        for (int txn = 0; txn < int'(TXNS); txn++) eviction_open[core][txn] <= 1'b0;
      end
    end else begin
      // Core reads: a REQ is answered by one DAT line, an UpgradeGrant or an error
      reads_open <= reads_open + int'(req_fire) -
          int'(dat_fire && slice_l2_dat_msg.last) -
          int'(rsp_fire && (slice_l2_rsp_msg.op != NB_RSP_WB_ACK));

      // Memory port
      mem_reads_open <= mem_reads_open + int'(mem_ar_fire) - int'(mem_r_fire && mem_slice_rlast);
      mem_writes_open <= mem_writes_open + int'(mem_aw_fire) - int'(mem_b_fire);
      mem_read_bursts_half <= mem_read_bursts_half + int'(mem_r_fire && !mem_slice_rlast) -
          int'(mem_r_fire && mem_slice_rlast);
      if (mem_w_fire) mem_write_burst_half <= !slice_mem_wlast;

      // I/O port
      io_reads_open <= io_reads_open + int'(io_ar_fire) - int'(io_r_fire && slice_io_rlast);
      io_writes_open <= io_writes_open + int'(io_aw_fire) - int'(io_b_fire);
      io_same_id_write <= io_aw_fire && (io_writes_by_id[io_slice_awid] != 0) &&
          !(io_b_fire && (slice_io_bid == io_slice_awid));
      for (int id = 0; id < int'(IO_IDS); id++) begin
        io_writes_by_id[id] <= io_writes_by_id[id] +
            int'(io_aw_fire && (io_slice_awid == NB_IO_ID_W'(id))) -
            int'(io_b_fire && (slice_io_bid == NB_IO_ID_W'(id)));
      end

      // Evictions from acceptance of their first flit to their WbAck
      if (wb_fire) wb_open <= !l2_slice_wb_msg.last;
      if (wb_fire && !wb_open) begin
        eviction_open[l2_slice_wb_msg.core][l2_slice_wb_msg.txn]   <= 1'b1;
        eviction_line[l2_slice_wb_msg.core][l2_slice_wb_msg.txn]   <= l2_slice_wb_msg.line;
        eviction_notice[l2_slice_wb_msg.core][l2_slice_wb_msg.txn] <=
            l2_slice_wb_msg.op == NB_WB_EVICT_NOTICE;
      end
      if (rsp_fire && (slice_l2_rsp_msg.op == NB_RSP_WB_ACK))
        eviction_open[slice_l2_rsp_msg.core][slice_l2_rsp_msg.txn] <= 1'b0;
      {eviction_crossed_read, writeback_crossed, notice_crossed} <=
          snp_fire && (slice_l2_snp_msg.op == NB_SNP_INVALIDATE) ?
          crossing(slice_l2_snp_msg) : 3'b000;

      // Full flush from its command to the first status read without FLUSH_BUSY
      if (apb_write && (apb_slice_paddr == MAINT_CMD) && (apb_slice_pwdata[2:0] == 3'd5))
        flush_running <= 1'b1;
      else if (apb_read && (apb_slice_paddr == STATUS) && !slice_apb_prdata[1])
        flush_running <= 1'b0;
      if (apb_read && (apb_slice_paddr == STATUS) && slice_apb_prdata[3]) reclaim_seen_busy <= 1'b1;

      // Runs of back-to-back transfers
      dat_run      <= dat_fire ? dat_run + 1 : 0;
      mem_read_run <= mem_r_fire ? mem_read_run + 1 : 0;
    end
  end

  // Coherence flows: answers and snoops
  cp_dat_grant_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
    dat_fire && (slice_l2_dat_msg.op == NB_DAT_READ) && (slice_l2_dat_msg.state == NB_MESI_S));
  cp_dat_grant_exclusive :
  cover property (@(posedge clk) disable iff (!rst_n)
    dat_fire && (slice_l2_dat_msg.op == NB_DAT_READ) && (slice_l2_dat_msg.state == NB_MESI_E));
  cp_dat_grant_modified :
  cover property (@(posedge clk) disable iff (!rst_n)
    dat_fire && (slice_l2_dat_msg.op == NB_DAT_READ) && (slice_l2_dat_msg.state == NB_MESI_M));
  cp_dat_read_hit_c4 :
  cover property (@(posedge clk) disable iff (!rst_n)
    dat_fire && (slice_l2_dat_msg.op == NB_DAT_READ) && slice_l2_dat_msg.c4);
  cp_upgrade_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_fire && (slice_l2_rsp_msg.op == NB_RSP_UPGRADE_GRANT));
  cp_upgrade_grant_dirty :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_fire && (slice_l2_rsp_msg.op == NB_RSP_UPGRADE_GRANT) && slice_l2_rsp_msg.dirty);
  cp_request_error_answer :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_fire && (slice_l2_rsp_msg.op == NB_RSP_ERROR));
  cp_snoop_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
    snp_fire && (slice_l2_snp_msg.op == NB_SNP_SHARED));
  cp_snoop_invalidate_by_request :
  cover property (@(posedge clk) disable iff (!rst_n)
    snp_fire && (slice_l2_snp_msg.op == NB_SNP_INVALIDATE) && nb_is_mshr(slice_l2_snp_msg.trk));
  cp_back_invalidation_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
    snp_fire && (slice_l2_snp_msg.op == NB_SNP_INVALIDATE) && !nb_is_mshr(slice_l2_snp_msg.trk));
  cp_snoop_answer_dirty_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    l2_slice_snprsp_valid && slice_l2_snprsp_ready && l2_slice_snprsp_msg.has_data &&
      l2_slice_snprsp_msg.dirty);

  // Evictions crossing snoops of their own line
  cp_notice_crosses_back_invalidation :
  cover property (@(posedge clk) disable iff (!rst_n) notice_crossed);
  cp_writeback_crosses_back_invalidation :
  cover property (@(posedge clk) disable iff (!rst_n) writeback_crossed);
  cp_eviction_crosses_request_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) eviction_crossed_read);

  // The directed crossing test reads these counts
  int notice_crossings = 0;
  int writeback_crossings = 0;

  always_ff @(posedge clk) begin
    if (rst_n && notice_crossed) notice_crossings <= notice_crossings + 1;
    if (rst_n && writeback_crossed) writeback_crossings <= writeback_crossings + 1;
  end

  // Atomics
  cp_atomic_add :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_ADD));
  cp_atomic_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_SWAP));
  cp_atomic_compare_and_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_CAS));
  cp_atomic_signed_min :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_SMIN));
  cp_atomic_signed_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_SMAX));
  cp_atomic_unsigned_min :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_UMIN));
  cp_atomic_unsigned_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && (l2_slice_req_msg.amo_op == NB_AMO_UMAX));
  cp_atomic_32_bit :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && !l2_slice_req_msg.amo_dword);
  cp_atomic_64_bit :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_fire && (l2_slice_req_msg.op == NB_REQ_ATOMIC) && l2_slice_req_msg.amo_dword);
  cp_atomic_result :
  cover property (@(posedge clk) disable iff (!rst_n)
    dat_fire && (slice_l2_dat_msg.op == NB_DAT_ATOMIC));

  // I/O port and stash
  cp_io_write_with_stash :
  cover property (@(posedge clk) disable iff (!rst_n) io_aw_fire && io_slice_awuser[0]);
  cp_io_write_without_stash :
  cover property (@(posedge clk) disable iff (!rst_n) io_aw_fire && !io_slice_awuser[0]);
  cp_io_write_partial_beat :
  cover property (@(posedge clk) disable iff (!rst_n) io_w_fire && !(&io_slice_wstrb));
  cp_io_read :
  cover property (@(posedge clk) disable iff (!rst_n) io_ar_fire);
  cp_io_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) io_b_fire && (slice_io_bresp == 2'b10));
  cp_io_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) io_r_fire && (slice_io_rresp == 2'b10));
  cp_io_writes_share_an_id :
  cover property (@(posedge clk) disable iff (!rst_n) io_same_id_write);

  // Memory port
  cp_memory_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) mem_r_fire && (mem_slice_rresp != 2'b00));
  cp_memory_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) mem_b_fire && (mem_slice_bresp != 2'b00));
  cp_memory_write_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) mem_w_fire && slice_mem_wuser);
  cp_dat_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) dat_fire && slice_l2_dat_msg.poison);

  // Every error kind logged, as read back from its counter
  cp_error_logged_data_ce :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h00) && (slice_apb_prdata != '0));
  cp_error_logged_data_ue :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h04) && (slice_apb_prdata != '0));
  cp_error_logged_tag_ce :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h08) && (slice_apb_prdata != '0));
  cp_error_logged_tag_ue :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h0C) && (slice_apb_prdata != '0));
  cp_error_logged_sf_ce :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h10) && (slice_apb_prdata != '0));
  cp_error_logged_sf_ue :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h14) && (slice_apb_prdata != '0));
  cp_error_logged_axi_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h18) && (slice_apb_prdata != '0));
  cp_error_logged_axi_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h1C) && (slice_apb_prdata != '0));
  cp_error_logged_protocol :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h20) && (slice_apb_prdata != '0));
  cp_error_logged_io :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_read && (apb_slice_paddr == ERROR_COUNTERS + 12'h24) && (slice_apb_prdata != '0));
  cp_interrupt_raised :
  cover property (@(posedge clk) disable iff (!rst_n) slice_irq);

  // Verdicts
  cp_verdict_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) slice_l2_verdict_valid);
  cp_verdict_pulse_with_dead_class :
  cover property (@(posedge clk) disable iff (!rst_n)
    slice_l2_verdict_valid && (slice_l2_verdict != '0));
  cp_verdict_pulse_during_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) slice_l2_verdict_valid && wb_fire);

  // Partitions and maintenance
  cp_way_mask_write_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_write && (apb_slice_paddr[11:8] == 4'h5) && (apb_slice_paddr[3:0] == 4'h0) &&
      (reads_open > 0));
  cp_limit_write_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_write && (apb_slice_paddr[11:8] == 4'h5) && (apb_slice_paddr[3:0] == 4'h4) &&
      (reads_open > 0));
  cp_reclaim_walk_seen_running :
  cover property (@(posedge clk) disable iff (!rst_n) reclaim_seen_busy);
  cp_core_request_while_flush_runs :
  cover property (@(posedge clk) disable iff (!rst_n) flush_running && req_fire);
  cp_writeback_while_flush_runs :
  cover property (@(posedge clk) disable iff (!rst_n)
    flush_running && wb_fire && !wb_open && l2_slice_wb_msg.dirty);

  // Backpressure held for two cycles, then the transfer
  cp_req_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (l2_slice_req_valid && !slice_l2_req_ready) ##1 (l2_slice_req_valid && !slice_l2_req_ready)
      ##1 req_fire);
  cp_wb_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (l2_slice_wb_valid && !slice_l2_wb_ready) ##1 (l2_slice_wb_valid && !slice_l2_wb_ready)
      ##1 wb_fire);
  cp_snprsp_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (l2_slice_snprsp_valid && !slice_l2_snprsp_ready) ##1
      (l2_slice_snprsp_valid && !slice_l2_snprsp_ready) ##1
      (l2_slice_snprsp_valid && slice_l2_snprsp_ready));
  cp_ack_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (l2_slice_ack_valid && !slice_l2_ack_ready) ##1 (l2_slice_ack_valid && !slice_l2_ack_ready)
      ##1 (l2_slice_ack_valid && slice_l2_ack_ready));
  cp_snp_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_l2_snp_valid && !l2_slice_snp_ready) ##1 (slice_l2_snp_valid && !l2_slice_snp_ready)
      ##1 snp_fire);
  cp_rsp_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_l2_rsp_valid && !l2_slice_rsp_ready) ##1 (slice_l2_rsp_valid && !l2_slice_rsp_ready)
      ##1 rsp_fire);
  cp_dat_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_l2_dat_valid && !l2_slice_dat_ready) ##1 (slice_l2_dat_valid && !l2_slice_dat_ready)
      ##1 dat_fire);
  cp_mem_aw_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_mem_awvalid && !mem_slice_awready) ##1 (slice_mem_awvalid && !mem_slice_awready)
      ##1 mem_aw_fire);
  cp_mem_w_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_mem_wvalid && !mem_slice_wready) ##1 (slice_mem_wvalid && !mem_slice_wready)
      ##1 mem_w_fire);
  cp_mem_ar_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_mem_arvalid && !mem_slice_arready) ##1 (slice_mem_arvalid && !mem_slice_arready)
      ##1 mem_ar_fire);
  cp_mem_r_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mem_slice_rvalid && !slice_mem_rready) ##1 (mem_slice_rvalid && !slice_mem_rready)
      ##1 mem_r_fire);
  cp_io_aw_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (io_slice_awvalid && !slice_io_awready) ##1 (io_slice_awvalid && !slice_io_awready)
      ##1 io_aw_fire);
  cp_io_w_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (io_slice_wvalid && !slice_io_wready) ##1 (io_slice_wvalid && !slice_io_wready)
      ##1 io_w_fire);
  cp_io_b_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_io_bvalid && !io_slice_bready) ##1 (slice_io_bvalid && !io_slice_bready)
      ##1 io_b_fire);
  cp_io_ar_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (io_slice_arvalid && !slice_io_arready) ##1 (io_slice_arvalid && !slice_io_arready)
      ##1 io_ar_fire);
  cp_io_r_backpressure_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slice_io_rvalid && !io_slice_rready) ##1 (slice_io_rvalid && !io_slice_rready)
      ##1 io_r_fire);

  // Resets: the state in the last clock before rst_n is sampled low. The
  // first term also needs rst_n high, so no point can be hit by the random
  // start values before the power-on reset.
  cp_reset_with_reads_in_flight :
  cover property (@(posedge clk) (rst_n && (reads_open > 0)) ##1 !rst_n);
  cp_reset_with_axi_burst_half_done :
  cover property (@(posedge clk)
    (rst_n && (mem_write_burst_half || (mem_read_bursts_half > 0))) ##1 !rst_n);
  cp_reset_with_memory_and_io_busy :
  cover property (@(posedge clk)
    (rst_n && (mem_reads_open > 0) && (mem_writes_open > 0) && (io_reads_open > 0) &&
      (io_writes_open > 0)) ##1 !rst_n);
  cp_reset_during_init_walk :
  cover property (@(posedge clk) (rst_n && !dut_init_done) ##1 !rst_n);
  cp_request_held_through_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
    (l2_slice_req_valid && !slice_l2_req_ready && !dut_init_done) ##1 req_fire);

  // Bandwidth
  cp_dat_eight_beats_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) dat_run >= 8);
  cp_memory_read_sixteen_beats_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) mem_read_run >= 16);

endmodule

bind tb_top nb_cover_mon u_cover_mon (
    .dut_init_done(slice_init_done),
    .*
);
