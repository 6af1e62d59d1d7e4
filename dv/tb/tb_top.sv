// Top-level testbench of the slice


module tb_top
  import nb_pkg::*;
#(
    parameter int unsigned LLC_SETS = 256
);

  localparam realtime CLK_HALF = 1.5ns;
  localparam int unsigned LLC_SET_BITS = $clog2(LLC_SETS);
  localparam int unsigned SF_SET_BITS = LLC_SET_BITS + 1;
  localparam int unsigned SF_ROWS_PER_BANK = 2 * LLC_SETS / NB_BANKS;
  localparam int unsigned WALK_LIMIT = SF_ROWS_PER_BANK + 16;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(CLK_HALF) clk = ~clk;

  // The cycle count moves on the falling edge, so every process that wakes on
  // a rising edge sees the same value.
  longint cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

  // Upstream channels, slice side
  logic                                l2_slice_req_valid;
  logic                                slice_l2_req_ready;
  nb_req_msg_t                         l2_slice_req_msg;
  logic                                l2_slice_wb_valid;
  logic                                slice_l2_wb_ready;
  nb_wb_msg_t                          l2_slice_wb_msg;
  logic                                l2_slice_snprsp_valid;
  logic                                slice_l2_snprsp_ready;
  nb_snprsp_msg_t                      l2_slice_snprsp_msg;
  logic                                l2_slice_ack_valid;
  logic                                slice_l2_ack_ready;
  nb_ack_msg_t                         l2_slice_ack_msg;
  logic                                slice_l2_snp_valid;
  logic                                l2_slice_snp_ready;
  nb_snp_msg_t                         slice_l2_snp_msg;
  logic                                slice_l2_rsp_valid;
  logic                                l2_slice_rsp_ready;
  nb_rsp_msg_t                         slice_l2_rsp_msg;
  logic                                slice_l2_dat_valid;
  logic                                l2_slice_dat_ready;
  nb_dat_msg_t                         slice_l2_dat_msg;
  logic                                slice_l2_credit_valid;
  nb_core_t                            slice_l2_credit_core;
  logic                                slice_l2_verdict_valid;
  logic           [  NB_VERDICT_W-1:0] slice_l2_verdict;

  // Upstream channels, L2 cluster side of the channel gates
  logic                                cluster_req_valid;
  logic                                cluster_req_ready;
  logic                                cluster_wb_valid;
  logic                                cluster_wb_ready;
  logic                                cluster_snprsp_valid;
  logic                                cluster_snprsp_ready;
  logic                                cluster_ack_valid;
  logic                                cluster_ack_ready;
  logic                                cluster_snp_valid;
  logic                                cluster_snp_ready;
  logic                                cluster_rsp_valid;
  logic                                cluster_rsp_ready;
  logic                                cluster_dat_valid;
  logic                                cluster_dat_ready;
  logic                                cluster_verdict_valid;
  logic           [  NB_VERDICT_W-1:0] cluster_verdict;
  nb_req_msg_t                         cluster_req_msg;
  nb_wb_msg_t                          cluster_wb_msg;
  nb_snprsp_msg_t                      cluster_snprsp_msg;
  nb_ack_msg_t                         cluster_ack_msg;
  logic                                cluster_credit_valid;

  // AXI master to memory
  logic                                slice_mem_awvalid;
  logic                                mem_slice_awready;
  logic           [   NB_MEM_ID_W-1:0] slice_mem_awid;
  nb_addr_t                            slice_mem_awaddr;
  logic           [               7:0] slice_mem_awlen;
  logic           [               2:0] slice_mem_awsize;
  logic           [               1:0] slice_mem_awburst;
  logic           [               3:0] slice_mem_awcache;
  logic           [               2:0] slice_mem_awprot;
  logic                                slice_mem_wvalid;
  logic                                mem_slice_wready;
  nb_data_t                            slice_mem_wdata;
  logic           [     NB_STRB_W-1:0] slice_mem_wstrb;
  logic                                slice_mem_wlast;
  logic                                slice_mem_wuser;
  logic                                mem_slice_bvalid;
  logic                                slice_mem_bready;
  logic           [   NB_MEM_ID_W-1:0] mem_slice_bid;
  logic           [               1:0] mem_slice_bresp;
  logic                                slice_mem_arvalid;
  logic                                mem_slice_arready;
  logic           [   NB_MEM_ID_W-1:0] slice_mem_arid;
  nb_addr_t                            slice_mem_araddr;
  logic           [               7:0] slice_mem_arlen;
  logic           [               2:0] slice_mem_arsize;
  logic           [               1:0] slice_mem_arburst;
  logic           [               3:0] slice_mem_arcache;
  logic           [               2:0] slice_mem_arprot;
  logic                                mem_slice_rvalid;
  logic                                slice_mem_rready;
  logic           [   NB_MEM_ID_W-1:0] mem_slice_rid;
  nb_data_t                            mem_slice_rdata;
  logic           [               1:0] mem_slice_rresp;
  logic                                mem_slice_rlast;
  logic                                mem_slice_ruser;

  // AXI slave for I/O
  logic                                io_slice_awvalid;
  logic                                slice_io_awready;
  logic           [    NB_IO_ID_W-1:0] io_slice_awid;
  nb_addr_t                            io_slice_awaddr;
  logic           [               7:0] io_slice_awlen;
  logic           [               2:0] io_slice_awsize;
  logic           [               1:0] io_slice_awburst;
  logic           [NB_IO_AWUSER_W-1:0] io_slice_awuser;
  logic                                io_slice_wvalid;
  logic                                slice_io_wready;
  nb_data_t                            io_slice_wdata;
  logic           [     NB_STRB_W-1:0] io_slice_wstrb;
  logic                                io_slice_wlast;
  logic                                slice_io_bvalid;
  logic                                io_slice_bready;
  logic           [    NB_IO_ID_W-1:0] slice_io_bid;
  logic           [               1:0] slice_io_bresp;
  logic                                io_slice_arvalid;
  logic                                slice_io_arready;
  logic           [    NB_IO_ID_W-1:0] io_slice_arid;
  nb_addr_t                            io_slice_araddr;
  logic           [               7:0] io_slice_arlen;
  logic           [               2:0] io_slice_arsize;
  logic           [               1:0] io_slice_arburst;
  logic                                slice_io_rvalid;
  logic                                io_slice_rready;
  logic           [    NB_IO_ID_W-1:0] slice_io_rid;
  nb_data_t                            slice_io_rdata;
  logic           [               1:0] slice_io_rresp;
  logic                                slice_io_rlast;
  logic                                slice_io_ruser;

  // APB
  logic                                apb_slice_psel;
  logic                                apb_slice_penable;
  logic                                apb_slice_pwrite;
  logic           [ NB_APB_ADDR_W-1:0] apb_slice_paddr;
  logic           [              31:0] apb_slice_pwdata;
  logic           [               3:0] apb_slice_pstrb;
  logic           [              31:0] slice_apb_prdata;
  logic                                slice_apb_pready;
  logic                                slice_apb_pslverr;

  logic                                slice_irq;

  // Device under test. The synthesized netlist has no parameters, because
  // its size was fixed when it was synthesized.
`ifdef NB_SLICE_BACKDOOR
  nb_llc_slice #(
      .LLC_SETS(LLC_SETS)
  ) u_dut (
`else
  nb_llc_slice u_dut (
`endif
      .clk                   (clk),
      .rst_n                 (rst_n),
      .l2_slice_req_valid    (l2_slice_req_valid),
      .slice_l2_req_ready    (slice_l2_req_ready),
      .l2_slice_req_msg      (l2_slice_req_msg),
      .l2_slice_wb_valid     (l2_slice_wb_valid),
      .slice_l2_wb_ready     (slice_l2_wb_ready),
      .l2_slice_wb_msg       (l2_slice_wb_msg),
      .l2_slice_snprsp_valid (l2_slice_snprsp_valid),
      .slice_l2_snprsp_ready (slice_l2_snprsp_ready),
      .l2_slice_snprsp_msg   (l2_slice_snprsp_msg),
      .l2_slice_ack_valid    (l2_slice_ack_valid),
      .slice_l2_ack_ready    (slice_l2_ack_ready),
      .l2_slice_ack_msg      (l2_slice_ack_msg),
      .slice_l2_snp_valid    (slice_l2_snp_valid),
      .l2_slice_snp_ready    (l2_slice_snp_ready),
      .slice_l2_snp_msg      (slice_l2_snp_msg),
      .slice_l2_rsp_valid    (slice_l2_rsp_valid),
      .l2_slice_rsp_ready    (l2_slice_rsp_ready),
      .slice_l2_rsp_msg      (slice_l2_rsp_msg),
      .slice_l2_dat_valid    (slice_l2_dat_valid),
      .l2_slice_dat_ready    (l2_slice_dat_ready),
      .slice_l2_dat_msg      (slice_l2_dat_msg),
      .slice_l2_credit_valid (slice_l2_credit_valid),
      .slice_l2_credit_core  (slice_l2_credit_core),
      .slice_l2_verdict_valid(slice_l2_verdict_valid),
      .slice_l2_verdict      (slice_l2_verdict),
      .slice_mem_awvalid     (slice_mem_awvalid),
      .mem_slice_awready     (mem_slice_awready),
      .slice_mem_awid        (slice_mem_awid),
      .slice_mem_awaddr      (slice_mem_awaddr),
      .slice_mem_awlen       (slice_mem_awlen),
      .slice_mem_awsize      (slice_mem_awsize),
      .slice_mem_awburst     (slice_mem_awburst),
      .slice_mem_awcache     (slice_mem_awcache),
      .slice_mem_awprot      (slice_mem_awprot),
      .slice_mem_wvalid      (slice_mem_wvalid),
      .mem_slice_wready      (mem_slice_wready),
      .slice_mem_wdata       (slice_mem_wdata),
      .slice_mem_wstrb       (slice_mem_wstrb),
      .slice_mem_wlast       (slice_mem_wlast),
      .slice_mem_wuser       (slice_mem_wuser),
      .mem_slice_bvalid      (mem_slice_bvalid),
      .slice_mem_bready      (slice_mem_bready),
      .mem_slice_bid         (mem_slice_bid),
      .mem_slice_bresp       (mem_slice_bresp),
      .slice_mem_arvalid     (slice_mem_arvalid),
      .mem_slice_arready     (mem_slice_arready),
      .slice_mem_arid        (slice_mem_arid),
      .slice_mem_araddr      (slice_mem_araddr),
      .slice_mem_arlen       (slice_mem_arlen),
      .slice_mem_arsize      (slice_mem_arsize),
      .slice_mem_arburst     (slice_mem_arburst),
      .slice_mem_arcache     (slice_mem_arcache),
      .slice_mem_arprot      (slice_mem_arprot),
      .mem_slice_rvalid      (mem_slice_rvalid),
      .slice_mem_rready      (slice_mem_rready),
      .mem_slice_rid         (mem_slice_rid),
      .mem_slice_rdata       (mem_slice_rdata),
      .mem_slice_rresp       (mem_slice_rresp),
      .mem_slice_rlast       (mem_slice_rlast),
      .mem_slice_ruser       (mem_slice_ruser),
      .io_slice_awvalid      (io_slice_awvalid),
      .slice_io_awready      (slice_io_awready),
      .io_slice_awid         (io_slice_awid),
      .io_slice_awaddr       (io_slice_awaddr),
      .io_slice_awlen        (io_slice_awlen),
      .io_slice_awsize       (io_slice_awsize),
      .io_slice_awburst      (io_slice_awburst),
      .io_slice_awuser       (io_slice_awuser),
      .io_slice_wvalid       (io_slice_wvalid),
      .slice_io_wready       (slice_io_wready),
      .io_slice_wdata        (io_slice_wdata),
      .io_slice_wstrb        (io_slice_wstrb),
      .io_slice_wlast        (io_slice_wlast),
      .slice_io_bvalid       (slice_io_bvalid),
      .io_slice_bready       (io_slice_bready),
      .slice_io_bid          (slice_io_bid),
      .slice_io_bresp        (slice_io_bresp),
      .io_slice_arvalid      (io_slice_arvalid),
      .slice_io_arready      (slice_io_arready),
      .io_slice_arid         (io_slice_arid),
      .io_slice_araddr       (io_slice_araddr),
      .io_slice_arlen        (io_slice_arlen),
      .io_slice_arsize       (io_slice_arsize),
      .io_slice_arburst      (io_slice_arburst),
      .slice_io_rvalid       (slice_io_rvalid),
      .io_slice_rready       (io_slice_rready),
      .slice_io_rid          (slice_io_rid),
      .slice_io_rdata        (slice_io_rdata),
      .slice_io_rresp        (slice_io_rresp),
      .slice_io_rlast        (slice_io_rlast),
      .slice_io_ruser        (slice_io_ruser),
      .apb_slice_psel        (apb_slice_psel),
      .apb_slice_penable     (apb_slice_penable),
      .apb_slice_pwrite      (apb_slice_pwrite),
      .apb_slice_paddr       (apb_slice_paddr),
      .apb_slice_pwdata      (apb_slice_pwdata),
      .apb_slice_pstrb       (apb_slice_pstrb),
      .slice_apb_prdata      (slice_apb_prdata),
      .slice_apb_pready      (slice_apb_pready),
      .slice_apb_pslverr     (slice_apb_pslverr),
      .slice_irq             (slice_irq)
  );

  // Sixteen L2 models
  nb_l2_cluster #(
      .LLC_SETS(LLC_SETS)
  ) u_l2 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .l2_slice_req_valid    (cluster_req_valid),
      .slice_l2_req_ready    (cluster_req_ready),
      .l2_slice_req_msg      (cluster_req_msg),
      .l2_slice_wb_valid     (cluster_wb_valid),
      .slice_l2_wb_ready     (cluster_wb_ready),
      .l2_slice_wb_msg       (cluster_wb_msg),
      .l2_slice_snprsp_valid (cluster_snprsp_valid),
      .slice_l2_snprsp_ready (cluster_snprsp_ready),
      .l2_slice_snprsp_msg   (cluster_snprsp_msg),
      .l2_slice_ack_valid    (cluster_ack_valid),
      .slice_l2_ack_ready    (cluster_ack_ready),
      .l2_slice_ack_msg      (cluster_ack_msg),
      .slice_l2_snp_valid    (cluster_snp_valid),
      .l2_slice_snp_ready    (cluster_snp_ready),
      .slice_l2_snp_msg      (slice_l2_snp_msg),
      .slice_l2_rsp_valid    (cluster_rsp_valid),
      .l2_slice_rsp_ready    (cluster_rsp_ready),
      .slice_l2_rsp_msg      (slice_l2_rsp_msg),
      .slice_l2_dat_valid    (cluster_dat_valid),
      .l2_slice_dat_ready    (cluster_dat_ready),
      .slice_l2_dat_msg      (slice_l2_dat_msg),
      .slice_l2_credit_valid (cluster_credit_valid),
      .slice_l2_credit_core  (slice_l2_credit_core),
      .slice_l2_verdict_valid(cluster_verdict_valid),
      .slice_l2_verdict      (cluster_verdict)
  );

  // Memory
  nb_axi_mem u_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_mem_awvalid(slice_mem_awvalid),
      .mem_slice_awready(mem_slice_awready),
      .slice_mem_awid   (slice_mem_awid),
      .slice_mem_awaddr (slice_mem_awaddr),
      .slice_mem_awlen  (slice_mem_awlen),
      .slice_mem_awsize (slice_mem_awsize),
      .slice_mem_awburst(slice_mem_awburst),
      .slice_mem_awcache(slice_mem_awcache),
      .slice_mem_awprot (slice_mem_awprot),
      .slice_mem_wvalid (slice_mem_wvalid),
      .mem_slice_wready (mem_slice_wready),
      .slice_mem_wdata  (slice_mem_wdata),
      .slice_mem_wstrb  (slice_mem_wstrb),
      .slice_mem_wlast  (slice_mem_wlast),
      .slice_mem_wuser  (slice_mem_wuser),
      .mem_slice_bvalid (mem_slice_bvalid),
      .slice_mem_bready (slice_mem_bready),
      .mem_slice_bid    (mem_slice_bid),
      .mem_slice_bresp  (mem_slice_bresp),
      .slice_mem_arvalid(slice_mem_arvalid),
      .mem_slice_arready(mem_slice_arready),
      .slice_mem_arid   (slice_mem_arid),
      .slice_mem_araddr (slice_mem_araddr),
      .slice_mem_arlen  (slice_mem_arlen),
      .slice_mem_arsize (slice_mem_arsize),
      .slice_mem_arburst(slice_mem_arburst),
      .slice_mem_arcache(slice_mem_arcache),
      .slice_mem_arprot (slice_mem_arprot),
      .mem_slice_rvalid (mem_slice_rvalid),
      .slice_mem_rready (slice_mem_rready),
      .mem_slice_rid    (mem_slice_rid),
      .mem_slice_rdata  (mem_slice_rdata),
      .mem_slice_rresp  (mem_slice_rresp),
      .mem_slice_rlast  (mem_slice_rlast),
      .mem_slice_ruser  (mem_slice_ruser)
  );

  // I/O master
  nb_io_bfm u_io (
      .clk             (clk),
      .rst_n           (rst_n),
      .io_slice_awvalid(io_slice_awvalid),
      .slice_io_awready(slice_io_awready),
      .io_slice_awid   (io_slice_awid),
      .io_slice_awaddr (io_slice_awaddr),
      .io_slice_awlen  (io_slice_awlen),
      .io_slice_awsize (io_slice_awsize),
      .io_slice_awburst(io_slice_awburst),
      .io_slice_awuser (io_slice_awuser),
      .io_slice_wvalid (io_slice_wvalid),
      .slice_io_wready (slice_io_wready),
      .io_slice_wdata  (io_slice_wdata),
      .io_slice_wstrb  (io_slice_wstrb),
      .io_slice_wlast  (io_slice_wlast),
      .slice_io_bvalid (slice_io_bvalid),
      .io_slice_bready (io_slice_bready),
      .slice_io_bid    (slice_io_bid),
      .slice_io_bresp  (slice_io_bresp),
      .io_slice_arvalid(io_slice_arvalid),
      .slice_io_arready(slice_io_arready),
      .io_slice_arid   (io_slice_arid),
      .io_slice_araddr (io_slice_araddr),
      .io_slice_arlen  (io_slice_arlen),
      .io_slice_arsize (io_slice_arsize),
      .io_slice_arburst(io_slice_arburst),
      .slice_io_rvalid (slice_io_rvalid),
      .io_slice_rready (io_slice_rready),
      .slice_io_rid    (slice_io_rid),
      .slice_io_rdata  (slice_io_rdata),
      .slice_io_rresp  (slice_io_rresp),
      .slice_io_rlast  (slice_io_rlast),
      .slice_io_ruser  (slice_io_ruser)
  );

  // APB master
  nb_apb_bfm u_apb (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_slice_psel   (apb_slice_psel),
      .apb_slice_penable(apb_slice_penable),
      .apb_slice_pwrite (apb_slice_pwrite),
      .apb_slice_paddr  (apb_slice_paddr),
      .apb_slice_pwdata (apb_slice_pwdata),
      .apb_slice_pstrb  (apb_slice_pstrb),
      .slice_apb_prdata (slice_apb_prdata),
      .slice_apb_pready (slice_apb_pready),
      .slice_apb_pslverr(slice_apb_pslverr)
  );

  // End of the initialization walk. The netlist has no internal names, so
  // there the walk ends at the first REQ ready after reset, and a transfer
  // on another channel before it is still caught.
  logic slice_init_done;

`ifdef NB_SLICE_BACKDOOR
  assign slice_init_done = u_dut.pipe_all_init_done;
`else
  logic slice_req_ready_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_req_ready_seen <= 1'b0;
    else if (slice_l2_req_ready) slice_req_ready_seen <= 1'b1;
  end

  assign slice_init_done = slice_req_ready_seen || slice_l2_req_ready;
`endif

  // No transfer while the slice is in reset or walking its rows
  nb_reset_port_chk #(
      .WALK_LIMIT(WALK_LIMIT)
  ) u_reset_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (slice_init_done),
      .req_valid    (l2_slice_req_valid),
      .req_ready    (slice_l2_req_ready),
      .wb_valid     (l2_slice_wb_valid),
      .wb_ready     (slice_l2_wb_ready),
      .snprsp_valid (l2_slice_snprsp_valid),
      .snprsp_ready (slice_l2_snprsp_ready),
      .ack_valid    (l2_slice_ack_valid),
      .ack_ready    (slice_l2_ack_ready),
      .snp_valid    (slice_l2_snp_valid),
      .snp_ready    (l2_slice_snp_ready),
      .rsp_valid    (slice_l2_rsp_valid),
      .rsp_ready    (l2_slice_rsp_ready),
      .dat_valid    (slice_l2_dat_valid),
      .dat_ready    (l2_slice_dat_ready),
      .credit_valid (slice_l2_credit_valid),
      .verdict_valid(slice_l2_verdict_valid),
      .mem_awvalid  (slice_mem_awvalid),
      .mem_awready  (mem_slice_awready),
      .mem_wvalid   (slice_mem_wvalid),
      .mem_wready   (mem_slice_wready),
      .mem_bvalid   (mem_slice_bvalid),
      .mem_bready   (slice_mem_bready),
      .mem_arvalid  (slice_mem_arvalid),
      .mem_arready  (mem_slice_arready),
      .mem_rvalid   (mem_slice_rvalid),
      .mem_rready   (slice_mem_rready),
      .io_awvalid   (io_slice_awvalid),
      .io_awready   (slice_io_awready),
      .io_wvalid    (io_slice_wvalid),
      .io_wready    (slice_io_wready),
      .io_bvalid    (slice_io_bvalid),
      .io_bready    (io_slice_bready),
      .io_arvalid   (io_slice_arvalid),
      .io_arready   (slice_io_arready),
      .io_rvalid    (slice_io_rvalid),
      .io_rready    (io_slice_rready),
      .apb_psel     (apb_slice_psel),
      .apb_penable  (apb_slice_penable),
      .apb_pready   (slice_apb_pready)
  );

  // SNPRSP and ACK acceptance bound from the end of the walk
  nb_accept_chk u_accept_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (cycle),
      .req_ready   (slice_l2_req_ready),
      .snprsp_valid(l2_slice_snprsp_valid),
      .snprsp_ready(slice_l2_snprsp_ready),
      .snprsp_msg  (l2_slice_snprsp_msg),
      .ack_valid   (l2_slice_ack_valid),
      .ack_ready   (slice_l2_ack_ready),
      .ack_msg     (l2_slice_ack_msg),
      .wb_valid    (l2_slice_wb_valid),
      .wb_ready    (slice_l2_wb_ready),
      .mem_rvalid  (mem_slice_rvalid),
      .mem_rready  (slice_mem_rready)
  );

`ifdef NB_SLICE_BACKDOOR
  // Write line order, from the I/O port's bindings and the tracker file
  nb_io_order_chk u_io_order_chk (
      .clk            (clk),
      .rst_n          (u_dut.rst_sync_n),
      .aw_valid       (io_slice_awvalid),
      .aw_ready       (slice_io_awready),
      .aw_id          (io_slice_awid),
      .aw_addr        (io_slice_awaddr),
      .aw_len         (io_slice_awlen),
      .aw_size        (io_slice_awsize),
      .w_valid        (io_slice_wvalid),
      .w_ready        (slice_io_wready),
      .b_valid        (slice_io_bvalid),
      .b_ready        (io_slice_bready),
      .b_id           (slice_io_bid),
      .slot_take      (u_dut.u_io.wr_slot_take),
      .slot_id        (u_dut.u_io.slot_wr_id),
      .slot_burst     (u_dut.u_io.wr_slot_burst),
      .bind_valid     (u_dut.u_io.issue_bind_valid),
      .bind_slot      (u_dut.u_io.issue_bind_slot),
      .bind_mshr      (u_dut.u_io.issue_bind_mshr),
      .bind_read      (u_dut.u_io.issue_rd_bound),
      .trk_busy       (u_dut.u_trk.u_table.busy_q),
      .trk_release    (u_dut.u_trk.u_table.release_now),
      .trk_snoop_wait (u_dut.u_trk.u_table.snp_wait_q),
      .trk_snoop_busy (u_dut.u_trk.u_table.snp_busy),
      .trk_read_need  (u_dut.u_trk.u_table.rd_need_q),
      .trk_modify_need(u_dut.u_trk.u_table.mod_need_q)
  );
`endif

  // ---------------------------------------------------------------------------
  // Channel gates between the L2 cluster and the slice
  // ---------------------------------------------------------------------------

  // A test can hold any upstream channel, as a congested interconnect would.
  // The hold takes effect only between messages, so no valid is ever dropped
  // and no multi-flit message is split.
  localparam int CH_REQ = 0;
  localparam int CH_WB = 1;
  localparam int CH_SNPRSP = 2;
  localparam int CH_ACK = 3;
  localparam int CH_SNP = 4;
  localparam int CH_RSP = 5;
  localparam int CH_DAT = 6;
  localparam int CHANNELS = 7;

  bit   [CHANNELS-1:0] channel_hold_request = '0;
  logic [CHANNELS-1:0] channel_held;
  logic [CHANNELS-1:0] channel_in_message;
  logic [CHANNELS-1:0] channel_source_valid;
  logic [CHANNELS-1:0] channel_sink_ready;
  logic [CHANNELS-1:0] channel_last;

  assign channel_source_valid = {
    slice_l2_dat_valid,
    slice_l2_rsp_valid,
    slice_l2_snp_valid,
    cluster_ack_valid,
    cluster_snprsp_valid,
    cluster_wb_valid,
    cluster_req_valid
  };
  assign channel_sink_ready = {
    cluster_dat_ready,
    cluster_rsp_ready,
    cluster_snp_ready,
    slice_l2_ack_ready,
    slice_l2_snprsp_ready,
    slice_l2_wb_ready,
    slice_l2_req_ready
  };
  assign channel_last = {
    slice_l2_dat_msg.last, 1'b1, 1'b1, 1'b1, l2_slice_snprsp_msg.last, l2_slice_wb_msg.last, 1'b1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_held <= '0;
      channel_in_message <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic shown;
        logic fire;
        logic between;
        shown = channel_source_valid[channel] && !channel_held[channel];
        fire = shown && channel_sink_ready[channel];
        between = fire ? channel_last[channel] : !shown && !channel_in_message[channel];
        if (fire) channel_in_message[channel] <= !channel_last[channel];
        if (!channel_hold_request[channel]) channel_held[channel] <= 1'b0;
        else if (between) channel_held[channel] <= 1'b1;
      end
    end
  end

  // A test can play one core itself, to send messages that no L2 model sends.
  // It drives a channel only while the cluster's side of it is held, so the
  // two never drive one channel at once. The slice's SNP, RSP, DAT and
  // credits for that core go to the test instead of the cluster, and the port
  // logs below still record them. The core's own L2 model must stay idle.
  bit             raw_core_on = 1'b0;
  nb_core_t       raw_core = nb_core_t'(NB_CORES - 1);
  logic           raw_req_valid = 1'b0;
  nb_req_msg_t    raw_req_msg = '0;
  logic           raw_wb_valid = 1'b0;
  nb_wb_msg_t     raw_wb_msg = '0;
  logic           raw_snprsp_valid = 1'b0;
  nb_snprsp_msg_t raw_snprsp_msg = '0;
  logic           raw_ack_valid = 1'b0;
  nb_ack_msg_t    raw_ack_msg = '0;
  logic           raw_req_shown;
  logic           raw_req_taken;
  logic           raw_takes_snp;
  logic           raw_takes_rsp;
  logic           raw_takes_dat;
  logic           raw_takes_credit;

  assign raw_takes_snp = raw_core_on && (slice_l2_snp_msg.core == raw_core);
  assign raw_takes_rsp = raw_core_on && (slice_l2_rsp_msg.core == raw_core);
  assign raw_takes_dat = raw_core_on && (slice_l2_dat_msg.core == raw_core);
  assign raw_takes_credit = raw_core_on && (slice_l2_credit_core == raw_core);

  // REQ is never held for the raw core, because the L2 models check that REQ
  // ready stays high after the walk. A raw REQ goes in the cycles the
  // cluster leaves free, and REQ ready is high in every one of them.
  assign raw_req_shown = raw_req_valid && !(cluster_req_valid && !channel_held[CH_REQ]);
  assign raw_req_taken = raw_req_shown && slice_l2_req_ready;
  assign l2_slice_req_valid = cluster_req_valid && !channel_held[CH_REQ] || raw_req_valid;
  assign l2_slice_req_msg = raw_req_shown ? raw_req_msg : cluster_req_msg;
  assign cluster_req_ready = slice_l2_req_ready && !channel_held[CH_REQ];
  assign l2_slice_wb_valid = cluster_wb_valid && !channel_held[CH_WB] || raw_wb_valid;
  assign l2_slice_wb_msg = raw_wb_valid ? raw_wb_msg : cluster_wb_msg;
  assign cluster_wb_ready = slice_l2_wb_ready && !channel_held[CH_WB];
  assign l2_slice_snprsp_valid = cluster_snprsp_valid && !channel_held[CH_SNPRSP] ||
      raw_snprsp_valid;
  assign l2_slice_snprsp_msg = raw_snprsp_valid ? raw_snprsp_msg : cluster_snprsp_msg;
  assign cluster_snprsp_ready = slice_l2_snprsp_ready && !channel_held[CH_SNPRSP];
  assign l2_slice_ack_valid = cluster_ack_valid && !channel_held[CH_ACK] || raw_ack_valid;
  assign l2_slice_ack_msg = raw_ack_valid ? raw_ack_msg : cluster_ack_msg;
  assign cluster_ack_ready = slice_l2_ack_ready && !channel_held[CH_ACK];
  assign cluster_snp_valid = slice_l2_snp_valid && !channel_held[CH_SNP] && !raw_takes_snp;
  assign l2_slice_snp_ready = raw_takes_snp || cluster_snp_ready && !channel_held[CH_SNP];
  assign cluster_rsp_valid = slice_l2_rsp_valid && !channel_held[CH_RSP] && !raw_takes_rsp;
  assign l2_slice_rsp_ready = raw_takes_rsp || cluster_rsp_ready && !channel_held[CH_RSP];
  assign cluster_dat_valid = slice_l2_dat_valid && !channel_held[CH_DAT] && !raw_takes_dat;
  assign l2_slice_dat_ready = raw_takes_dat || cluster_dat_ready && !channel_held[CH_DAT];
  assign cluster_credit_valid = slice_l2_credit_valid && !raw_takes_credit;

  function automatic void hold_channel(int channel, bit on);
    channel_hold_request[channel] = on;
  endfunction

  // A test can show the L2s a verdict of its own choosing, which stands for
  // the slice's until the override ends. The slice's own pulses are logged.
  bit verdict_override = 1'b0;
  bit verdict_override_pulse = 1'b0;
  logic [NB_VERDICT_W-1:0] verdict_override_value = '0;

  assign cluster_verdict_valid = verdict_override ? verdict_override_pulse : slice_l2_verdict_valid;
  assign cluster_verdict = verdict_override ? verdict_override_value : slice_l2_verdict;

  task automatic force_verdict(input logic [NB_VERDICT_W-1:0] value);
    @(posedge clk);
    verdict_override <= 1'b1;
    verdict_override_value <= value;
    verdict_override_pulse <= 1'b1;
    @(posedge clk);
    verdict_override_pulse <= 1'b0;
    @(posedge clk);
  endtask

  // Give the L2s the slice's current vector again, with a pulse
  task automatic release_verdict();
    @(posedge clk);
    verdict_override_value <= slice_l2_verdict;
    verdict_override_pulse <= 1'b1;
    @(posedge clk);
    verdict_override_pulse <= 1'b0;
    verdict_override <= 1'b0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Transfer logs, taken at the slice's ports
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] cycle;
    nb_req_msg_t msg;
  } req_event_t;

  typedef struct packed {
    logic [31:0] cycle;
    nb_wb_msg_t  msg;
  } wb_event_t;

  typedef struct packed {
    logic [31:0]    cycle;
    nb_snprsp_msg_t msg;
  } snprsp_event_t;

  typedef struct packed {
    logic [31:0] cycle;
    nb_ack_msg_t msg;
  } ack_event_t;

  typedef struct packed {
    logic [31:0] cycle;
    nb_snp_msg_t msg;
  } snp_event_t;

  typedef struct packed {
    logic [31:0] cycle;
    nb_rsp_msg_t msg;
  } rsp_event_t;

  typedef struct packed {
    logic [31:0] cycle;
    logic [31:0] first_valid;
    nb_dat_msg_t msg;
  } dat_event_t;

  typedef struct packed {
    logic [31:0]            cycle;
    logic [NB_MEM_ID_W-1:0] id;
    nb_line_addr_t          line;
  } axi_addr_event_t;

  typedef struct packed {
    logic [31:0] cycle;
    nb_data_t    data;
    logic        poison;
    logic        last;
  } axi_data_event_t;

  typedef struct packed {
    logic [31:0]            cycle;
    logic [NB_MEM_ID_W-1:0] id;
    logic [1:0]             resp;
  } axi_resp_event_t;

  req_event_t             req_log     [       $];
  wb_event_t              wb_log      [       $];
  snprsp_event_t          snprsp_log  [       $];
  ack_event_t             ack_log     [       $];
  snp_event_t             snp_log     [       $];
  rsp_event_t             rsp_log     [       $];
  dat_event_t             dat_log     [       $];
  axi_addr_event_t        mem_ar_log  [       $];
  axi_addr_event_t        mem_aw_log  [       $];
  axi_data_event_t        mem_w_log   [       $];
  axi_resp_event_t        mem_b_log   [       $];
  axi_resp_event_t        mem_r_log   [       $];
  logic            [31:0] verdict_log [       $];
  int                     credit_count[NB_CORES];

  function automatic void clear_logs();
    req_log.delete();
    wb_log.delete();
    snprsp_log.delete();
    ack_log.delete();
    snp_log.delete();
    rsp_log.delete();
    dat_log.delete();
    mem_ar_log.delete();
    mem_aw_log.delete();
    mem_w_log.delete();
    mem_b_log.delete();
    mem_r_log.delete();
    verdict_log.delete();
  endfunction

  // +verbose prints every transfer at the slice's ports
  bit verbose = 1'b0;

  function automatic void print_transfers(logic [31:0] now);
    if (l2_slice_req_valid && slice_l2_req_ready)
      $display(
          "%0d REQ core %0d txn %0d op %0d addr %h",
          now,
          l2_slice_req_msg.core,
          l2_slice_req_msg.txn,
          l2_slice_req_msg.op,
          l2_slice_req_msg.addr
      );
    if (l2_slice_wb_valid && slice_l2_wb_ready)
      $display(
          "%0d WB core %0d txn %0d op %0d line %h dirty %0d cls %0d dead %0d poison %0d last %0d",
          now,
          l2_slice_wb_msg.core,
          l2_slice_wb_msg.txn,
          l2_slice_wb_msg.op,
          l2_slice_wb_msg.line,
          l2_slice_wb_msg.dirty,
          l2_slice_wb_msg.cls,
          l2_slice_wb_msg.dead,
          l2_slice_wb_msg.poison,
          l2_slice_wb_msg.last
      );
    if (l2_slice_snprsp_valid && slice_l2_snprsp_ready)
      $display(
          "%0d SNPRSP core %0d trk %0d shared %0d data %0d dirty %0d last %0d",
          now,
          l2_slice_snprsp_msg.core,
          l2_slice_snprsp_msg.trk,
          l2_slice_snprsp_msg.final_shared,
          l2_slice_snprsp_msg.has_data,
          l2_slice_snprsp_msg.dirty,
          l2_slice_snprsp_msg.last
      );
    if (l2_slice_ack_valid && slice_l2_ack_ready)
      $display("%0d ACK core %0d trk %0d", now, l2_slice_ack_msg.core, l2_slice_ack_msg.trk);
    if (slice_l2_snp_valid && l2_slice_snp_ready)
      $display(
          "%0d SNP core %0d trk %0d op %0d line %h",
          now,
          slice_l2_snp_msg.core,
          slice_l2_snp_msg.trk,
          slice_l2_snp_msg.op,
          slice_l2_snp_msg.line
      );
    if (slice_l2_rsp_valid && l2_slice_rsp_ready)
      $display(
          "%0d RSP core %0d txn %0d trk %0d op %0d dirty %0d",
          now,
          slice_l2_rsp_msg.core,
          slice_l2_rsp_msg.txn,
          slice_l2_rsp_msg.trk,
          slice_l2_rsp_msg.op,
          slice_l2_rsp_msg.dirty
      );
    if (slice_l2_dat_valid && l2_slice_dat_ready)
      $display(
          "%0d DAT core %0d txn %0d trk %0d op %0d state %0d c4 %0d poison %0d last %0d data %h",
          now,
          slice_l2_dat_msg.core,
          slice_l2_dat_msg.txn,
          slice_l2_dat_msg.trk,
          slice_l2_dat_msg.op,
          slice_l2_dat_msg.state,
          slice_l2_dat_msg.c4,
          slice_l2_dat_msg.poison,
          slice_l2_dat_msg.last,
          slice_l2_dat_msg.data[63:0]
      );
    if (slice_mem_arvalid && mem_slice_arready)
      $display("%0d AR id %0d addr %h", now, slice_mem_arid, slice_mem_araddr);
    if (slice_mem_awvalid && mem_slice_awready)
      $display("%0d AW id %0d addr %h", now, slice_mem_awid, slice_mem_awaddr);
    if (slice_mem_wvalid && mem_slice_wready)
      $display(
          "%0d W last %0d poison %0d data %h",
          now,
          slice_mem_wlast,
          slice_mem_wuser,
          slice_mem_wdata[63:0]
      );
    if (mem_slice_bvalid && slice_mem_bready)
      $display("%0d B id %0d resp %0d", now, mem_slice_bid, mem_slice_bresp);
    if (mem_slice_rvalid && slice_mem_rready)
      $display(
          "%0d R id %0d last %0d resp %0d data %h",
          now,
          mem_slice_rid,
          mem_slice_rlast,
          mem_slice_rresp,
          mem_slice_rdata[63:0]
      );
    if (io_slice_awvalid && slice_io_awready)
      $display(
          "%0d IO AW id %0d addr %h len %0d burst %0d user %h",
          now,
          io_slice_awid,
          io_slice_awaddr,
          io_slice_awlen,
          io_slice_awburst,
          io_slice_awuser
      );
    if (io_slice_wvalid && slice_io_wready)
      $display("%0d IO W last %0d strb %h", now, io_slice_wlast, io_slice_wstrb);
    if (slice_io_bvalid && io_slice_bready)
      $display("%0d IO B id %0d resp %0d", now, slice_io_bid, slice_io_bresp);
    if (io_slice_arvalid && slice_io_arready)
      $display(
          "%0d IO AR id %0d addr %h len %0d", now, io_slice_arid, io_slice_araddr, io_slice_arlen
      );
    if (slice_io_rvalid && io_slice_rready)
      $display(
          "%0d IO R id %0d last %0d resp %0d", now, slice_io_rid, slice_io_rlast, slice_io_rresp
      );
    if (apb_slice_psel && apb_slice_penable && slice_apb_pready)
      $display(
          "%0d APB %s addr %h data %h",
          now,
          apb_slice_pwrite ? "write" : "read",
          apb_slice_paddr,
          apb_slice_pwrite ? apb_slice_pwdata : slice_apb_prdata
      );
    if (slice_l2_verdict_valid) $display("%0d VERDICT %h", now, slice_l2_verdict);
  endfunction

  logic [31:0] dat_first_valid;
  logic        dat_waiting = 1'b0;
  logic        any_transfer;

  assign any_transfer =
      (l2_slice_req_valid && slice_l2_req_ready) || (l2_slice_wb_valid && slice_l2_wb_ready) ||
      (l2_slice_snprsp_valid && slice_l2_snprsp_ready) ||
      (l2_slice_ack_valid && slice_l2_ack_ready) || (slice_l2_snp_valid && l2_slice_snp_ready) ||
      (slice_l2_rsp_valid && l2_slice_rsp_ready) || (slice_l2_dat_valid && l2_slice_dat_ready) ||
      (slice_mem_awvalid && mem_slice_awready) || (slice_mem_wvalid && mem_slice_wready) ||
      (mem_slice_bvalid && slice_mem_bready) || (slice_mem_arvalid && mem_slice_arready) ||
      (mem_slice_rvalid && slice_mem_rready) || (io_slice_awvalid && slice_io_awready) ||
      (io_slice_wvalid && slice_io_wready) || (slice_io_bvalid && io_slice_bready) ||
      (io_slice_arvalid && slice_io_arready) || (slice_io_rvalid && io_slice_rready) ||
      (apb_slice_psel && apb_slice_penable && slice_apb_pready);

  always @(posedge clk) begin
    if (rst_n) begin
      logic [31:0] now;
      now = 32'(cycle);
      if (l2_slice_req_valid && slice_l2_req_ready) req_log.push_back({now, l2_slice_req_msg});
      if (l2_slice_wb_valid && slice_l2_wb_ready) wb_log.push_back({now, l2_slice_wb_msg});
      if (l2_slice_snprsp_valid && slice_l2_snprsp_ready)
        snprsp_log.push_back({now, l2_slice_snprsp_msg});
      if (l2_slice_ack_valid && slice_l2_ack_ready) ack_log.push_back({now, l2_slice_ack_msg});
      if (slice_l2_snp_valid && l2_slice_snp_ready) snp_log.push_back({now, slice_l2_snp_msg});
      if (slice_l2_rsp_valid && l2_slice_rsp_ready) rsp_log.push_back({now, slice_l2_rsp_msg});
      if (slice_l2_dat_valid) begin
        logic [31:0] start;
        start = dat_waiting ? dat_first_valid : now;
        if (l2_slice_dat_ready) dat_log.push_back({now, start, slice_l2_dat_msg});
        dat_first_valid <= start;
        dat_waiting <= !l2_slice_dat_ready;
      end else begin
        dat_waiting <= 1'b0;
      end
      if (slice_mem_arvalid && mem_slice_arready)
        mem_ar_log.push_back({now, slice_mem_arid, slice_mem_araddr[NB_ADDR_W-1:NB_LINE_OFFSET_W]});
      if (slice_mem_awvalid && mem_slice_awready)
        mem_aw_log.push_back({now, slice_mem_awid, slice_mem_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W]});
      if (slice_mem_wvalid && mem_slice_wready)
        mem_w_log.push_back({now, slice_mem_wdata, slice_mem_wuser, slice_mem_wlast});
      if (mem_slice_bvalid && slice_mem_bready)
        mem_b_log.push_back({now, mem_slice_bid, mem_slice_bresp});
      if (mem_slice_rvalid && slice_mem_rready && mem_slice_rlast)
        mem_r_log.push_back({now, mem_slice_rid, mem_slice_rresp});
      if (slice_l2_verdict_valid) verdict_log.push_back(now);
      if (slice_l2_credit_valid) credit_count[slice_l2_credit_core]++;
      if (verbose) print_transfers(now);
    end else begin
      dat_waiting <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Failure, watchdog and reset checks
  // ---------------------------------------------------------------------------

  string test_name = "";
  int    seed = 1;
  bit    test_failed = 1'b0;
  int    watchdog_limit = 5000;
  longint max_cycles = 400000;
  longint last_progress = 0;

  function automatic void tb_fail(string reason);
    if (!test_failed) begin
      test_failed = 1'b1;
      $display("[%0t] cycle %0d", $time, cycle);
      $display("TEST FAILED: %s", reason);
      $fatal(1, "%s: %s", test_name, reason);
    end
  endfunction

  function automatic void tb_check(bit condition, string what);
    if (!condition) tb_fail(what);
  endfunction

  // Errors found by a bus-functional model end the test at once
  always @(posedge clk) begin
    if (u_mem.errors != 0) tb_fail($sformatf("memory model: %s", u_mem.first_error));
    if (u_io.errors != 0) tb_fail($sformatf("I/O master: %s", u_io.first_error));
    if (u_apb.errors != 0) tb_fail($sformatf("APB master: %s", u_apb.first_error));
    if (u_reset_chk.violations != 0)
      tb_fail($sformatf("reset port check: %s", u_reset_chk.first_violation));
    if (u_accept_chk.violations != 0)
      tb_fail($sformatf("acceptance check: %s", u_accept_chk.first_violation));
`ifdef NB_SLICE_BACKDOOR
    if (u_io_order_chk.violations != 0)
      tb_fail($sformatf("I/O write order check: %s", u_io_order_chk.first_violation));
`endif
    if (u_l2.l2_errors() != 0)
      tb_fail($sformatf("L2 cluster reports %0d errors", u_l2.l2_errors()));
  end

  // Watchdog: no transfer on any port for watchdog_limit cycles, or the hard
  // limit on the test's length
  always @(posedge clk) begin
    if (!rst_n || any_transfer) last_progress = cycle;
    if (cycle - last_progress > longint'(watchdog_limit))
      tb_fail($sformatf("watchdog: no transfer on any port for %0d cycles", watchdog_limit));
    if (cycle > max_cycles) tb_fail($sformatf("watchdog: hard limit of %0d cycles", max_cycles));
  end

  // Reset and initialization walk. The slice leaves reset on the second rising
  // edge that samples rst_n high, so until then nothing may be valid or ready.
  // Until the walk ends no channel may accept a transfer.
  int     reset_high_edges = 0;
  bit     walk_running = 1'b0;
  bit     init_done = 1'b0;
  longint reset_end_cycle = 0;
  longint walk_done_cycle = 0;
  int     resets_done = 0;

  function automatic void check_quiet_in_reset();
    if (slice_l2_snp_valid || slice_l2_rsp_valid || slice_l2_dat_valid || slice_l2_credit_valid ||
        slice_l2_verdict_valid || slice_mem_awvalid || slice_mem_wvalid || slice_mem_arvalid ||
        slice_io_bvalid || slice_io_rvalid || slice_irq)
      tb_fail("a valid or the interrupt was high during reset");
    if (slice_l2_req_ready || slice_l2_wb_ready || slice_l2_snprsp_ready || slice_l2_ack_ready ||
        slice_io_awready || slice_io_wready || slice_io_arready || slice_mem_bready ||
        slice_mem_rready || slice_apb_pready)
      tb_fail("a ready was high during reset");
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_high_edges = 0;
      walk_running = 1'b0;
      init_done = 1'b0;
      // Not at the first edge after power-on (see nb_reset_port_chk)
      if (cycle != 0) check_quiet_in_reset();
    end else if (reset_high_edges < 2) begin
      check_quiet_in_reset();
      reset_high_edges++;
      if (reset_high_edges == 2) begin
        reset_end_cycle = cycle;
        walk_running = 1'b1;
      end
    end else if (walk_running) begin
      if (slice_l2_req_ready) begin
        walk_running = 1'b0;
        init_done = 1'b1;
        walk_done_cycle = cycle;
        resets_done++;
        if (cycle - reset_end_cycle > longint'(WALK_LIMIT))
          tb_fail(
              $sformatf(
              "initialization walk took %0d cycles, limit %0d", cycle - reset_end_cycle, WALK_LIMIT
              ));
      end else if (slice_l2_wb_ready || slice_l2_snprsp_ready || slice_l2_ack_ready ||
                   slice_io_awready || slice_io_arready || slice_io_wready) begin
        tb_fail("a channel was ready before the initialization walk ended");
      end else if (cycle - reset_end_cycle > longint'(WALK_LIMIT)) begin
        tb_fail($sformatf("initialization walk not done %0d cycles after reset", WALK_LIMIT));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coherence events, counted from the signals between units
  // ---------------------------------------------------------------------------

  // Only the documented unit signals are read here, never a unit's internals.
  // A directed test searches the event log for the race it aims at, and the
  // random tests print the counts. The flag of an event is the re-pass bit of
  // a P1 operation, or the dirty bit of a snoop answer.
  typedef enum int {
    EV_SQUASH,
    EV_LINK,
    EV_PASS,
    EV_FWD_OFFER,
    EV_FWD_USED,
    EV_FWD_DROPPED,
    EV_BACK_INVAL,
    EV_VICTIM,
    EV_RETRY,
    EV_INSERT_AHEAD,
    EV_REPASS_HELD,
    EV_REPASS_RACE,
    EV_SNOOP_ANSWER,
    EV_MEM_WRITE,
    EV_KINDS
  } coh_event_e;

  typedef struct {
    longint        cycle;
    coh_event_e    kind;
    nb_line_addr_t line;
    int            trk;
    int            core;
    nb_p1_outcome_e outcome;
    logic          flag;
  } coh_event_t;

  coh_event_t    coh_log           [$];
  bit            coh_keep_log = 1'b1;
  longint        coh_count         [EV_KINDS];
  nb_line_addr_t coh_waiting       [int];
  nb_line_addr_t coh_pass_line     [int];
  bit            coh_fwd_offered   [int];
  longint        coh_last_alloc    [nb_line_addr_t];

  function automatic void coh_note(coh_event_e kind, nb_line_addr_t line, int trk, int core,
                                   nb_p1_outcome_e outcome, logic flag);
    coh_event_t event_record;
    event_record.cycle = cycle;
    event_record.kind = kind;
    event_record.line = line;
    event_record.trk = trk;
    event_record.core = core;
    event_record.outcome = outcome;
    event_record.flag = flag;
    coh_count[kind]++;
    if (coh_keep_log) coh_log.push_back(event_record);
  endfunction

  // The events come from signals inside the slice, so the netlist build has
  // none, and a test that reads them fails there.
  function automatic void coh_require();
`ifndef NB_SLICE_BACKDOOR
    tb_fail("coherence events need the slice's RTL (define NB_SLICE_BACKDOOR)");
`endif
  endfunction

  function automatic void coh_clear();
    coh_require();
    coh_log.delete();
    foreach (coh_count[kind]) coh_count[kind] = 0;
  endfunction

`ifdef NB_SLICE_BACKDOOR
  always @(posedge clk) begin
    if (!rst_n) begin
      coh_waiting.delete();
      coh_pass_line.delete();
      coh_fwd_offered.delete();
      coh_last_alloc.delete();
    end else begin
      nb_p1_result_t result;
      int trk;

      // P1 outcome of every operation
      result = u_dut.pipe_all_p1_result;
      trk = int'(result.op.trk);
      if (u_dut.pipe_all_p1_valid) begin
        coh_pass_line[trk] = result.op.line;
        if (result.op.repass && coh_last_alloc.exists(result.op.line) &&
            cycle - coh_last_alloc[result.op.line] <= 4)
          coh_note(EV_REPASS_RACE, result.op.line, trk, int'(result.op.core), result.outcome,
                   1'b1);
        case (result.outcome)
          NB_P1_SQUASH: begin
            coh_note(EV_SQUASH, result.op.line, trk, int'(result.op.core), result.outcome,
                     result.op.repass);
            if (result.op.repass)
              coh_note(EV_REPASS_HELD, result.op.line, trk, int'(result.op.core), result.outcome,
                       1'b1);
          end
          NB_P1_LINK: begin
            coh_note(EV_LINK, result.op.line, trk, int'(result.op.core), result.outcome,
                     result.op.repass);
            if (result.op.repass)
              coh_note(EV_REPASS_HELD, result.op.line, trk, int'(result.op.core), result.outcome,
                       1'b1);
            else coh_waiting[trk] = result.op.line;
          end
          default: begin
            coh_note(EV_PASS, result.op.line, trk, int'(result.op.core), result.outcome,
                     result.op.repass);
            coh_waiting.delete(trk);
            if (result.fwd) begin
              coh_fwd_offered[trk] = 1'b1;
              coh_note(EV_FWD_OFFER, result.op.line, trk, int'(result.op.core), result.outcome,
                       result.op.repass);
            end
          end
        endcase
      end

      // P4 plans: forwards taken or dropped, retries for busy ways
      if (u_dut.pipe_trk_upd_valid_p4) begin
        nb_trk_plan_t plan;
        int id;
        nb_line_addr_t line;
        plan = u_dut.pipe_trk_upd_plan_p4;
        id = int'(u_dut.pipe_trk_upd_id_p4);
        line = coh_pass_line.exists(id) ? coh_pass_line[id] : '0;
        if (plan.repass) coh_note(EV_RETRY, line, id, -1, NB_P1_PROCEED, 1'b0);
        if (coh_fwd_offered.exists(id)) begin
          coh_note(plan.fwd_valid ? EV_FWD_USED : EV_FWD_DROPPED, line, id, -1, NB_P1_PROCEED,
                   1'b0);
          coh_fwd_offered.delete(id);
        end
      end

      // Trackers that P4 creates, and whether a waiter of the line is behind
      if (u_dut.pipe_trk_alloc_valid_p4) begin
        nb_trk_plan_t plan;
        nb_trk_rec_t record;
        int id;
        plan = u_dut.pipe_trk_alloc_plan_p4;
        record = u_dut.pipe_trk_alloc_rec_p4;
        id = int'(u_dut.pipe_trk_alloc_id_p4);
        coh_note(plan.snoop_targets != '0 ? EV_BACK_INVAL : EV_VICTIM, record.line, id, -1,
                 NB_P1_PROCEED, 1'b0);
        foreach (coh_waiting[waiter]) begin
          if (coh_waiting[waiter] == record.line) begin
            coh_note(EV_INSERT_AHEAD, record.line, id, waiter, NB_P1_PROCEED, 1'b0);
            break;
          end
        end
        coh_last_alloc[record.line] = cycle;
      end

      // Snoop answers as the trackers see them, and memory writes handed over
      if (u_dut.ing_trk_snp_answer_valid) begin
        nb_snp_answer_t answer;
        answer = u_dut.ing_trk_snp_answer;
        coh_note(EV_SNOOP_ANSWER, '0, int'(answer.trk), int'(answer.core), NB_P1_PROCEED,
                 answer.dirty);
      end
      if (u_dut.trk_mem_wr_valid && u_dut.mem_trk_wr_ready) begin
        nb_mem_req_t request;
        request = u_dut.trk_mem_wr;
        coh_note(EV_MEM_WRITE, request.line, int'(request.trk), -1, NB_P1_PROCEED, 1'b0);
      end
    end
  end
`endif

  function automatic longint coh_total(coh_event_e kind);
    coh_require();
    return coh_count[kind];
  endfunction

  // First event of a kind on a line at or after a cycle, or -1
  function automatic int coh_find(coh_event_e kind, nb_line_addr_t line, longint after);
    coh_require();
    foreach (coh_log[i])
    if (coh_log[i].kind == kind && coh_log[i].line == line && coh_log[i].cycle >= after) return i;
    return -1;
  endfunction

  function automatic int coh_count_line(coh_event_e kind, nb_line_addr_t line, longint after);
    int count;
    coh_require();
    count = 0;
    foreach (coh_log[i])
    if (coh_log[i].kind == kind && coh_log[i].line == line && coh_log[i].cycle >= after) count++;
    return count;
  endfunction

  function automatic void coh_print_counts(string title);
    coh_require();
    $display("%s: back-invalidations %0d, dirty victims %0d, busy-way retries %0d, squashes %0d, links %0d, forwards offered %0d used %0d dropped %0d, insertions ahead of a waiter %0d, re-passes held %0d, re-passes racing an insertion %0d, memory B out of order %0d",
             title, coh_count[EV_BACK_INVAL], coh_count[EV_VICTIM], coh_count[EV_RETRY],
             coh_count[EV_SQUASH], coh_count[EV_LINK], coh_count[EV_FWD_OFFER],
             coh_count[EV_FWD_USED], coh_count[EV_FWD_DROPPED], coh_count[EV_INSERT_AHEAD],
             coh_count[EV_REPASS_HELD], coh_count[EV_REPASS_RACE], u_mem.b_out_of_order);
  endfunction

  // ---------------------------------------------------------------------------
  // L2 cluster calls
  // ---------------------------------------------------------------------------

  // Every task call into the L2 models is made from one place, a dispatcher
  // that runs each call in its own thread. Verilator copies the models'
  // sixteen-way dispatch into every call site, and with a call site per test
  // step the build runs out of memory. A reset ends every call in progress.
  typedef enum {
    CALL_LOAD,
    CALL_STORE,
    CALL_ATOMIC,
    CALL_EVICT,
    CALL_FLUSH_ALL,
    CALL_WAIT_IDLE,
    CALL_RANDOM
  } l2_call_kind_e;

  typedef struct {
    int            id;
    l2_call_kind_e kind;
    int            core;
    nb_addr_t      address;
    logic [63:0]   value;
    nb_amo_op_e    op;
    logic          dword;
    logic [63:0]   compare;
    int            count;
    int            lines;
    int            pct;
    int            stream;
  } l2_call_t;

  l2_call_t        l2_calls         [$];
  bit              l2_call_done     [int];
  logic     [63:0] l2_call_value    [int];
  logic            l2_call_flag     [int];
  int              l2_next_call = 0;
  event            l2_call_posted;
  event            l2_call_finished;

  function automatic void l2_finish(int id, logic [63:0] value, logic flag);
    l2_call_value[id] = value;
    l2_call_flag[id]  = flag;
    l2_call_done[id]  = 1'b1;
    ->l2_call_finished;
  endfunction

  // One fork branch per kind of call keeps each kind in its own C++ function,
  // which compiles much faster than one function holding all of them.
  task automatic l2_execute(input l2_call_t call);
    logic [63:0] value;
    logic flag;
    value = '0;
    flag  = 1'b0;
    case (call.kind)
      CALL_LOAD:
      fork
        begin
          u_l2.l2_load(call.core, call.address, value, flag);
          l2_finish(call.id, value, flag);
        end
      join_none
      CALL_STORE:
      fork
        begin
          u_l2.l2_store(call.core, call.address, call.value);
          l2_finish(call.id, value, flag);
        end
      join_none
      CALL_ATOMIC:
      fork
        begin
          u_l2.l2_atomic(call.core, call.address, call.op, call.dword, call.value, call.compare,
                         value, flag);
          l2_finish(call.id, value, flag);
        end
      join_none
      CALL_EVICT:
      fork
        begin
          u_l2.l2_evict(call.core, call.address);
          l2_finish(call.id, value, flag);
        end
      join_none
      CALL_FLUSH_ALL:
      fork
        begin
          u_l2.l2_flush_all();
          l2_finish(call.id, value, flag);
        end
      join_none
      CALL_WAIT_IDLE:
      fork
        begin
          u_l2.l2_wait_idle();
          l2_finish(call.id, value, flag);
        end
      join_none
      default:
      fork
        begin
          u_l2.l2_random_traffic(call.core, call.count, call.address, call.lines, call.pct,
                                 call.stream);
          l2_finish(call.id, value, flag);
        end
      join_none
    endcase
  endtask

  initial begin
    forever begin
      fork
        forever begin
          l2_call_t call;
          while (l2_calls.size() == 0) @(l2_call_posted);
          call = l2_calls.pop_front();
          l2_execute(call);
        end
        @(negedge rst_n);
      join_any
      disable fork;
      l2_calls.delete();
      l2_call_done.delete();
      l2_call_value.delete();
      l2_call_flag.delete();
      while (!rst_n) @(posedge clk);
    end
  end

  task automatic l2_call(input l2_call_t call, output logic [63:0] value, output logic flag);
    int id;
    id = l2_next_call++;
    call.id = id;
    l2_calls.push_back(call);
    ->l2_call_posted;
    while (!l2_call_done.exists(id)) @(l2_call_finished);
    value = l2_call_value[id];
    flag  = l2_call_flag[id];
    l2_call_done.delete(id);
    l2_call_value.delete(id);
    l2_call_flag.delete(id);
  endtask

  function automatic l2_call_t l2_new_call(l2_call_kind_e kind, int core, nb_addr_t address);
    l2_call_t call;
    call.id = 0;
    call.kind = kind;
    call.core = core;
    call.address = address;
    call.value = '0;
    call.op = NB_AMO_ADD;
    call.dword = 1'b1;
    call.compare = '0;
    call.count = 0;
    call.lines = 0;
    call.pct = 0;
    call.stream = 0;
    return call;
  endfunction

  task automatic l2_load(input int core, input nb_addr_t address, output logic [63:0] value,
                         output logic poison);
    l2_call(l2_new_call(CALL_LOAD, core, address), value, poison);
  endtask

  task automatic l2_store(input int core, input nb_addr_t address, input logic [63:0] value);
    l2_call_t call;
    logic [63:0] unused_value;
    logic unused_flag;
    call = l2_new_call(CALL_STORE, core, address);
    call.value = value;
    l2_call(call, unused_value, unused_flag);
  endtask

  task automatic l2_atomic(input int core, input nb_addr_t address, input nb_amo_op_e op,
                           input logic dword, input logic [63:0] operand,
                           input logic [63:0] compare, output logic [63:0] old_value,
                           output logic error);
    l2_call_t call;
    call = l2_new_call(CALL_ATOMIC, core, address);
    call.op = op;
    call.dword = dword;
    call.value = operand;
    call.compare = compare;
    l2_call(call, old_value, error);
  endtask

  task automatic l2_evict(input int core, input nb_addr_t address);
    logic [63:0] unused_value;
    logic unused_flag;
    l2_call(l2_new_call(CALL_EVICT, core, address), unused_value, unused_flag);
  endtask

  // The L2 models are about to drop every line, so SF inclusion is checked
  // while they still hold them
  task automatic l2_flush_all();
    logic [63:0] unused_value;
    logic unused_flag;
    sf_inclusion_point();
    l2_call(l2_new_call(CALL_FLUSH_ALL, 0, '0), unused_value, unused_flag);
  endtask

  task automatic l2_wait_idle();
    logic [63:0] unused_value;
    logic unused_flag;
    l2_call(l2_new_call(CALL_WAIT_IDLE, 0, '0), unused_value, unused_flag);
  endtask

  task automatic l2_random_traffic(input int core, input int operations, input nb_addr_t base,
                                   input int lines, input int store_pct, input int stream);
    l2_call_t call;
    logic [63:0] unused_value;
    logic unused_flag;
    call = l2_new_call(CALL_RANDOM, core, base);
    call.count = operations;
    call.lines = lines;
    call.pct = store_pct;
    call.stream = stream;
    l2_call(call, unused_value, unused_flag);
  endtask

  function automatic void l2_set_snoop_delay(input int core, input int low, input int high);
    u_l2.l2_set_snoop_delay(core, low, high);
  endfunction

  function automatic void l2_set_backpressure(input int snp_pct, input int rsp_pct,
                                              input int dat_pct);
    u_l2.l2_set_backpressure(snp_pct, rsp_pct, dat_pct);
  endfunction

  function automatic void l2_set_capacity(input int lines);
    u_l2.l2_set_capacity(lines);
  endfunction

  // The L2 scoreboard compares memory with its own record of every line the
  // cores touched. Its errors reach l2_errors().
  task automatic scoreboard_memory_check();
    u_l2.u_sb.sb_check_memory();
  endtask

  // Errors injected by a test poison data the scoreboard cannot foresee
  function automatic void scoreboard_allow_poison(input bit on);
    u_l2.u_sb.sb_set_poison_allowed(on);
  endfunction

  // The scoreboard decides from the LLC copy whether the poison will reach
  // memory: a dirty copy takes it there, a clean one is dropped by a flush
  function automatic void scoreboard_add_poison(input nb_addr_t address,
                                                input logic [NB_BEATS-1:0] beats);
    u_l2.u_sb.sb_add_poison(line_of(address), beats);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers for the tests
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Assert rst_n between clock edges and release it on a rising edge
  task automatic apply_reset(input int cycles);
    @(posedge clk);
    #(CLK_HALF / 2);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
  endtask

  // Line addresses by LLC set and by SF set. The region keeps tests apart.
  function automatic nb_addr_t llc_line(int set, int tag, int region = 1);
    nb_addr_t address;
    address = nb_addr_t'(region) << 36;
    address |= nb_addr_t'(tag) << (NB_LINE_OFFSET_W + LLC_SET_BITS);
    address |= nb_addr_t'(set % LLC_SETS) << NB_LINE_OFFSET_W;
    return address;
  endfunction

  function automatic nb_addr_t sf_line(int set, int tag, int region = 1);
    nb_addr_t address;
    address = nb_addr_t'(region) << 36;
    address |= nb_addr_t'(tag) << (NB_LINE_OFFSET_W + SF_SET_BITS);
    address |= nb_addr_t'(set % (2 * LLC_SETS)) << NB_LINE_OFFSET_W;
    return address;
  endfunction

  function automatic nb_line_addr_t line_of(nb_addr_t address);
    return address[NB_ADDR_W-1:NB_LINE_OFFSET_W];
  endfunction

  function automatic int llc_set_of(nb_addr_t address);
    return int'(address[NB_LINE_OFFSET_W+:NB_LLC_SET_W]) % LLC_SETS;
  endfunction

  function automatic bit sample_set(nb_addr_t address);
    return nb_is_sample_set(nb_llc_set_t'(llc_set_of(address)));
  endfunction

  // A value that names its writer and the write's number
  function automatic logic [63:0] store_value(int core, int number, nb_addr_t address);
    return {8'hA0 | 8'(core), 24'(number), address[31:0]};
  endfunction

  task automatic load_expect(input int core, input nb_addr_t address, input logic [63:0] expected,
                             input string what);
    logic [63:0] value;
    logic poison;
    l2_load(core, address, value, poison);
    if (value !== expected || poison)
      tb_fail($sformatf(
              "%s: core %0d read %h at %h (poison %0d), expected %h",
              what,
              core,
              value,
              address,
              poison,
              expected
              ));
  endtask

  // An eviction has taken effect once its WbAck is back
  task automatic evict_wait(input int core, input nb_addr_t address);
    longint start;
    int first;
    int waited;
    start = cycle;
    l2_evict(core, address);
    waited = 0;
    forever begin
      first = find_wb(core, line_of(address), start);
      if (first >= 0) begin
        int ack;
        ack = find_rsp(core, wb_log[first].msg.txn, longint'(wb_log[first].cycle));
        if (ack >= 0 && rsp_log[ack].msg.op == NB_RSP_WB_ACK) break;
      end
      @(posedge clk);
      waited++;
      if (waited > 5000)
        tb_fail($sformatf("no WbAck for core %0d's eviction of %h", core, address));
    end
  endtask

  task automatic wait_memory_idle();
    int waited;
    waited = 0;
    while (!u_mem.mem_idle()) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) tb_fail("memory never went idle");
    end
  endtask

  // Quiet means the L2s, memory and the I/O master have nothing outstanding
  // and no port has moved for a while. Memory alone going idle is not
  // enough, because the slice may hold a write back until an earlier B.
  task automatic wait_quiet();
    int waited;
    waited = 0;
    forever begin
      l2_wait_idle();
      if (u_mem.mem_idle() && u_io.io_idle() && cycle - last_progress >= 64) break;
      @(posedge clk);
      waited++;
      if (waited > 20000) tb_fail("the slice never went quiet");
    end
  endtask

  function automatic logic [63:0] memory_word(nb_addr_t address);
    return u_mem.mem_read_word(address);
  endfunction

  // Log searches. Each returns the index of the first match at or after a
  // cycle, or -1.
  function automatic int find_req(int core, nb_line_addr_t line, longint after);
    foreach (req_log[i])
    if (longint'(req_log[i].cycle) >= after && int'(req_log[i].msg.core) == core && line_of(
            req_log[i].msg.addr
        ) == line)
      return i;
    return -1;
  endfunction

  function automatic int find_dat(int core, logic [NB_TXN_W-1:0] txn, longint after);
    foreach (dat_log[i])
    if (longint'(dat_log[i].cycle) >= after && int'(dat_log[i].msg.core) == core &&
          dat_log[i].msg.txn == txn)
      return i;
    return -1;
  endfunction

  function automatic int find_rsp(int core, logic [NB_TXN_W-1:0] txn, longint after);
    foreach (rsp_log[i])
    if (longint'(rsp_log[i].cycle) >= after && int'(rsp_log[i].msg.core) == core &&
          rsp_log[i].msg.txn == txn)
      return i;
    return -1;
  endfunction

  function automatic int find_wb(int core, nb_line_addr_t line, longint after);
    foreach (wb_log[i])
    if (longint'(wb_log[i].cycle) >= after && int'(wb_log[i].msg.core) == core &&
          wb_log[i].msg.line == line)
      return i;
    return -1;
  endfunction

  function automatic int find_ack(int core, nb_trk_t trk, longint after);
    foreach (ack_log[i])
    if (longint'(ack_log[i].cycle) >= after && int'(ack_log[i].msg.core) == core &&
          ack_log[i].msg.trk == trk)
      return i;
    return -1;
  endfunction

  function automatic int count_snoops(int core, nb_line_addr_t line, longint after,
                                      longint end_cycle);
    int count;
    count = 0;
    foreach (snp_log[i])
    if (longint'(snp_log[i].cycle) >= after && longint'(snp_log[i].cycle) < end_cycle &&
          int'(snp_log[i].msg.core) == core && snp_log[i].msg.line == line)
      count++;
    return count;
  endfunction

  function automatic nb_core_mask_t snoop_targets(nb_line_addr_t line, longint after,
                                                  longint end_cycle);
    nb_core_mask_t targets;
    targets = '0;
    foreach (snp_log[i])
    if (longint'(snp_log[i].cycle) >= after && longint'(snp_log[i].cycle) < end_cycle &&
          snp_log[i].msg.line == line)
      targets[snp_log[i].msg.core] = 1'b1;
    return targets;
  endfunction

  function automatic int count_mem(bit write, nb_line_addr_t line, longint after);
    int count;
    count = 0;
    if (write) begin
      foreach (mem_aw_log[i])
      if (longint'(mem_aw_log[i].cycle) >= after && mem_aw_log[i].line == line) count++;
    end else begin
      foreach (mem_ar_log[i])
      if (longint'(mem_ar_log[i].cycle) >= after && mem_ar_log[i].line == line) count++;
    end
    return count;
  endfunction

  // The last request of a core to a line, its answer and the answer's kind
  typedef struct {
    int          req;
    int          dat;
    int          rsp;
    nb_req_msg_t msg;
  } exchange_t;

  function automatic exchange_t last_exchange(int core, nb_addr_t address, longint after);
    exchange_t exchange;
    exchange.req = -1;
    exchange.dat = -1;
    exchange.rsp = -1;
    for (int i = req_log.size() - 1; i >= 0; i--) begin
      if (longint'(req_log[i].cycle) >= after && int'(req_log[i].msg.core) == core && line_of(
              req_log[i].msg.addr
          ) == line_of(
              address
          )) begin
        exchange.req = i;
        exchange.msg = req_log[i].msg;
        break;
      end
    end
    if (exchange.req >= 0) begin
      exchange.dat = find_dat(core, exchange.msg.txn, longint'(req_log[exchange.req].cycle));
      exchange.rsp = find_rsp(core, exchange.msg.txn, longint'(req_log[exchange.req].cycle));
    end
    return exchange;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  localparam logic [NB_APB_ADDR_W-1:0] NB_ID = 12'h000;
  localparam logic [NB_APB_ADDR_W-1:0] NB_CONFIG0 = 12'h008;
  localparam logic [NB_APB_ADDR_W-1:0] NB_STATUS = 12'h010;
  localparam logic [NB_APB_ADDR_W-1:0] NB_IRQ_STATUS = 12'h014;
  localparam logic [NB_APB_ADDR_W-1:0] NB_IRQ_ENABLE = 12'h018;
  localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_DATA_UE = 12'h204;
  localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_TAG_UE = 12'h20C;
  localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_SF_UE = 12'h214;
  localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_AXI_READ = 12'h218;
  localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_CTRL = 12'h230;
  localparam logic [NB_APB_ADDR_W-1:0] NB_DAMAGE_STATUS = 12'h240;
  localparam logic [NB_APB_ADDR_W-1:0] NB_DAMAGE_CTRL = 12'h248;
  localparam logic [NB_APB_ADDR_W-1:0] NB_MAINT_CMD = 12'h400;
  localparam logic [NB_APB_ADDR_W-1:0] NB_MAINT_SETWAY = 12'h414;
  localparam logic [NB_APB_ADDR_W-1:0] NB_PART_BASE = 12'h500;

  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_FLUSH_BUSY = 1;
  localparam int STATUS_FLUSH_DONE = 2;
  localparam int STATUS_RECLAIM_BUSY = 3;
  localparam int STATUS_RECLAIM_DONE = 4;
  localparam int STATUS_MAINT_BUSY = 5;
  localparam int STATUS_MAINT_DONE = 6;
  localparam int STATUS_MAINT_REJECTED = 7;

  localparam int IRQ_DATA_UE = 0;
  localparam int IRQ_TAG_UE = 1;
  localparam int IRQ_SF_UE = 2;
  localparam int IRQ_AXI_READ = 3;
  localparam int IRQ_FLUSH_DONE = 9;

  localparam logic [2:0] MAINT_SETWAY_CLEAN_INVALIDATE = 3'd4;
  localparam logic [2:0] MAINT_FULL_FLUSH = 3'd5;

  task automatic reg_read(input logic [NB_APB_ADDR_W-1:0] address, output logic [31:0] value);
    logic slverr;
    u_apb.apb_read(address, value, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR reading register %h", address));
  endtask

  task automatic reg_write(input logic [NB_APB_ADDR_W-1:0] address, input logic [31:0] value);
    u_apb.apb_write(address, value);
  endtask

  task automatic wait_status(input int bit_index, input int limit, input string what);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      reg_read(NB_STATUS, status);
      polls++;
      if (polls > limit)
        tb_fail($sformatf("%s: NB_STATUS %h after %0d polls", what, status, polls));
      if (!status[bit_index]) wait_cycles(8);
    end while (!status[bit_index]);
  endtask

  // Full flush. Traffic must have stopped if the caller compares memory.
  task automatic full_flush();
    logic [31:0] status;
    logic [31:0] irq;
    reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_FLUSH_DONE);
    reg_write(NB_MAINT_CMD, 32'(MAINT_FULL_FLUSH));
    reg_read(NB_STATUS, status);
    if (status[STATUS_MAINT_REJECTED]) tb_fail("full flush rejected");
    if (!status[STATUS_FLUSH_BUSY] && !status[STATUS_FLUSH_DONE])
      tb_fail($sformatf("full flush not started: NB_STATUS %h after the command", status));
    wait_status(STATUS_FLUSH_DONE, 5000, "full flush");
    if (u_mem.mem_writes_outstanding() != 0)
      tb_fail(
          $sformatf(
          "FLUSH_DONE with %0d memory writes still waiting for B", u_mem.mem_writes_outstanding()));
    reg_read(NB_STATUS, status);
    if (status[STATUS_FLUSH_BUSY]) tb_fail("FLUSH_BUSY still set after FLUSH_DONE");
    reg_read(NB_IRQ_STATUS, irq);
    if (!irq[IRQ_FLUSH_DONE]) tb_fail("flush done without its interrupt status bit");
  endtask

  task automatic set_partition(input int part, input logic [15:0] mask, input logic [15:0] limit);
    reg_write(NB_PART_BASE + 12'(16 * part), {16'd0, mask});
    reg_write(NB_PART_BASE + 12'(16 * part + 4), {16'd0, limit});
  endtask

  task automatic wait_reclaim();
    logic [31:0] status;
    reg_read(NB_STATUS, status);
    if (status[STATUS_RECLAIM_BUSY]) wait_status(STATUS_RECLAIM_DONE, 20000, "reclaim walk");
  endtask

  // ---------------------------------------------------------------------------
  // Array backdoor
  // ---------------------------------------------------------------------------

  // The paths below exist only in the full RTL, so they are compiled in when
  // NB_SLICE_BACKDOOR is defined. Without it a test that needs them fails.
  localparam int unsigned LLC_WAY_BITS = NB_ENTRY_CHECK_W + NB_LLC_ENTRY_W;
  localparam int unsigned SF_WAY_BITS = NB_ENTRY_CHECK_W + NB_SF_ENTRY_W;
  localparam int unsigned LLC_ROW_BITS = NB_LLC_WAYS * LLC_WAY_BITS + 3;
  localparam int unsigned SF_ROW_BITS = NB_SF_WAYS * SF_WAY_BITS + 3;
  localparam int unsigned DATA_ROW_BITS = NB_DATA_W + NB_DATA_W / 8;

  typedef logic [LLC_ROW_BITS-1:0] llc_row_t;
  typedef logic [SF_ROW_BITS-1:0] sf_row_t;
  typedef logic [DATA_ROW_BITS-1:0] data_row_t;

`ifdef NB_SLICE_BACKDOOR
  localparam bit BACKDOOR = 1'b1;

  function automatic llc_row_t llc_row_read(int bank, int row);
    case (bank)
      0: return u_dut.u_tag_pipe.g_bank[0].u_llc_ram.bd_read(row);
      1: return u_dut.u_tag_pipe.g_bank[1].u_llc_ram.bd_read(row);
      2: return u_dut.u_tag_pipe.g_bank[2].u_llc_ram.bd_read(row);
      default: return u_dut.u_tag_pipe.g_bank[3].u_llc_ram.bd_read(row);
    endcase
  endfunction

  function automatic void llc_row_write(int bank, int row, llc_row_t value);
    case (bank)
      0: u_dut.u_tag_pipe.g_bank[0].u_llc_ram.bd_write(row, value);
      1: u_dut.u_tag_pipe.g_bank[1].u_llc_ram.bd_write(row, value);
      2: u_dut.u_tag_pipe.g_bank[2].u_llc_ram.bd_write(row, value);
      default: u_dut.u_tag_pipe.g_bank[3].u_llc_ram.bd_write(row, value);
    endcase
  endfunction

  function automatic sf_row_t sf_row_read(int bank, int row);
    case (bank)
      0: return u_dut.u_tag_pipe.g_bank[0].u_sf_ram.bd_read(row);
      1: return u_dut.u_tag_pipe.g_bank[1].u_sf_ram.bd_read(row);
      2: return u_dut.u_tag_pipe.g_bank[2].u_sf_ram.bd_read(row);
      default: return u_dut.u_tag_pipe.g_bank[3].u_sf_ram.bd_read(row);
    endcase
  endfunction

  function automatic void sf_row_write(int bank, int row, sf_row_t value);
    case (bank)
      0: u_dut.u_tag_pipe.g_bank[0].u_sf_ram.bd_write(row, value);
      1: u_dut.u_tag_pipe.g_bank[1].u_sf_ram.bd_write(row, value);
      2: u_dut.u_tag_pipe.g_bank[2].u_sf_ram.bd_write(row, value);
      default: u_dut.u_tag_pipe.g_bank[3].u_sf_ram.bd_write(row, value);
    endcase
  endfunction

  function automatic data_row_t data_row_read(int bank, int row);
    case (bank)
      0: return u_dut.u_data_array.g_bank[0].u_data_ram.bd_read(row);
      1: return u_dut.u_data_array.g_bank[1].u_data_ram.bd_read(row);
      2: return u_dut.u_data_array.g_bank[2].u_data_ram.bd_read(row);
      default: return u_dut.u_data_array.g_bank[3].u_data_ram.bd_read(row);
    endcase
  endfunction

  function automatic void data_row_write(int bank, int row, data_row_t value);
    case (bank)
      0: u_dut.u_data_array.g_bank[0].u_data_ram.bd_write(row, value);
      1: u_dut.u_data_array.g_bank[1].u_data_ram.bd_write(row, value);
      2: u_dut.u_data_array.g_bank[2].u_data_ram.bd_write(row, value);
      default: u_dut.u_data_array.g_bank[3].u_data_ram.bd_write(row, value);
    endcase
  endfunction
`else
  localparam bit BACKDOOR = 1'b0;

  function automatic llc_row_t llc_row_read(int bank, int row);
    tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
    return '0;
  endfunction

  function automatic void llc_row_write(int bank, int row, llc_row_t value);
    tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  endfunction

  function automatic sf_row_t sf_row_read(int bank, int row);
    tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
    return '0;
  endfunction

  function automatic void sf_row_write(int bank, int row, sf_row_t value);
    tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  endfunction

  function automatic data_row_t data_row_read(int bank, int row);
    tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
    return '0;
  endfunction

  function automatic void data_row_write(int bank, int row, data_row_t value);
    tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  endfunction
`endif

  // The LLC way that holds a line, or -1
  function automatic int llc_way_of(nb_addr_t address);
    llc_row_t row;
    row = llc_row_read(int'(address[7:6]), llc_set_of(address) >> 2);
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      nb_llc_entry_t entry;
      entry = nb_llc_entry_t'(row[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
      if (entry.valid && entry.tag == nb_llc_tag_of(line_of(address))) return way;
    end
    return -1;
  endfunction

  function automatic int sf_way_of(nb_addr_t address);
    sf_row_t row;
    int sf_set;
    sf_set = int'(address[NB_LINE_OFFSET_W+:NB_SF_SET_W]) % (2 * LLC_SETS);
    row = sf_row_read(int'(address[7:6]), sf_set >> 2);
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      nb_sf_entry_t entry;
      entry = nb_sf_entry_t'(row[way*SF_WAY_BITS+:NB_SF_ENTRY_W]);
      if (entry.valid && entry.tag == nb_sf_tag_of(line_of(address))) return way;
    end
    return -1;
  endfunction

  // Two flipped data bits give an even-weight syndrome, which no single-bit
  // column and not the poison pattern can match.
  task automatic inject_llc_tag_ue(input nb_addr_t address);
    llc_row_t row;
    int way;
    int bank;
    int row_index;
    way = llc_way_of(address);
    if (way < 0) tb_fail($sformatf("line %h not in the LLC for tag error injection", address));
    bank = int'(address[7:6]);
    row_index = llc_set_of(address) >> 2;
    row = llc_row_read(bank, row_index);
    row[way*LLC_WAY_BITS+0] ^= 1'b1;
    row[way*LLC_WAY_BITS+1] ^= 1'b1;
    llc_row_write(bank, row_index, row);
  endtask

  task automatic inject_sf_ue(input nb_addr_t address);
    sf_row_t row;
    int way;
    int bank;
    int row_index;
    way = sf_way_of(address);
    if (way < 0) tb_fail($sformatf("line %h has no SF entry for error injection", address));
    bank = int'(address[7:6]);
    row_index = (int'(address[NB_LINE_OFFSET_W+:NB_SF_SET_W]) % (2 * LLC_SETS)) >> 2;
    row = sf_row_read(bank, row_index);
    row[way*SF_WAY_BITS+0] ^= 1'b1;
    row[way*SF_WAY_BITS+1] ^= 1'b1;
    sf_row_write(bank, row_index, row);
  endtask

  task automatic inject_data_ue(input nb_addr_t address);
    data_row_t row;
    int way;
    int bank;
    int row_index;
    int word;
    way = llc_way_of(address);
    if (way < 0) tb_fail($sformatf("line %h not in the LLC for data error injection", address));
    bank = int'(address[7:6]);
    row_index = (((llc_set_of(address) >> 2) * NB_LLC_WAYS) + way) * 2 + int'(address[5]);
    word = int'(address[4:3]);
    row = data_row_read(bank, row_index);
    row[64*word+3] ^= 1'b1;
    row[64*word+17] ^= 1'b1;
    data_row_write(bank, row_index, row);
  endtask

  // ---------------------------------------------------------------------------
  // Random numbers for the tests
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] next_random(ref logic [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[31:0];
  endfunction

  function automatic int random_below(ref logic [63:0] state, input int limit);
    if (limit <= 1) return 0;
    return int'(next_random(state) % 32'(limit));
  endfunction

  function automatic logic [63:0] random_state(int stream);
    logic [63:0] state;
    state = {32'(seed) ^ 32'h6A09_E667, 32'(stream) * 32'h9E37_79B9 + 32'h1};
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Word-owner traffic
  // ---------------------------------------------------------------------------

  // Every 64-bit word of the region has one writing core, so its final value
  // is that core's last store whatever the coherence order. Core c writes
  // word c % 8 of the lines whose index has parity c / 8. Every value names
  // its writer and its number, so a read is checked without the design: the
  // value must be one the owner has written (or the base value) and must not
  // be older than what the same core read before.
  int            owner_sets       [$];
  int            owner_tags = 0;
  int            owner_region = 2;
  logic   [63:0] owner_base       [longint];
  int            owner_of         [longint];
  int            owner_floor      [longint];
  int            owner_count      [longint];
  int            owner_seen       [longint];
  longint        owner_loads = 0;
  longint        owner_stores = 0;

  int            owner_tag_step = 1;

  // A tag step of two keeps every line of an LLC set in one SF set
  function automatic nb_addr_t owner_line(int index);
    return llc_line(owner_sets[index%owner_sets.size()], (index / owner_sets.size()) * owner_tag_step,
                    owner_region);
  endfunction

  function automatic int owner_lines();
    return owner_sets.size() * owner_tags;
  endfunction

  function automatic void owner_setup(int sets[$], int tags, int region, int tag_step = 1);
    owner_sets     = sets;
    owner_tags     = tags;
    owner_region   = region;
    owner_tag_step = tag_step;
    owner_base.delete();
    owner_of.delete();
    owner_floor.delete();
    owner_count.delete();
    owner_seen.delete();
    for (int index = 0; index < owner_lines(); index++) begin
      for (int word = 0; word < 8; word++) begin
        nb_addr_t address;
        address = owner_line(index) + nb_addr_t'(8 * word);
        owner_base[longint'(address)] = memory_word(address);
        owner_of[longint'(address)] = word + 8 * (index % 2);
        owner_floor[longint'(address)] = 1;
        owner_count[longint'(address)] = 0;
      end
    end
  endfunction

  // After a reset: what memory holds is the new base, and every value not yet
  // in memory is lost for good.
  function automatic void owner_rebase();
    foreach (owner_base[key]) begin
      owner_base[key]  = memory_word(nb_addr_t'(key));
      owner_floor[key] = owner_count[key] + 1;
    end
    owner_seen.delete();
  endfunction

  function automatic longint seen_key(int core, nb_addr_t address);
    return longint'(address) * 16 + longint'(core);
  endfunction

  function automatic void owner_check(int core, nb_addr_t address, logic [63:0] value,
                                      logic poison);
    longint key;
    int order;
    int owner;
    int number;
    key   = longint'(address);
    owner = owner_of[key];
    if (poison) tb_fail($sformatf("core %0d read poison at %h", core, address));
    if (value == owner_base[key]) begin
      order = 0;
    end else begin
      number = int'(value[55:32]);
      if (value[63:56] != (8'hA0 | 8'(owner)) || value[31:0] != address[31:0])
        tb_fail(
            $sformatf(
            "core %0d read %h at %h, not a value its owner %0d wrote", core, value, address, owner
            ));
      if (number < owner_floor[key] || number > owner_count[key])
        tb_fail($sformatf(
                "core %0d read %h at %h: write %0d is lost or not yet made (valid %0d to %0d)",
                core,
                value,
                address,
                number,
                owner_floor[key],
                owner_count[key]
                ));
      order = number;
    end
    if (owner == core && order != (owner_count[key] >= owner_floor[key] ? owner_count[key] : 0))
      tb_fail($sformatf("core %0d read %h at %h, not its own last store", core, value, address));
    if (owner_seen.exists(seen_key(core, address)) && order < owner_seen[seen_key(core, address)])
      tb_fail($sformatf("core %0d read %h at %h after a newer value", core, value, address));
    owner_seen[seen_key(core, address)] = order;
  endfunction

  task automatic owner_traffic(input int core, input int operations, input int store_pct,
                               input int stream);
    logic [63:0] state;
    state = random_state(stream);
    for (int operation = 0; operation < operations; operation++) begin
      int index;
      int word;
      nb_addr_t address;
      index = random_below(state, owner_lines());
      if (random_below(state, 100) < store_pct) begin
        logic [63:0] value;
        if ((index % 2) != core / 8) index = (index + 1) % owner_lines();
        word = core % 8;
        address = owner_line(index) + nb_addr_t'(8 * word);
        owner_count[longint'(address)]++;
        value = store_value(core, owner_count[longint'(address)], address);
        l2_store(core, address, value);
        owner_stores++;
      end else begin
        logic [63:0] value;
        logic poison;
        word = random_below(state, 8);
        address = owner_line(index) + nb_addr_t'(8 * word);
        l2_load(core, address, value, poison);
        owner_check(core, address, value, poison);
        owner_loads++;
      end
    end
  endtask

  function automatic logic [63:0] owner_expected(nb_addr_t address);
    longint key;
    key = longint'(address);
    if (owner_count[key] >= owner_floor[key])
      return store_value(owner_of[key], owner_count[key], address);
    return owner_base[key];
  endfunction

  // After the traffic every word must read back as its last value, whichever
  // core reads it. Core c reads the lines whose index is c modulo 16.
  task automatic owner_final_reads();
    for (int core = 0; core < NB_CORES; core++) begin
      fork
        // The raw core's L2 model is idle, so its lines are read by core 0
        automatic int reader = raw_core_on && core == int'(raw_core) ? 0 : core;
        automatic int first = core;
        for (int index = first; index < owner_lines(); index += NB_CORES) begin
          for (int word = 0; word < 8; word++) begin
            nb_addr_t address;
            logic [63:0] value;
            logic poison;
            address = owner_line(index) + nb_addr_t'(8 * word);
            l2_load(reader, address, value, poison);
            if (value !== owner_expected(address) || poison)
              tb_fail($sformatf(
                      "final read by core %0d of %h returned %h (poison %0d), expected %h",
                      reader,
                      address,
                      value,
                      poison,
                      owner_expected(
                          address
                      )
                      ));
          end
        end
      join_none
    end
    wait fork;
  endtask

  // ---------------------------------------------------------------------------
  // Raw core
  // ---------------------------------------------------------------------------

  // The raw core keeps its own lines and answers every snoop by the L2 rules,
  // so the slice sees a well-behaved L2 apart from the messages a test makes
  // wrong on purpose. A line being evicted stays in its eviction buffer until
  // the WbAck.
  typedef logic [511:0] raw_line_data_t;

  nb_mesi_e       raw_state       [nb_line_addr_t];
  raw_line_data_t raw_data        [nb_line_addr_t];
  bit             raw_evicting    [nb_line_addr_t];
  nb_snp_msg_t    raw_snoops      [$];
  localparam int RAW_REQ_CREDITS = 2;
  int             raw_credits = RAW_REQ_CREDITS;
  int             raw_next_txn = 0;
  longint         raw_credit_cycles[$];
  longint         raw_snoops_answered = 0;
  // The next snoop answer with data flags its first flit as the last one
  bit             raw_flaw_snoop_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_state.delete();
      raw_data.delete();
      raw_evicting.delete();
      raw_snoops.delete();
      raw_credits = RAW_REQ_CREDITS;
    end else begin
      if (raw_req_taken) raw_credits--;
      if (slice_l2_credit_valid && raw_takes_credit) begin
        raw_credits++;
        raw_credit_cycles.push_back(cycle);
      end
      if (slice_l2_snp_valid && raw_takes_snp) raw_snoops.push_back(slice_l2_snp_msg);
    end
  end

  // One raw message at a time per channel, because the hold is one bit
  bit raw_channel_busy[CHANNELS];

  // A raw send returns after the falling edge that follows its last transfer,
  // because the monitors and logs of that edge update in the same time step
  // as the edge, in no fixed order with the test. The handshake is sampled
  // right at the edge, never through a clocking block, whose event can fire a
  // second time in the time step of the edge that ended the claim.
  task automatic raw_claim(input int channel);
    while (raw_channel_busy[channel]) @(posedge clk);
    raw_channel_busy[channel] = 1'b1;
    if (channel == CH_REQ) return;
    hold_channel(channel, 1'b1);
    do @(posedge clk); while (!channel_held[channel]);
  endtask

  function automatic void raw_release(input int channel);
    if (channel != CH_REQ) hold_channel(channel, 1'b0);
    raw_channel_busy[channel] = 1'b0;
  endfunction

  task automatic raw_settle(input int channel);
    @(negedge clk);
    raw_release(channel);
  endtask

  task automatic raw_send_req(input nb_req_msg_t msg, output longint accepted);
    raw_claim(CH_REQ);
    raw_req_msg   <= msg;
    raw_req_valid <= 1'b1;
    do @(posedge clk); while (rst_n && !raw_req_taken);
    accepted = cycle;
    raw_req_valid <= 1'b0;
    raw_settle(CH_REQ);
  endtask

  task automatic raw_send_wb(input nb_wb_msg_t flits[$], output longint accepted);
    raw_claim(CH_WB);
    foreach (flits[i]) begin
      raw_wb_msg   <= flits[i];
      raw_wb_valid <= 1'b1;
      do @(posedge clk); while (rst_n && !slice_l2_wb_ready);
      if (i == 0) accepted = cycle;
    end
    raw_wb_valid <= 1'b0;
    raw_settle(CH_WB);
  endtask

  task automatic raw_send_snprsp(input nb_snprsp_msg_t flits[$], output longint accepted);
    raw_claim(CH_SNPRSP);
    foreach (flits[i]) begin
      raw_snprsp_msg   <= flits[i];
      raw_snprsp_valid <= 1'b1;
      do @(posedge clk); while (rst_n && !slice_l2_snprsp_ready);
      if (i == 0) accepted = cycle;
    end
    raw_snprsp_valid <= 1'b0;
    raw_settle(CH_SNPRSP);
  endtask

  task automatic raw_send_ack(input nb_trk_t trk, output longint accepted);
    nb_ack_msg_t msg;
    msg.core = raw_core;
    msg.trk  = trk;
    raw_claim(CH_ACK);
    raw_ack_msg   <= msg;
    raw_ack_valid <= 1'b1;
    do @(posedge clk); while (rst_n && !slice_l2_ack_ready);
    accepted = cycle;
    raw_ack_valid <= 1'b0;
    raw_settle(CH_ACK);
  endtask

  function automatic nb_txn_t raw_txn();
    raw_next_txn = (raw_next_txn + 1) % (1 << NB_TXN_W);
    return nb_txn_t'(raw_next_txn);
  endfunction

  function automatic nb_req_msg_t raw_request(nb_req_op_e op, nb_addr_t address);
    nb_req_msg_t msg;
    msg = '0;
    msg.core = raw_core;
    msg.txn = raw_txn();
    msg.op = op;
    msg.addr = address;
    return msg;
  endfunction

  function automatic nb_wb_msg_t raw_flit(nb_wb_op_e op, nb_addr_t address, logic dirty,
                                          nb_class_e cls, logic [NB_DATA_W-1:0] data,
                                          logic last);
    nb_wb_msg_t flit;
    flit = '0;
    flit.core = raw_core;
    flit.op = op;
    flit.line = line_of(address);
    flit.dirty = dirty;
    flit.cls = cls;
    flit.data = data;
    flit.last = last;
    return flit;
  endfunction

  task automatic raw_wait_credit();
    int waited;
    waited = 0;
    while (raw_credits <= 0) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) tb_fail("raw core: no REQ credit came back");
    end
  endtask

  // The first RSP for the raw core's txn at or after a cycle
  task automatic raw_wait_rsp(input nb_txn_t txn, input longint after, output int index);
    int waited;
    waited = 0;
    forever begin
      index = find_rsp(int'(raw_core), txn, after);
      if (index >= 0) break;
      @(posedge clk);
      waited++;
      if (waited > 5000) tb_fail($sformatf("raw core: no RSP for txn %0d", txn));
    end
  endtask

  // A line read by the raw core, with its CompAck
  task automatic raw_read(input nb_req_op_e op, input nb_addr_t address,
                          output raw_line_data_t data, output logic [1:0] poison,
                          output nb_mesi_e state);
    nb_req_msg_t msg;
    longint accepted;
    int first;
    int waited;
    longint unused_cycle;
    raw_wait_credit();
    msg = raw_request(op, {address[NB_ADDR_W-1:NB_LINE_OFFSET_W], 6'd0});
    raw_send_req(msg, accepted);
    waited = 0;
    forever begin
      first = find_dat(int'(raw_core), msg.txn, accepted);
      if (first >= 0 && first + 1 < dat_log.size()) break;
      @(posedge clk);
      waited++;
      if (waited > 5000) tb_fail($sformatf("raw core: no DAT for its read of %h", address));
    end
    if (dat_log[first+1].msg.core != raw_core || dat_log[first+1].msg.txn != msg.txn ||
        !dat_log[first+1].msg.last)
      tb_fail("raw core: the DAT line of its read is not two consecutive flits");
    data = {dat_log[first+1].msg.data, dat_log[first].msg.data};
    poison = {dat_log[first+1].msg.poison, dat_log[first].msg.poison};
    state = dat_log[first].msg.state;
    raw_state[line_of(address)] = state;
    raw_data[line_of(address)] = data;
    raw_send_ack(dat_log[first].msg.trk, unused_cycle);
  endtask

  // An eviction from the raw core, waited for its WbAck. The flits are given
  // by the caller, so a test can make them wrong.
  task automatic raw_evict(input nb_wb_msg_t flits[$], output int ack);
    longint accepted;
    nb_txn_t txn;
    txn = raw_txn();
    foreach (flits[i]) flits[i].txn = txn;
    raw_evicting[flits[0].line] = 1'b1;
    raw_send_wb(flits, accepted);
    raw_wait_rsp(txn, accepted, ack);
    raw_evicting.delete(flits[0].line);
  endtask

  // Snoop answers by the L2 rules, in arrival order
  initial begin
    forever begin
      nb_snp_msg_t snoop;
      nb_snprsp_msg_t flits[$];
      nb_snprsp_msg_t flit;
      nb_mesi_e state;
      bit data;
      longint unused_cycle;
      while (raw_snoops.size() == 0) @(posedge clk);
      snoop = raw_snoops.pop_front();
      state = raw_state.exists(snoop.line) ? raw_state[snoop.line] : NB_MESI_I;
      data = state == NB_MESI_E || state == NB_MESI_M;
      flit = '0;
      flit.core = raw_core;
      flit.trk = snoop.trk;
      flit.has_data = data;
      flit.dirty = state == NB_MESI_M;
      flit.final_shared = snoop.op == NB_SNP_SHARED && state != NB_MESI_I &&
          !raw_evicting.exists(snoop.line);
      flits.delete();
      if (data) begin
        flit.data = raw_data[snoop.line][255:0];
        flit.last = raw_flaw_snoop_last;
        flits.push_back(flit);
        flit.data = raw_data[snoop.line][511:256];
        flit.last = 1'b1;
        flits.push_back(flit);
        raw_flaw_snoop_last = 1'b0;
      end else begin
        flit.last = 1'b1;
        flits.push_back(flit);
      end
      if (flit.final_shared) raw_state[snoop.line] = NB_MESI_S;
      else raw_state.delete(snoop.line);
      raw_send_snprsp(flits, unused_cycle);
      raw_snoops_answered++;
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Each test runs in its own process, which keeps every generated coroutine
  // small enough for the C++ compiler to handle quickly. A test file declares
  // its task and registers it with NB_TOP_TEST.
  bit test_started = 1'b0;
  bit test_finished = 1'b0;
  string test_names[$];

`define NB_TOP_TEST(name) \
  initial test_names.push_back(`"name`"); \
  initial begin \
    wait (test_started); \
    if (test_name == `"name`") begin \
      name(); \
      test_finished = 1'b1; \
    end \
  end

  `include "tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose = $test$plusargs("verbose");
    u_mem.mem_seed(seed);
    u_io.io_seed(seed + 1);
    if ($test$plusargs("mem_zero_fill")) u_mem.mem_set_zero_fill(1'b1);
    if ($test$plusargs("mem_aw_waits_w")) u_mem.mem_set_aw_waits_w(1'b1);
    $display("test %s seed %0d LLC_SETS %0d", test_name, seed, LLC_SETS);

    // Power-on reset, asserted before the first clock edge with a falling edge
    // so that every asynchronous reset acts at once
    #(CLK_HALF / 3);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (!(test_name inside {test_names})) tb_fail($sformatf("unknown test '%s'", test_name));
    test_started = 1'b1;
    wait (test_finished);

    // SF inclusion, while the L2s still hold their lines
    if (!test_failed && !$test$plusargs("no_sf_inclusion")) sf_inclusion_check();

    // Every test ends with a full flush through the registers, after which
    // memory alone must hold the scoreboard's value of every line
    if (!test_failed && !$test$plusargs("no_final_flush")) final_flush_compare();

    // Everything outstanding must drain cleanly
    wait_cycles(50);
    if (!u_mem.mem_idle()) tb_fail("memory transfers still outstanding at the end");
    if ($test$plusargs("mem_aw_waits_w")) begin
      $display("memory AWs taken after their first W beat: %0d", u_mem.aw_after_w);
      if (u_mem.aw_after_w == 0) tb_fail("+mem_aw_waits_w: no AW was taken after its W beat");
    end
    if (!u_io.io_idle()) tb_fail("I/O transfers still outstanding at the end");
    if (u_l2.l2_errors() != 0)
      tb_fail($sformatf("L2 cluster reports %0d errors", u_l2.l2_errors()));
    $display("acceptance: %s", u_accept_chk.summary());
    if (!test_failed) begin
      $display("cycles %0d", cycle);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
