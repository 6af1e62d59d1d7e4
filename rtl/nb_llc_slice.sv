// One slice of the shared last-level cache

module nb_llc_slice
  import nb_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input  logic clk,
  input  logic rst_n,

  // REQ
  input  logic           l2_slice_req_valid,
  output logic           slice_l2_req_ready,
  input  nb_req_msg_t    l2_slice_req_msg,

  // WB
  input  logic           l2_slice_wb_valid,
  output logic           slice_l2_wb_ready,
  input  nb_wb_msg_t     l2_slice_wb_msg,

  // SNPRSP
  input  logic           l2_slice_snprsp_valid,
  output logic           slice_l2_snprsp_ready,
  input  nb_snprsp_msg_t l2_slice_snprsp_msg,

  // ACK
  input  logic           l2_slice_ack_valid,
  output logic           slice_l2_ack_ready,
  input  nb_ack_msg_t    l2_slice_ack_msg,

  // SNP
  output logic           slice_l2_snp_valid,
  input  logic           l2_slice_snp_ready,
  output nb_snp_msg_t    slice_l2_snp_msg,

  // RSP
  output logic           slice_l2_rsp_valid,
  input  logic           l2_slice_rsp_ready,
  output nb_rsp_msg_t    slice_l2_rsp_msg,

  // DAT
  output logic           slice_l2_dat_valid,
  input  logic           l2_slice_dat_ready,
  output nb_dat_msg_t    slice_l2_dat_msg,

  // REQ credit return
  output logic           slice_l2_credit_valid,
  output nb_core_t       slice_l2_credit_core,

  // Verdict sideband
  output logic                    slice_l2_verdict_valid,
  output logic [NB_VERDICT_W-1:0] slice_l2_verdict,

  // AXI4 master to memory
  output logic                   slice_mem_awvalid,
  input  logic                   mem_slice_awready,
  output logic [NB_MEM_ID_W-1:0] slice_mem_awid,
  output nb_addr_t               slice_mem_awaddr,
  output logic [7:0]             slice_mem_awlen,
  output logic [2:0]             slice_mem_awsize,
  output logic [1:0]             slice_mem_awburst,
  output logic [3:0]             slice_mem_awcache,
  output logic [2:0]             slice_mem_awprot,
  output logic                   slice_mem_wvalid,
  input  logic                   mem_slice_wready,
  output nb_data_t               slice_mem_wdata,
  output logic [NB_STRB_W-1:0]   slice_mem_wstrb,
  output logic                   slice_mem_wlast,
  output logic                   slice_mem_wuser,
  input  logic                   mem_slice_bvalid,
  output logic                   slice_mem_bready,
  input  logic [NB_MEM_ID_W-1:0] mem_slice_bid,
  input  logic [1:0]             mem_slice_bresp,
  output logic                   slice_mem_arvalid,
  input  logic                   mem_slice_arready,
  output logic [NB_MEM_ID_W-1:0] slice_mem_arid,
  output nb_addr_t               slice_mem_araddr,
  output logic [7:0]             slice_mem_arlen,
  output logic [2:0]             slice_mem_arsize,
  output logic [1:0]             slice_mem_arburst,
  output logic [3:0]             slice_mem_arcache,
  output logic [2:0]             slice_mem_arprot,
  input  logic                   mem_slice_rvalid,
  output logic                   slice_mem_rready,
  input  logic [NB_MEM_ID_W-1:0] mem_slice_rid,
  input  nb_data_t               mem_slice_rdata,
  input  logic [1:0]             mem_slice_rresp,
  input  logic                   mem_slice_rlast,
  input  logic                   mem_slice_ruser,

  // AXI4 slave for I/O
  input  logic                      io_slice_awvalid,
  output logic                      slice_io_awready,
  input  logic [NB_IO_ID_W-1:0]     io_slice_awid,
  input  nb_addr_t                  io_slice_awaddr,
  input  logic [7:0]                io_slice_awlen,
  input  logic [2:0]                io_slice_awsize,
  input  logic [1:0]                io_slice_awburst,
  input  logic [NB_IO_AWUSER_W-1:0] io_slice_awuser,
  input  logic                      io_slice_wvalid,
  output logic                      slice_io_wready,
  input  nb_data_t                  io_slice_wdata,
  input  logic [NB_STRB_W-1:0]      io_slice_wstrb,
  input  logic                      io_slice_wlast,
  output logic                      slice_io_bvalid,
  input  logic                      io_slice_bready,
  output logic [NB_IO_ID_W-1:0]     slice_io_bid,
  output logic [1:0]                slice_io_bresp,
  input  logic                      io_slice_arvalid,
  output logic                      slice_io_arready,
  input  logic [NB_IO_ID_W-1:0]     io_slice_arid,
  input  nb_addr_t                  io_slice_araddr,
  input  logic [7:0]                io_slice_arlen,
  input  logic [2:0]                io_slice_arsize,
  input  logic [1:0]                io_slice_arburst,
  output logic                      slice_io_rvalid,
  input  logic                      io_slice_rready,
  output logic [NB_IO_ID_W-1:0]     slice_io_rid,
  output nb_data_t                  slice_io_rdata,
  output logic [1:0]                slice_io_rresp,
  output logic                      slice_io_rlast,
  output logic                      slice_io_ruser,

  // APB
  input  logic                     apb_slice_psel,
  input  logic                     apb_slice_penable,
  input  logic                     apb_slice_pwrite,
  input  logic [NB_APB_ADDR_W-1:0] apb_slice_paddr,
  input  logic [31:0]              apb_slice_pwdata,
  input  logic [3:0]               apb_slice_pstrb,
  output logic [31:0]              slice_apb_prdata,
  output logic                     slice_apb_pready,
  output logic                     slice_apb_pslverr,

  output logic slice_irq
);

endmodule
