// AXI4 slave for coherent I/O reads and writes

module nb_io_port
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       pipe_all_init_done,
    input logic [5:0] reg_io_cap,

    // AW
    input  logic                          io_slice_awvalid,
    output logic                          slice_io_awready,
    input  logic     [    NB_IO_ID_W-1:0] io_slice_awid,
    input  nb_addr_t                      io_slice_awaddr,
    input  logic     [               7:0] io_slice_awlen,
    input  logic     [               2:0] io_slice_awsize,
    input  logic     [               1:0] io_slice_awburst,
    input  logic     [NB_IO_AWUSER_W-1:0] io_slice_awuser,

    // W
    input  logic                     io_slice_wvalid,
    output logic                     slice_io_wready,
    input  nb_data_t                 io_slice_wdata,
    input  logic     [NB_STRB_W-1:0] io_slice_wstrb,
    input  logic                     io_slice_wlast,

    // B
    output logic                  slice_io_bvalid,
    input  logic                  io_slice_bready,
    output logic [NB_IO_ID_W-1:0] slice_io_bid,
    output logic [           1:0] slice_io_bresp,

    // AR
    input  logic                      io_slice_arvalid,
    output logic                      slice_io_arready,
    input  logic     [NB_IO_ID_W-1:0] io_slice_arid,
    input  nb_addr_t                  io_slice_araddr,
    input  logic     [           7:0] io_slice_arlen,
    input  logic     [           2:0] io_slice_arsize,
    input  logic     [           1:0] io_slice_arburst,

    // R
    output logic                      slice_io_rvalid,
    input  logic                      io_slice_rready,
    output logic     [NB_IO_ID_W-1:0] slice_io_rid,
    output nb_data_t                  slice_io_rdata,
    output logic     [           1:0] slice_io_rresp,
    output logic                      slice_io_rlast,
    output logic                      slice_io_ruser,

    // Arbiter and pipe
    output logic          io_arb_valid,
    output nb_io_op_t     io_arb_op,
    input  logic          arb_io_issue_p0,
    input  nb_trk_t       arb_io_mshr_p0,
    input  logic          pipe_all_p1_valid,
    input  nb_p1_result_t pipe_all_p1_result,
    input  logic          pipe_trk_upd_valid_p4,
    input  nb_trk_t       pipe_trk_upd_id_p4,
    input  nb_trk_plan_t  pipe_trk_upd_plan_p4,
    input  nb_line_addr_t pipe_io_line_p4,

    // Trackers
    input  nb_io_mshr_vec_t trk_io_ready,
    input  nb_io_mshr_vec_t trk_io_poison,
    output nb_io_mshr_vec_t io_trk_done,
    input  nb_io_mshr_vec_t trk_io_retire,

    // Line buffer reads
    output logic         io_lb_rd_valid,
    input  logic         lb_io_rd_ready,
    output nb_lb_rd_t    io_lb_rd,
    input  logic         lb_io_rdata_valid,
    input  nb_lb_rdata_t lb_io_rdata,

    // Written bytes for the modify step
    input  logic         mod_io_rd_valid,
    input  nb_io_slot_t  mod_io_rd_slot,
    output nb_io_wline_t io_mod_rd_line,

    // Errors, one line per source
    output logic        io_reg_err_valid[NB_IO_ERR_SOURCES],
    output nb_err_evt_t io_reg_err      [NB_IO_ERR_SOURCES]
);

  localparam int unsigned LineW = $bits(nb_io_wline_t);

  // Slots
  logic                              slot_wr_avail;
  nb_io_slot_t                       slot_wr_id;
  logic                              wr_slot_take;
  logic          [NB_IO_BURST_W-1:0] wr_slot_burst;
  logic                              slot_rd_avail;
  nb_io_slot_t                       slot_rd_id;
  logic                              rd_slot_take;
  logic                              slot_wr_release_valid;
  logic          [NB_IO_BURST_W-1:0] slot_wr_release_burst;

  // Line operations
  logic                              wr_issue_valid;
  nb_io_op_t                         wr_issue_op;
  logic                              issue_wr_take;
  logic                              wr_effect_valid;
  logic                              wr_effect_wait;
  nb_trk_t                           wr_effect_mshr;
  logic                              rd_issue_valid;
  nb_io_op_t                         rd_issue_op;
  logic                              rd_issue_follows;
  logic                              issue_rd_take;
  logic                              issue_bind_valid;
  nb_io_slot_t                       issue_bind_slot;
  nb_trk_t                           issue_bind_mshr;
  logic                              issue_rd_bound;

  // Staging and errors
  logic                              wr_stage_valid;
  nb_io_slot_t                       wr_stage_slot;
  nb_io_wline_t                      wr_stage_line;
  logic                              wr_err_valid;
  nb_line_addr_t                     wr_err_line;
  logic                              rd_err_valid;
  nb_line_addr_t                     rd_err_line;
  logic                              amo_err_valid;
  nb_line_addr_t                     amo_err_line;

  nb_io_wr u_wr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_all_init_done   (pipe_all_init_done),
      .io_slice_awvalid     (io_slice_awvalid),
      .slice_io_awready     (slice_io_awready),
      .io_slice_awid        (io_slice_awid),
      .io_slice_awaddr      (io_slice_awaddr),
      .io_slice_awlen       (io_slice_awlen),
      .io_slice_awsize      (io_slice_awsize),
      .io_slice_awburst     (io_slice_awburst),
      .io_slice_awuser      (io_slice_awuser),
      .io_slice_wvalid      (io_slice_wvalid),
      .slice_io_wready      (slice_io_wready),
      .io_slice_wdata       (io_slice_wdata),
      .io_slice_wstrb       (io_slice_wstrb),
      .slice_io_bvalid      (slice_io_bvalid),
      .io_slice_bready      (io_slice_bready),
      .slice_io_bid         (slice_io_bid),
      .slice_io_bresp       (slice_io_bresp),
      .slot_wr_avail        (slot_wr_avail),
      .slot_wr_id           (slot_wr_id),
      .wr_slot_take         (wr_slot_take),
      .wr_slot_burst        (wr_slot_burst),
      .slot_wr_release_valid(slot_wr_release_valid),
      .slot_wr_release_burst(slot_wr_release_burst),
      .wr_stage_valid       (wr_stage_valid),
      .wr_stage_slot        (wr_stage_slot),
      .wr_stage_line        (wr_stage_line),
      .wr_issue_valid       (wr_issue_valid),
      .wr_issue_op          (wr_issue_op),
      .issue_wr_take        (issue_wr_take),
      .wr_effect_valid      (wr_effect_valid),
      .wr_effect_wait       (wr_effect_wait),
      .wr_effect_mshr       (wr_effect_mshr),
      .pipe_trk_upd_valid_p4 (pipe_trk_upd_valid_p4),
      .pipe_trk_upd_id_p4    (pipe_trk_upd_id_p4),
      .pipe_trk_upd_repass_p4(pipe_trk_upd_plan_p4.repass),
      .trk_io_retire        (trk_io_retire),
      .wr_err_valid         (wr_err_valid),
      .wr_err_line          (wr_err_line)
  );

  nb_io_rd u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .pipe_all_init_done(pipe_all_init_done),
      .io_slice_arvalid  (io_slice_arvalid),
      .slice_io_arready  (slice_io_arready),
      .io_slice_arid     (io_slice_arid),
      .io_slice_araddr   (io_slice_araddr),
      .io_slice_arlen    (io_slice_arlen),
      .io_slice_arsize   (io_slice_arsize),
      .io_slice_arburst  (io_slice_arburst),
      .slice_io_rvalid   (slice_io_rvalid),
      .io_slice_rready   (io_slice_rready),
      .slice_io_rid      (slice_io_rid),
      .slice_io_rdata    (slice_io_rdata),
      .slice_io_rresp    (slice_io_rresp),
      .slice_io_rlast    (slice_io_rlast),
      .slice_io_ruser    (slice_io_ruser),
      .slot_rd_avail     (slot_rd_avail),
      .slot_rd_id        (slot_rd_id),
      .rd_slot_take      (rd_slot_take),
      .rd_issue_valid    (rd_issue_valid),
      .rd_issue_op       (rd_issue_op),
      .rd_issue_follows  (rd_issue_follows),
      .issue_rd_take     (issue_rd_take),
      .issue_rd_bound    (issue_rd_bound),
      .issue_rd_mshr     (issue_bind_mshr),
      .trk_io_ready      (trk_io_ready),
      .trk_io_poison     (trk_io_poison),
      .io_trk_done       (io_trk_done),
      .io_lb_rd_valid    (io_lb_rd_valid),
      .lb_io_rd_ready    (lb_io_rd_ready),
      .io_lb_rd          (io_lb_rd),
      .lb_io_rdata_valid (lb_io_rdata_valid),
      .lb_io_rdata       (lb_io_rdata),
      .rd_err_valid      (rd_err_valid),
      .rd_err_line       (rd_err_line)
  );

  nb_io_issue u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_issue_valid       (wr_issue_valid),
      .wr_issue_op          (wr_issue_op),
      .issue_wr_take        (issue_wr_take),
      .wr_effect_valid      (wr_effect_valid),
      .wr_effect_wait       (wr_effect_wait),
      .wr_effect_mshr       (wr_effect_mshr),
      .rd_issue_valid       (rd_issue_valid),
      .rd_issue_op          (rd_issue_op),
      .rd_issue_follows     (rd_issue_follows),
      .issue_rd_take        (issue_rd_take),
      .io_arb_valid         (io_arb_valid),
      .io_arb_op            (io_arb_op),
      .arb_io_issue_p0      (arb_io_issue_p0),
      .arb_io_mshr_p0       (arb_io_mshr_p0),
      .pipe_all_p1_valid    (pipe_all_p1_valid),
      .pipe_all_p1_result   (pipe_all_p1_result),
      .pipe_trk_upd_valid_p4(pipe_trk_upd_valid_p4),
      .pipe_trk_upd_id_p4   (pipe_trk_upd_id_p4),
      .pipe_trk_upd_plan_p4 (pipe_trk_upd_plan_p4),
      .trk_io_ready         (trk_io_ready),
      .issue_bind_valid     (issue_bind_valid),
      .issue_bind_slot      (issue_bind_slot),
      .issue_bind_mshr      (issue_bind_mshr),
      .issue_rd_bound       (issue_rd_bound)
  );

  nb_io_slots u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_io_cap           (reg_io_cap),
      .slot_wr_avail        (slot_wr_avail),
      .slot_wr_id           (slot_wr_id),
      .wr_slot_take         (wr_slot_take),
      .wr_slot_burst        (wr_slot_burst),
      .slot_rd_avail        (slot_rd_avail),
      .slot_rd_id           (slot_rd_id),
      .rd_slot_take         (rd_slot_take),
      .issue_bind_valid     (issue_bind_valid),
      .issue_bind_slot      (issue_bind_slot),
      .issue_bind_mshr      (issue_bind_mshr),
      .trk_io_retire        (trk_io_retire),
      .slot_wr_release_valid(slot_wr_release_valid),
      .slot_wr_release_burst(slot_wr_release_burst)
  );

  // Written bytes of each write slot
  logic [LineW-1:0] stage_rdata;

  nb_ram_1r1w #(
      .DEPTH(NB_IO_SLOTS),
      .WIDTH(LineW)
  ) u_stage_ram (
      .clk  (clk),
      .re   (mod_io_rd_valid),
      .raddr(mod_io_rd_slot),
      .rdata(stage_rdata),
      .we   (wr_stage_valid),
      .waddr(wr_stage_slot),
      .wdata(wr_stage_line)
  );

  assign io_mod_rd_line = nb_io_wline_t'(stage_rdata);

  // A reserved atomic operation or WB class is logged when its answer is
  // planned, with the line of that same P4 pass
  assign amo_err_valid  = pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.log_protocol;
  assign amo_err_line   = pipe_io_line_p4;

  nb_io_err u_err (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_err_valid    (wr_err_valid),
      .wr_err_line     (wr_err_line),
      .rd_err_valid    (rd_err_valid),
      .rd_err_line     (rd_err_line),
      .amo_err_valid   (amo_err_valid),
      .amo_err_line    (amo_err_line),
      .io_reg_err_valid(io_reg_err_valid),
      .io_reg_err      (io_reg_err)
  );

  // W beats are counted from AWLEN, so WLAST is not needed
  logic unused_wlast;
  assign unused_wlast = io_slice_wlast;

endmodule
