// AXI4 master toward the memory controller
//
// Reads and writes run in two halves that share only the write-pending-table
// lookup, through which a read or a write waits for the B of every older write
// to its line. Both halves issue one address and move one data beat per cycle.
// Every failed R beat and every failed B becomes an error event on the
// register block's read or write line.

module nb_mem_port
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trackers
    input  logic        trk_mem_rd_valid,
    output logic        mem_trk_rd_ready,
    input  nb_mem_req_t trk_mem_rd,
    output logic        mem_trk_rd_done_valid,
    output nb_trk_t     mem_trk_rd_done_id,
    output logic        mem_trk_rd_done_err,
    input  logic        trk_mem_wr_valid,
    output logic        mem_trk_wr_ready,
    input  nb_mem_req_t trk_mem_wr,
    output logic        mem_trk_wr_done_valid,
    output nb_trk_t     mem_trk_wr_done_id,

    // Line buffer
    output logic         mem_lb_wr_valid,
    input  logic         lb_mem_wr_ready,
    output nb_lb_wr_t    mem_lb_wr,
    output logic         mem_lb_rd_valid,
    input  logic         lb_mem_rd_ready,
    output nb_lb_rd_t    mem_lb_rd,
    input  logic         lb_mem_rdata_valid,
    input  nb_lb_rdata_t lb_mem_rdata,

    // Registers
    input  logic        [5:0] reg_mem_rd_cap,
    input  logic        [5:0] reg_mem_wr_cap,
    output logic              mem_reg_err_valid[NB_MEM_ERR_SOURCES],
    output nb_err_evt_t       mem_reg_err      [NB_MEM_ERR_SOURCES],

    // Maintenance drain
    output logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid,

    // AXI4 master
    output logic                       slice_mem_awvalid,
    input  logic                       mem_slice_awready,
    output logic     [NB_MEM_ID_W-1:0] slice_mem_awid,
    output nb_addr_t                   slice_mem_awaddr,
    output logic     [            7:0] slice_mem_awlen,
    output logic     [            2:0] slice_mem_awsize,
    output logic     [            1:0] slice_mem_awburst,
    output logic     [            3:0] slice_mem_awcache,
    output logic     [            2:0] slice_mem_awprot,
    output logic                       slice_mem_wvalid,
    input  logic                       mem_slice_wready,
    output nb_data_t                   slice_mem_wdata,
    output logic     [  NB_STRB_W-1:0] slice_mem_wstrb,
    output logic                       slice_mem_wlast,
    output logic                       slice_mem_wuser,
    input  logic                       mem_slice_bvalid,
    output logic                       slice_mem_bready,
    input  logic     [NB_MEM_ID_W-1:0] mem_slice_bid,
    input  logic     [            1:0] mem_slice_bresp,
    output logic                       slice_mem_arvalid,
    input  logic                       mem_slice_arready,
    output logic     [NB_MEM_ID_W-1:0] slice_mem_arid,
    output nb_addr_t                   slice_mem_araddr,
    output logic     [            7:0] slice_mem_arlen,
    output logic     [            2:0] slice_mem_arsize,
    output logic     [            1:0] slice_mem_arburst,
    output logic     [            3:0] slice_mem_arcache,
    output logic     [            2:0] slice_mem_arprot,
    input  logic                       mem_slice_rvalid,
    output logic                       slice_mem_rready,
    input  logic     [NB_MEM_ID_W-1:0] mem_slice_rid,
    input  nb_data_t                   mem_slice_rdata,
    input  logic     [            1:0] mem_slice_rresp,
    input  logic                       mem_slice_rlast,
    input  logic                       mem_slice_ruser
);

  localparam logic [7:0] LineBurstLen = 8'd1;
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [2:0] ProtData = 3'b000;
  localparam logic [5:0] CapLimit = 6'(NB_WPT_ENTRIES);
  localparam int unsigned ReadSource = 0;
  localparam int unsigned WriteSource = 1;

  logic          [NB_MEM_ID_W-1:0] rd_cap;
  logic          [NB_MEM_ID_W-1:0] wr_cap;

  logic                            rd_wr_look_valid;
  nb_line_addr_t                   rd_wr_look_line;
  logic                            wr_rd_dep_hit;
  logic          [NB_MEM_ID_W-1:0] wr_rd_dep_idx;
  logic                            wr_rd_free_valid;
  logic          [NB_MEM_ID_W-1:0] wr_rd_free_idx;

  logic                            rd_err_valid;
  nb_line_addr_t                   rd_err_line;
  logic                            wr_err_valid;
  nb_line_addr_t                   wr_err_line;

  // Fixed burst attributes
  assign slice_mem_awlen = LineBurstLen;
  assign slice_mem_awsize = BeatSize;
  assign slice_mem_awburst = BurstIncr;
  assign slice_mem_awcache = CacheModifiable;
  assign slice_mem_awprot = ProtData;
  assign slice_mem_arlen = LineBurstLen;
  assign slice_mem_arsize = BeatSize;
  assign slice_mem_arburst = BurstIncr;
  assign slice_mem_arcache = CacheModifiable;
  assign slice_mem_arprot = ProtData;
  assign slice_mem_wstrb = '1;

  // Caps: zero or anything above the table size means the table size
  assign rd_cap = (reg_mem_rd_cap == '0 || reg_mem_rd_cap > CapLimit) ? CapLimit : reg_mem_rd_cap;
  assign wr_cap = (reg_mem_wr_cap == '0 || reg_mem_wr_cap > CapLimit) ? CapLimit : reg_mem_wr_cap;

  nb_mem_rd u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_mem_rd_valid     (trk_mem_rd_valid),
      .mem_trk_rd_ready     (mem_trk_rd_ready),
      .trk_mem_rd           (trk_mem_rd),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_id   (mem_trk_rd_done_id),
      .mem_trk_rd_done_err  (mem_trk_rd_done_err),
      .mem_lb_wr_valid      (mem_lb_wr_valid),
      .lb_mem_wr_ready      (lb_mem_wr_ready),
      .mem_lb_wr            (mem_lb_wr),
      .slice_mem_arvalid    (slice_mem_arvalid),
      .mem_slice_arready    (mem_slice_arready),
      .slice_mem_arid       (slice_mem_arid),
      .slice_mem_araddr     (slice_mem_araddr),
      .mem_slice_rvalid     (mem_slice_rvalid),
      .slice_mem_rready     (slice_mem_rready),
      .mem_slice_rid        (mem_slice_rid),
      .mem_slice_rdata      (mem_slice_rdata),
      .mem_slice_rresp      (mem_slice_rresp),
      .mem_slice_ruser      (mem_slice_ruser),
      .rd_cap               (rd_cap),
      .rd_wr_look_valid     (rd_wr_look_valid),
      .rd_wr_look_line      (rd_wr_look_line),
      .wr_rd_dep_hit        (wr_rd_dep_hit),
      .wr_rd_dep_idx        (wr_rd_dep_idx),
      .wr_rd_free_valid     (wr_rd_free_valid),
      .wr_rd_free_idx       (wr_rd_free_idx),
      .rd_err_valid         (rd_err_valid),
      .rd_err_line          (rd_err_line)
  );

  nb_mem_wr u_wr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_mem_wr_valid     (trk_mem_wr_valid),
      .mem_trk_wr_ready     (mem_trk_wr_ready),
      .trk_mem_wr           (trk_mem_wr),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_id   (mem_trk_wr_done_id),
      .mem_lb_rd_valid      (mem_lb_rd_valid),
      .lb_mem_rd_ready      (lb_mem_rd_ready),
      .mem_lb_rd            (mem_lb_rd),
      .lb_mem_rdata_valid   (lb_mem_rdata_valid),
      .lb_mem_rdata         (lb_mem_rdata),
      .slice_mem_awvalid    (slice_mem_awvalid),
      .mem_slice_awready    (mem_slice_awready),
      .slice_mem_awid       (slice_mem_awid),
      .slice_mem_awaddr     (slice_mem_awaddr),
      .slice_mem_wvalid     (slice_mem_wvalid),
      .mem_slice_wready     (mem_slice_wready),
      .slice_mem_wdata      (slice_mem_wdata),
      .slice_mem_wlast      (slice_mem_wlast),
      .slice_mem_wuser      (slice_mem_wuser),
      .mem_slice_bvalid     (mem_slice_bvalid),
      .slice_mem_bready     (slice_mem_bready),
      .mem_slice_bid        (mem_slice_bid),
      .mem_slice_bresp      (mem_slice_bresp),
      .wr_cap               (wr_cap),
      .rd_wr_look_valid     (rd_wr_look_valid),
      .rd_wr_look_line      (rd_wr_look_line),
      .wr_rd_dep_hit        (wr_rd_dep_hit),
      .wr_rd_dep_idx        (wr_rd_dep_idx),
      .wr_rd_free_valid     (wr_rd_free_valid),
      .wr_rd_free_idx       (wr_rd_free_idx),
      .wr_err_valid         (wr_err_valid),
      .wr_err_line          (wr_err_line),
      .mem_maint_wpt_valid  (mem_maint_wpt_valid)
  );

  // Error events
  assign mem_reg_err_valid[ReadSource] = rd_err_valid;
  assign mem_reg_err[ReadSource] = '{
          kind: NB_ERR_AXI_READ,
          addr_valid: 1'b1,
          line: rd_err_line,
          bank: '0,
          row: '0,
          way: '0
      };

  assign mem_reg_err_valid[WriteSource] = wr_err_valid;
  assign mem_reg_err[WriteSource] = '{
          kind: NB_ERR_AXI_WRITE,
          addr_valid: 1'b1,
          line: wr_err_line,
          bank: '0,
          row: '0,
          way: '0
      };

endmodule
