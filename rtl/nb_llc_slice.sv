// One slice of the shared last-level cache

module nb_llc_slice
  import nb_pkg::*;
  import nb_ecc_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;
  import nb_io_pkg::*;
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

  // Egress hit FIFO lines per bank and bank-queue slots, shared by the
  // arbiter's credits and the units that hold the storage
  localparam int unsigned EgrLines = 3;
  localparam int unsigned BqDepth = 8;

  logic rst_sync_n;
  logic rst_sync_live;

  // Ingress, arbiter and pipe
  logic          ing_arb_req_valid[NB_CORES];
  nb_req_msg_t   ing_arb_req_msg  [NB_CORES];
  logic          arb_ing_issue_p0;
  nb_core_t      arb_ing_issue_core_p0;
  logic          arb_pipe_valid_p0;
  nb_pipe_op_t   arb_pipe_op_p0;
  logic          pipe_all_p1_valid;
  nb_p1_result_t pipe_all_p1_result;
  logic          pipe_all_init_done;
  logic          pipe_arb_port_busy[NB_BANKS];
  logic          pipe_arb_credit_valid_p4;
  nb_bank_t      pipe_arb_credit_bank_p4;
  logic          pipe_arb_credit_egress_p4;
  logic [1:0]    pipe_arb_credit_bankq_p4;
  logic          egr_arb_hit_credit_ret[NB_BANKS];
  logic          dat_arb_credit_ret    [NB_BANKS];

  // Ingress, trackers and line buffer
  logic           trk_ing_wbb_avail;
  nb_trk_t        trk_ing_wbb_id;
  logic           ing_trk_wbb_alloc;
  nb_trk_rec_t    ing_trk_wbb_rec;
  logic           ing_trk_wbb_ready;
  nb_trk_t        ing_trk_wbb_ready_id;
  logic           ing_trk_snp_answer_valid;
  nb_snp_answer_t ing_trk_snp_answer;
  logic           ing_trk_ack_valid;
  nb_ack_msg_t    ing_trk_ack;
  logic           ing_lb_wb_want;
  logic           ing_lb_wb_valid;
  logic           lb_ing_wb_ready;
  nb_lb_wr_t      ing_lb_wb;
  logic           ing_lb_snp_want;
  logic           ing_lb_snp_valid;
  logic           lb_ing_snp_ready;
  nb_lb_wr_t      ing_lb_snp;
  logic           ing_reg_err_valid[NB_ING_ERR_SOURCES];
  nb_err_evt_t    ing_reg_err      [NB_ING_ERR_SOURCES];

  // Arbiter and trackers
  logic         trk_arb_pass_req [NB_TRACKERS];
  nb_trk_pass_t trk_arb_pass     [NB_TRACKERS];
  logic         arb_trk_pass_grant_p0;
  nb_trk_t      arb_trk_pass_id_p0;
  logic         trk_arb_mshr_free[NB_MSHRS];
  logic [6:0]   trk_arb_mshr_free_cnt;
  logic         trk_arb_core_busy[NB_CORES];
  logic         trk_arb_spare_avail;
  nb_trk_t      trk_arb_spare_id;
  logic         arb_trk_alloc_p0;
  nb_trk_t      arb_trk_alloc_id_p0;
  nb_trk_rec_t  arb_trk_alloc_rec_p0;
  logic         arb_trk_spare_take_p0;
  nb_trk_t      arb_trk_spare_id_p0;
  logic         arb_mod_alloc_p0;
  logic [NB_MSHR_W-1:0] arb_mod_alloc_id_p0;
  nb_amo_args_t arb_mod_args_p0;

  // Pipe and trackers
  logic         pipe_trk_cam_valid_p1;
  nb_line_addr_t pipe_trk_cam_line_p1;
  nb_trk_t      pipe_trk_cam_id_p1;
  logic         trk_pipe_cam_hit_p1;
  nb_trk_t      trk_pipe_cam_tail_p1;
  logic         trk_pipe_cam_fwd_p1;
  logic         trk_pipe_stale_p1;
  nb_pipe_rec_t trk_pipe_rec_p1;
  nb_trk_own_t  trk_pipe_own[NB_TRACKERS];
  logic         pipe_trk_upd_valid_p4;
  nb_trk_t      pipe_trk_upd_id_p4;
  nb_trk_plan_t pipe_trk_upd_plan_p4;
  logic         pipe_trk_alloc_valid_p4;
  nb_trk_t      pipe_trk_alloc_id_p4;
  nb_trk_rec_t  pipe_trk_alloc_rec_p4;
  nb_trk_plan_t pipe_trk_alloc_plan_p4;
  logic         pipe_trk_spare_free_p4;
  nb_trk_t      pipe_trk_spare_free_id_p4;
  nb_line_addr_t pipe_io_line_p4;

  // Data movement
  logic         pipe_dat_req_valid_p4[2];
  nb_bank_req_t pipe_dat_req_p4      [2];
  logic         dat_egr_valid        [NB_BANKS];
  nb_dat_msg_t  dat_egr_msg          [NB_BANKS];
  logic         dat_lb_fill_valid    [NB_BANKS];
  nb_lb_wr_t    dat_lb_fill          [NB_BANKS];
  logic         lb_dat_fill_room     [NB_BANKS];
  logic         dat_lb_rd_valid      [NB_BANKS];
  logic         lb_dat_rd_ready      [NB_BANKS];
  nb_lb_rd_t    dat_lb_rd            [NB_BANKS];
  logic         lb_dat_rdata_valid   [NB_BANKS];
  nb_lb_rdata_t lb_dat_rdata         [NB_BANKS];
  logic         dat_trk_wr_done_valid[NB_BANKS];
  nb_trk_t      dat_trk_wr_done_id   [NB_BANKS];
  logic         lb_trk_done_valid    [3];
  nb_lb_done_t  lb_trk_done          [3];
  logic         trk_lb_copy_valid;
  logic         lb_trk_copy_ready;
  nb_trk_t      trk_lb_copy_src;
  nb_trk_t      trk_lb_copy_dst;
  logic         trk_mem_rd_valid;
  logic         mem_trk_rd_ready;
  nb_mem_req_t  trk_mem_rd;
  logic         mem_trk_rd_done_valid;
  nb_trk_t      mem_trk_rd_done_id;
  logic         mem_trk_rd_done_err;
  logic         trk_mem_wr_valid;
  logic         mem_trk_wr_ready;
  nb_mem_req_t  trk_mem_wr;
  logic         mem_trk_wr_done_valid;
  nb_trk_t      mem_trk_wr_done_id;
  logic [NB_TRACKERS-1:0]    trk_maint_busy;
  logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid;
  logic         mem_lb_wr_valid;
  logic         lb_mem_wr_ready;
  nb_lb_wr_t    mem_lb_wr;
  logic         mem_lb_rd_valid;
  logic         lb_mem_rd_ready;
  nb_lb_rd_t    mem_lb_rd;
  logic         lb_mem_rdata_valid;
  nb_lb_rdata_t lb_mem_rdata;
  logic         trk_egr_dat_valid;
  logic         egr_trk_dat_ready;
  nb_dat_hdr_t  trk_egr_dat_hdr;
  logic         egr_trk_dat_done_valid;
  nb_trk_t      egr_trk_dat_done_id;
  logic         trk_egr_rsp_valid;
  logic         egr_trk_rsp_ready;
  nb_rsp_msg_t  trk_egr_rsp;
  logic         egr_lb_rd_valid;
  logic         lb_egr_rd_ready;
  nb_lb_rd_t    egr_lb_rd;
  logic         egr_lb_rd_atomic;
  logic         lb_egr_rdata_valid;
  nb_lb_rdata_t lb_egr_rdata;

  // Registers and errors
  logic             pipe_reg_err_valid_p4;
  nb_err_evt_t      pipe_reg_err_p4;
  nb_tag_err_cnt_t  pipe_reg_err_cnt_p4;
  logic             dat_reg_err_valid   [NB_BANKS];
  nb_err_evt_t      dat_reg_err         [NB_BANKS];
  nb_ecc_word_cnt_t dat_reg_err_ce_words[NB_BANKS];
  nb_ecc_word_cnt_t dat_reg_err_ue_words[NB_BANKS];
  logic             pipe_lrn_evt_valid_p5;
  nb_lrn_evt_t      pipe_lrn_evt_p5;
  nb_trk_t          ing_trk_snp_query_trk;
  nb_core_t         ing_trk_snp_query_core;
  logic             trk_ing_snp_query_expected;
  logic             trk_ing_snp_query_data;
  logic             trk_egr_dat_poison;
  logic        mem_reg_err_valid[NB_MEM_ERR_SOURCES];
  nb_err_evt_t mem_reg_err      [NB_MEM_ERR_SOURCES];
  logic        trk_reg_err_valid[NB_TRK_ERR_SOURCES];
  nb_err_evt_t trk_reg_err      [NB_TRK_ERR_SOURCES];
  logic [5:0]  reg_mem_rd_cap;
  logic [5:0]  reg_mem_wr_cap;

  // Partitions, maintenance and scrubber
  logic [5:0]     reg_io_cap;
  logic [5:0]     reg_maint_mshr_cap;
  nb_way_mask_t   reg_part_mask [NB_PARTS];
  nb_part_count_t reg_part_limit[NB_PARTS];
  nb_part_count_t part_reg_occ  [NB_PARTS];
  logic           reg_maint_cmd_valid;
  nb_maint_cmd_t  reg_maint_cmd;
  logic           reg_maint_reclaim_valid;
  nb_part_mask_t  reg_maint_reclaim_part;
  logic           reg_maint_damage_clear;
  logic           maint_reg_cmd_busy;
  logic           maint_reg_flush_busy;
  logic           maint_reg_reclaim_busy;
  logic           maint_reg_damage_busy;
  logic           maint_reg_cmd_done;
  logic           maint_reg_flush_done;
  logic           maint_reg_reclaim_done;
  logic           reg_scrub_enable;
  logic [15:0]    reg_scrub_interval;
  logic           maint_arb_valid;
  nb_maint_pass_t maint_arb_pass;
  logic           arb_maint_issue_p0;
  logic           scrub_arb_valid;
  nb_maint_pass_t scrub_arb_pass;
  logic           arb_scrub_issue_p0;
  logic           pipe_maint_valid_p5;
  nb_maint_p4_t   pipe_maint_p5;
  logic           maint_pipe_flush_active;
  nb_part_mask_t  maint_pipe_reclaim_part;
  logic           maint_pipe_recount_start;
  logic           maint_pipe_recount_commit;
  nb_maint_defer_list_t maint_pipe_defer;

  // I/O port and modify step
  logic            io_arb_valid;
  nb_io_op_t       io_arb_op;
  logic            arb_io_issue_p0;
  nb_trk_t         arb_io_mshr_p0;
  nb_io_mshr_vec_t trk_mod_want;
  nb_mod_ctl_t     trk_mod_payload[NB_MSHRS];
  nb_io_mshr_vec_t mod_trk_load;
  logic            mod_trk_done_valid;
  nb_trk_t         mod_trk_done_id;
  nb_io_mshr_vec_t trk_io_ready;
  nb_io_mshr_vec_t trk_io_poison;
  nb_io_mshr_vec_t io_trk_done;
  nb_io_mshr_vec_t trk_io_retire;
  logic            alu_lb_rd_valid;
  logic            lb_alu_rd_ready;
  nb_lb_rd_t       alu_lb_rd;
  logic            lb_alu_rdata_valid;
  nb_lb_rdata_t    lb_alu_rdata;
  logic            alu_lb_wr_valid;
  logic            lb_alu_wr_ready;
  nb_lb_wr_t       alu_lb_wr;
  logic            io_lb_rd_valid;
  logic            lb_io_rd_ready;
  nb_lb_rd_t       io_lb_rd;
  logic            lb_io_rdata_valid;
  nb_lb_rdata_t    lb_io_rdata;
  logic            lb_io_wr_ready;
  logic            mod_io_rd_valid;
  nb_io_slot_t     mod_io_rd_slot;
  nb_io_wline_t    io_mod_rd_line;
  logic            amo_lb_rd_valid;
  logic            lb_amo_rd_ready;
  nb_lb_rd_t       amo_lb_rd;
  logic            lb_amo_rdata_valid;
  nb_lb_rdata_t    lb_amo_rdata;
  logic            io_reg_err_valid[NB_IO_ERR_SOURCES];
  nb_err_evt_t     io_reg_err      [NB_IO_ERR_SOURCES];

  // Learning
  logic                    learn_reg_hit;
  logic [31:0]             learn_reg_rdata;
  logic                    reg_lrn_static;
  logic [3:0]              reg_lrn_static_n;
  nb_core_t                reg_lrn_core;
  logic [31:0]             lrn_reg_learn_l;
  logic [31:0]             lrn_reg_learn_e;
  logic [31:0]             lrn_reg_learn_e4;
  logic                    lrn_l2_verdict_valid;
  logic [NB_VERDICT_W-1:0] lrn_l2_verdict;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  nb_rst_sync u_rst_sync (
    .clk          (clk),
    .rst_n        (rst_n),
    .rst_sync_n   (rst_sync_n),
    .rst_sync_live(rst_sync_live)
  );

  // ---------------------------------------------------------------------------
  // Ingress and arbiter
  // ---------------------------------------------------------------------------

  nb_ingress u_ingress (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .pipe_all_init_done      (pipe_all_init_done),
    .l2_slice_req_valid      (l2_slice_req_valid),
    .slice_l2_req_ready      (slice_l2_req_ready),
    .l2_slice_req_msg        (l2_slice_req_msg),
    .l2_slice_wb_valid       (l2_slice_wb_valid),
    .slice_l2_wb_ready       (slice_l2_wb_ready),
    .l2_slice_wb_msg         (l2_slice_wb_msg),
    .l2_slice_snprsp_valid   (l2_slice_snprsp_valid),
    .slice_l2_snprsp_ready   (slice_l2_snprsp_ready),
    .l2_slice_snprsp_msg     (l2_slice_snprsp_msg),
    .l2_slice_ack_valid      (l2_slice_ack_valid),
    .slice_l2_ack_ready      (slice_l2_ack_ready),
    .l2_slice_ack_msg        (l2_slice_ack_msg),
    .slice_l2_credit_valid   (slice_l2_credit_valid),
    .slice_l2_credit_core    (slice_l2_credit_core),
    .ing_arb_req_valid       (ing_arb_req_valid),
    .ing_arb_req_msg         (ing_arb_req_msg),
    .arb_ing_issue_p0        (arb_ing_issue_p0),
    .arb_ing_issue_core_p0   (arb_ing_issue_core_p0),
    .pipe_all_p1_valid       (pipe_all_p1_valid),
    .pipe_all_p1_result      (pipe_all_p1_result),
    .trk_ing_wbb_avail       (trk_ing_wbb_avail),
    .trk_ing_wbb_id          (trk_ing_wbb_id),
    .ing_trk_wbb_alloc       (ing_trk_wbb_alloc),
    .ing_trk_wbb_rec         (ing_trk_wbb_rec),
    .ing_trk_wbb_ready       (ing_trk_wbb_ready),
    .ing_trk_wbb_ready_id    (ing_trk_wbb_ready_id),
    .ing_trk_snp_answer_valid(ing_trk_snp_answer_valid),
    .ing_trk_snp_answer      (ing_trk_snp_answer),
    .ing_trk_ack_valid       (ing_trk_ack_valid),
    .ing_trk_ack             (ing_trk_ack),
    .ing_trk_snp_query_trk   (ing_trk_snp_query_trk),
    .ing_trk_snp_query_core  (ing_trk_snp_query_core),
    .trk_ing_snp_query_expected(trk_ing_snp_query_expected),
    .trk_ing_snp_query_data  (trk_ing_snp_query_data),
    .ing_lb_wb_want          (ing_lb_wb_want),
    .ing_lb_wb_valid         (ing_lb_wb_valid),
    .lb_ing_wb_ready         (lb_ing_wb_ready),
    .ing_lb_wb               (ing_lb_wb),
    .ing_lb_snp_want         (ing_lb_snp_want),
    .ing_lb_snp_valid        (ing_lb_snp_valid),
    .lb_ing_snp_ready        (lb_ing_snp_ready),
    .ing_lb_snp              (ing_lb_snp),
    .ing_reg_err_valid       (ing_reg_err_valid),
    .ing_reg_err             (ing_reg_err)
  );

  nb_issue_arb #(
    .EGR_LINES(EgrLines),
    .BQ_DEPTH (BqDepth)
  ) u_arb (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .pipe_all_init_done       (pipe_all_init_done),
    .ing_arb_req_valid        (ing_arb_req_valid),
    .ing_arb_req_msg          (ing_arb_req_msg),
    .arb_ing_issue_p0         (arb_ing_issue_p0),
    .arb_ing_issue_core_p0    (arb_ing_issue_core_p0),
    .io_arb_valid             (io_arb_valid),
    .io_arb_op                (io_arb_op),
    .arb_io_issue_p0          (arb_io_issue_p0),
    .arb_io_mshr_p0           (arb_io_mshr_p0),
    .trk_arb_pass_req         (trk_arb_pass_req),
    .trk_arb_pass             (trk_arb_pass),
    .arb_trk_pass_grant_p0    (arb_trk_pass_grant_p0),
    .arb_trk_pass_id_p0       (arb_trk_pass_id_p0),
    .trk_arb_mshr_free        (trk_arb_mshr_free),
    .trk_arb_mshr_free_cnt    (trk_arb_mshr_free_cnt),
    .trk_arb_core_busy        (trk_arb_core_busy),
    .trk_arb_spare_avail      (trk_arb_spare_avail),
    .trk_arb_spare_id         (trk_arb_spare_id),
    .arb_trk_alloc_p0         (arb_trk_alloc_p0),
    .arb_trk_alloc_id_p0      (arb_trk_alloc_id_p0),
    .arb_trk_alloc_rec_p0     (arb_trk_alloc_rec_p0),
    .arb_trk_spare_take_p0    (arb_trk_spare_take_p0),
    .arb_trk_spare_id_p0      (arb_trk_spare_id_p0),
    .arb_mod_alloc_p0         (arb_mod_alloc_p0),
    .arb_mod_alloc_id_p0      (arb_mod_alloc_id_p0),
    .arb_mod_args_p0          (arb_mod_args_p0),
    .arb_pipe_valid_p0        (arb_pipe_valid_p0),
    .arb_pipe_op_p0           (arb_pipe_op_p0),
    .pipe_arb_port_busy       (pipe_arb_port_busy),
    .pipe_all_p1_valid        (pipe_all_p1_valid),
    .pipe_all_p1_result       (pipe_all_p1_result),
    .pipe_arb_credit_valid_p4 (pipe_arb_credit_valid_p4),
    .pipe_arb_credit_bank_p4  (pipe_arb_credit_bank_p4),
    .pipe_arb_credit_egress_p4(pipe_arb_credit_egress_p4),
    .pipe_arb_credit_bankq_p4 (pipe_arb_credit_bankq_p4),
    .egr_arb_hit_credit_ret   (egr_arb_hit_credit_ret),
    .dat_arb_credit_ret       (dat_arb_credit_ret),
    .maint_arb_valid          (maint_arb_valid),
    .maint_arb_pass           (maint_arb_pass),
    .arb_maint_issue_p0       (arb_maint_issue_p0),
    .scrub_arb_valid          (scrub_arb_valid),
    .scrub_arb_pass           (scrub_arb_pass),
    .arb_scrub_issue_p0       (arb_scrub_issue_p0)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  nb_regs #(
    .LLC_SETS(LLC_SETS)
  ) u_regs (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .rst_live             (rst_sync_live),
    .apb_slice_psel       (apb_slice_psel),
    .apb_slice_penable    (apb_slice_penable),
    .apb_slice_pwrite     (apb_slice_pwrite),
    .apb_slice_paddr      (apb_slice_paddr),
    .apb_slice_pwdata     (apb_slice_pwdata),
    .apb_slice_pstrb      (apb_slice_pstrb),
    .slice_apb_prdata     (slice_apb_prdata),
    .slice_apb_pready     (slice_apb_pready),
    .slice_apb_pslverr    (slice_apb_pslverr),
    .slice_irq            (slice_irq),
    .pipe_all_init_done   (pipe_all_init_done),
    .pipe_reg_err_valid_p4(pipe_reg_err_valid_p4),
    .pipe_reg_err_p4      (pipe_reg_err_p4),
    .pipe_reg_err_cnt_p4  (pipe_reg_err_cnt_p4),
    .dat_reg_err_valid    (dat_reg_err_valid),
    .dat_reg_err          (dat_reg_err),
    .dat_reg_err_ce_words (dat_reg_err_ce_words),
    .dat_reg_err_ue_words (dat_reg_err_ue_words),
    .mem_reg_err_valid    (mem_reg_err_valid),
    .mem_reg_err          (mem_reg_err),
    .trk_reg_err_valid    (trk_reg_err_valid),
    .trk_reg_err          (trk_reg_err),
    .ing_reg_err_valid    (ing_reg_err_valid),
    .ing_reg_err          (ing_reg_err),
    .io_reg_err_valid     (io_reg_err_valid),
    .io_reg_err           (io_reg_err),
    .learn_reg_hit        (learn_reg_hit),
    .learn_reg_rdata      (learn_reg_rdata),
    .reg_mem_rd_cap       (reg_mem_rd_cap),
    .reg_mem_wr_cap       (reg_mem_wr_cap),
    .reg_io_cap             (reg_io_cap),
    .reg_maint_mshr_cap     (reg_maint_mshr_cap),
    .reg_part_mask          (reg_part_mask),
    .reg_part_limit         (reg_part_limit),
    .part_reg_occ           (part_reg_occ),
    .reg_maint_cmd_valid    (reg_maint_cmd_valid),
    .reg_maint_cmd          (reg_maint_cmd),
    .reg_maint_reclaim_valid(reg_maint_reclaim_valid),
    .reg_maint_reclaim_part (reg_maint_reclaim_part),
    .reg_maint_damage_clear (reg_maint_damage_clear),
    .maint_reg_cmd_busy     (maint_reg_cmd_busy),
    .maint_reg_flush_busy   (maint_reg_flush_busy),
    .maint_reg_reclaim_busy (maint_reg_reclaim_busy),
    .maint_reg_damage_busy  (maint_reg_damage_busy),
    .maint_reg_cmd_done     (maint_reg_cmd_done),
    .maint_reg_flush_done   (maint_reg_flush_done),
    .maint_reg_reclaim_done (maint_reg_reclaim_done),
    .reg_scrub_enable       (reg_scrub_enable),
    .reg_scrub_interval     (reg_scrub_interval)
  );

  // ---------------------------------------------------------------------------
  // Maintenance engine and scrubber
  // ---------------------------------------------------------------------------

  nb_maint #(
    .LLC_SETS(LLC_SETS)
  ) u_maint (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .pipe_all_init_done     (pipe_all_init_done),
    .reg_maint_cmd_valid    (reg_maint_cmd_valid),
    .reg_maint_cmd          (reg_maint_cmd),
    .reg_maint_reclaim_valid(reg_maint_reclaim_valid),
    .reg_maint_reclaim_part (reg_maint_reclaim_part),
    .reg_maint_damage_clear (reg_maint_damage_clear),
    .reg_maint_mshr_cap     (reg_maint_mshr_cap),
    .maint_reg_cmd_busy     (maint_reg_cmd_busy),
    .maint_reg_flush_busy   (maint_reg_flush_busy),
    .maint_reg_reclaim_busy (maint_reg_reclaim_busy),
    .maint_reg_damage_busy  (maint_reg_damage_busy),
    .maint_reg_cmd_done     (maint_reg_cmd_done),
    .maint_reg_flush_done   (maint_reg_flush_done),
    .maint_reg_reclaim_done (maint_reg_reclaim_done),
    .maint_arb_valid        (maint_arb_valid),
    .maint_arb_pass         (maint_arb_pass),
    .arb_maint_issue_p0     (arb_maint_issue_p0),
    .arb_trk_alloc_id_p0    (arb_trk_alloc_id_p0),
    .pipe_all_p1_valid      (pipe_all_p1_valid),
    .pipe_all_p1_result     (pipe_all_p1_result),
    .pipe_maint_valid_p5    (pipe_maint_valid_p5),
    .pipe_maint_p5          (pipe_maint_p5),
    .maint_pipe_flush_active(maint_pipe_flush_active),
    .maint_pipe_reclaim_part(maint_pipe_reclaim_part),
    .maint_pipe_recount_start(maint_pipe_recount_start),
    .maint_pipe_recount_commit(maint_pipe_recount_commit),
    .maint_pipe_defer       (maint_pipe_defer),
    .trk_arb_mshr_free      (trk_arb_mshr_free),
    .pipe_trk_alloc_valid_p4(pipe_trk_alloc_valid_p4),
    .pipe_trk_alloc_id_p4   (pipe_trk_alloc_id_p4),
    .pipe_trk_alloc_rec_p4  (pipe_trk_alloc_rec_p4),
    .mem_trk_wr_done_valid  (mem_trk_wr_done_valid),
    .mem_trk_wr_done_id     (mem_trk_wr_done_id),
    .trk_maint_busy         (trk_maint_busy),
    .mem_maint_wpt_valid    (mem_maint_wpt_valid)
  );

  nb_scrub #(
    .LLC_SETS(LLC_SETS)
  ) u_scrub (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .pipe_all_init_done(pipe_all_init_done),
    .reg_scrub_enable  (reg_scrub_enable),
    .reg_scrub_interval(reg_scrub_interval),
    .scrub_arb_valid   (scrub_arb_valid),
    .scrub_arb_pass    (scrub_arb_pass),
    .arb_scrub_issue_p0(arb_scrub_issue_p0),
    .pipe_all_p1_valid (pipe_all_p1_valid),
    .pipe_all_p1_result(pipe_all_p1_result),
    .pipe_scrub_valid_p5(pipe_maint_valid_p5),
    .pipe_scrub_p5     (pipe_maint_p5)
  );

  // ---------------------------------------------------------------------------
  // Learning and verdict
  // ---------------------------------------------------------------------------

  nb_learn_regs u_learn_regs (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .rst_live             (rst_sync_live),
    .apb_slice_psel       (apb_slice_psel),
    .apb_slice_penable    (apb_slice_penable),
    .apb_slice_pwrite     (apb_slice_pwrite),
    .apb_slice_paddr      (apb_slice_paddr),
    .apb_slice_pwdata     (apb_slice_pwdata),
    .apb_slice_pstrb      (apb_slice_pstrb),
    .learn_reg_hit        (learn_reg_hit),
    .learn_reg_rdata      (learn_reg_rdata),
    .pipe_lrn_evt_valid_p5(pipe_lrn_evt_valid_p5),
    .pipe_lrn_evt_p5      (pipe_lrn_evt_p5),
    .reg_lrn_static       (reg_lrn_static),
    .reg_lrn_static_n     (reg_lrn_static_n),
    .reg_lrn_core         (reg_lrn_core),
    .lrn_reg_learn_l      (lrn_reg_learn_l),
    .lrn_reg_learn_e      (lrn_reg_learn_e),
    .lrn_reg_learn_e4     (lrn_reg_learn_e4),
    .lrn_l2_verdict_valid (lrn_l2_verdict_valid),
    .lrn_l2_verdict       (lrn_l2_verdict)
  );

  nb_learn u_learn (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .pipe_lrn_evt_valid_p5(pipe_lrn_evt_valid_p5),
    .pipe_lrn_evt_p5      (pipe_lrn_evt_p5),
    .reg_lrn_static       (reg_lrn_static),
    .reg_lrn_static_n     (reg_lrn_static_n),
    .reg_lrn_core         (reg_lrn_core),
    .lrn_reg_learn_l      (lrn_reg_learn_l),
    .lrn_reg_learn_e      (lrn_reg_learn_e),
    .lrn_reg_learn_e4     (lrn_reg_learn_e4),
    .lrn_l2_verdict_valid (lrn_l2_verdict_valid),
    .lrn_l2_verdict       (lrn_l2_verdict)
  );

  assign slice_l2_verdict_valid = lrn_l2_verdict_valid;
  assign slice_l2_verdict       = lrn_l2_verdict;


  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------

  nb_tag_pipe #(
    .LLC_SETS(LLC_SETS)
  ) u_tag_pipe (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .arb_pipe_valid_p0        (arb_pipe_valid_p0),
    .arb_pipe_op_p0           (arb_pipe_op_p0),
    .pipe_all_p1_valid        (pipe_all_p1_valid),
    .pipe_all_p1_result       (pipe_all_p1_result),
    .pipe_all_init_done       (pipe_all_init_done),
    .pipe_arb_port_busy       (pipe_arb_port_busy),
    .pipe_arb_credit_valid_p4 (pipe_arb_credit_valid_p4),
    .pipe_arb_credit_bank_p4  (pipe_arb_credit_bank_p4),
    .pipe_arb_credit_egress_p4(pipe_arb_credit_egress_p4),
    .pipe_arb_credit_bankq_p4 (pipe_arb_credit_bankq_p4),
    .pipe_trk_cam_valid_p1    (pipe_trk_cam_valid_p1),
    .pipe_trk_cam_line_p1     (pipe_trk_cam_line_p1),
    .pipe_trk_cam_id_p1       (pipe_trk_cam_id_p1),
    .trk_pipe_cam_hit_p1      (trk_pipe_cam_hit_p1),
    .trk_pipe_cam_tail_p1     (trk_pipe_cam_tail_p1),
    .trk_pipe_cam_fwd_p1      (trk_pipe_cam_fwd_p1),
    .trk_pipe_stale_p1        (trk_pipe_stale_p1),
    .trk_pipe_rec_p1          (trk_pipe_rec_p1),
    .trk_pipe_own             (trk_pipe_own),
    .pipe_trk_upd_valid_p4    (pipe_trk_upd_valid_p4),
    .pipe_trk_upd_id_p4       (pipe_trk_upd_id_p4),
    .pipe_trk_upd_plan_p4     (pipe_trk_upd_plan_p4),
    .pipe_trk_alloc_valid_p4  (pipe_trk_alloc_valid_p4),
    .pipe_trk_alloc_id_p4     (pipe_trk_alloc_id_p4),
    .pipe_trk_alloc_rec_p4    (pipe_trk_alloc_rec_p4),
    .pipe_trk_alloc_plan_p4   (pipe_trk_alloc_plan_p4),
    .pipe_trk_spare_free_p4   (pipe_trk_spare_free_p4),
    .pipe_trk_spare_free_id_p4(pipe_trk_spare_free_id_p4),
    .pipe_io_line_p4          (pipe_io_line_p4),
    .pipe_dat_req_valid_p4    (pipe_dat_req_valid_p4),
    .pipe_dat_req_p4          (pipe_dat_req_p4),
    .pipe_reg_err_valid_p4    (pipe_reg_err_valid_p4),
    .pipe_reg_err_p4          (pipe_reg_err_p4),
    .pipe_reg_err_cnt_p4      (pipe_reg_err_cnt_p4),
    .pipe_lrn_evt_valid_p5    (pipe_lrn_evt_valid_p5),
    .pipe_lrn_evt_p5          (pipe_lrn_evt_p5),
    .reg_pipe_part_mask       (reg_part_mask),
    .reg_pipe_part_limit      (reg_part_limit),
    .pipe_reg_part_occ        (part_reg_occ),
    .maint_pipe_flush_active  (maint_pipe_flush_active),
    .maint_pipe_reclaim_part  (maint_pipe_reclaim_part),
    .maint_pipe_recount_start (maint_pipe_recount_start),
    .maint_pipe_recount_commit(maint_pipe_recount_commit),
    .maint_pipe_defer         (maint_pipe_defer),
    .pipe_maint_valid_p5      (pipe_maint_valid_p5),
    .pipe_maint_p5            (pipe_maint_p5)
  );

  // ---------------------------------------------------------------------------
  // Trackers and snoop engine
  // ---------------------------------------------------------------------------

  nb_trackers u_trk (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .trk_ing_wbb_avail         (trk_ing_wbb_avail),
    .trk_ing_wbb_id            (trk_ing_wbb_id),
    .ing_trk_wbb_alloc         (ing_trk_wbb_alloc),
    .ing_trk_wbb_rec           (ing_trk_wbb_rec),
    .ing_trk_wbb_ready         (ing_trk_wbb_ready),
    .ing_trk_wbb_ready_id      (ing_trk_wbb_ready_id),
    .ing_trk_snp_answer_valid  (ing_trk_snp_answer_valid),
    .ing_trk_snp_answer        (ing_trk_snp_answer),
    .ing_trk_ack_valid         (ing_trk_ack_valid),
    .ing_trk_ack               (ing_trk_ack),
    .ing_trk_snp_query_trk     (ing_trk_snp_query_trk),
    .ing_trk_snp_query_core    (ing_trk_snp_query_core),
    .trk_ing_snp_query_expected(trk_ing_snp_query_expected),
    .trk_ing_snp_query_data    (trk_ing_snp_query_data),
    .trk_arb_pass_req          (trk_arb_pass_req),
    .trk_arb_pass              (trk_arb_pass),
    .arb_trk_pass_grant_p0     (arb_trk_pass_grant_p0),
    .arb_trk_pass_id_p0        (arb_trk_pass_id_p0),
    .trk_arb_mshr_free         (trk_arb_mshr_free),
    .trk_arb_mshr_free_cnt     (trk_arb_mshr_free_cnt),
    .trk_arb_core_busy         (trk_arb_core_busy),
    .trk_arb_spare_avail       (trk_arb_spare_avail),
    .trk_arb_spare_id          (trk_arb_spare_id),
    .arb_trk_alloc_p0          (arb_trk_alloc_p0),
    .arb_trk_alloc_id_p0       (arb_trk_alloc_id_p0),
    .arb_trk_alloc_rec_p0      (arb_trk_alloc_rec_p0),
    .arb_trk_spare_take_p0     (arb_trk_spare_take_p0),
    .arb_trk_spare_id_p0       (arb_trk_spare_id_p0),
    .pipe_all_p1_valid         (pipe_all_p1_valid),
    .pipe_all_p1_result        (pipe_all_p1_result),
    .pipe_trk_cam_valid_p1     (pipe_trk_cam_valid_p1),
    .pipe_trk_cam_line_p1      (pipe_trk_cam_line_p1),
    .pipe_trk_cam_id_p1        (pipe_trk_cam_id_p1),
    .trk_pipe_cam_hit_p1       (trk_pipe_cam_hit_p1),
    .trk_pipe_cam_tail_p1      (trk_pipe_cam_tail_p1),
    .trk_pipe_cam_fwd_p1       (trk_pipe_cam_fwd_p1),
    .trk_pipe_stale_p1         (trk_pipe_stale_p1),
    .trk_pipe_rec_p1           (trk_pipe_rec_p1),
    .trk_pipe_own              (trk_pipe_own),
    .pipe_trk_upd_valid_p4     (pipe_trk_upd_valid_p4),
    .pipe_trk_upd_id_p4        (pipe_trk_upd_id_p4),
    .pipe_trk_upd_plan_p4      (pipe_trk_upd_plan_p4),
    .pipe_trk_alloc_valid_p4   (pipe_trk_alloc_valid_p4),
    .pipe_trk_alloc_id_p4      (pipe_trk_alloc_id_p4),
    .pipe_trk_alloc_rec_p4     (pipe_trk_alloc_rec_p4),
    .pipe_trk_alloc_plan_p4    (pipe_trk_alloc_plan_p4),
    .pipe_trk_spare_free_p4    (pipe_trk_spare_free_p4),
    .pipe_trk_spare_free_id_p4 (pipe_trk_spare_free_id_p4),
    .dat_trk_wr_done_valid     (dat_trk_wr_done_valid),
    .dat_trk_wr_done_id        (dat_trk_wr_done_id),
    .lb_trk_done_valid         (lb_trk_done_valid),
    .lb_trk_done               (lb_trk_done),
    .trk_lb_copy_valid         (trk_lb_copy_valid),
    .lb_trk_copy_ready         (lb_trk_copy_ready),
    .trk_lb_copy_src           (trk_lb_copy_src),
    .trk_lb_copy_dst           (trk_lb_copy_dst),
    .trk_mem_rd_valid          (trk_mem_rd_valid),
    .mem_trk_rd_ready          (mem_trk_rd_ready),
    .trk_mem_rd                (trk_mem_rd),
    .mem_trk_rd_done_valid     (mem_trk_rd_done_valid),
    .mem_trk_rd_done_id        (mem_trk_rd_done_id),
    .mem_trk_rd_done_err       (mem_trk_rd_done_err),
    .trk_mem_wr_valid          (trk_mem_wr_valid),
    .mem_trk_wr_ready          (mem_trk_wr_ready),
    .trk_mem_wr                (trk_mem_wr),
    .mem_trk_wr_done_valid     (mem_trk_wr_done_valid),
    .mem_trk_wr_done_id        (mem_trk_wr_done_id),
    .trk_egr_dat_valid         (trk_egr_dat_valid),
    .egr_trk_dat_ready         (egr_trk_dat_ready),
    .trk_egr_dat_hdr           (trk_egr_dat_hdr),
    .trk_egr_dat_poison        (trk_egr_dat_poison),
    .egr_trk_dat_done_valid    (egr_trk_dat_done_valid),
    .egr_trk_dat_done_id       (egr_trk_dat_done_id),
    .trk_egr_rsp_valid         (trk_egr_rsp_valid),
    .egr_trk_rsp_ready         (egr_trk_rsp_ready),
    .trk_egr_rsp               (trk_egr_rsp),
    .slice_l2_snp_valid        (slice_l2_snp_valid),
    .l2_slice_snp_ready        (l2_slice_snp_ready),
    .slice_l2_snp_msg          (slice_l2_snp_msg),
    .trk_reg_err_valid         (trk_reg_err_valid),
    .trk_reg_err               (trk_reg_err),
    .trk_maint_busy            (trk_maint_busy),
    .trk_mod_want              (trk_mod_want),
    .trk_mod_payload           (trk_mod_payload),
    .mod_trk_load              (mod_trk_load),
    .mod_trk_done_valid        (mod_trk_done_valid),
    .mod_trk_done_id           (mod_trk_done_id),
    .trk_io_ready              (trk_io_ready),
    .trk_io_poison             (trk_io_poison),
    .io_trk_done               (io_trk_done),
    .trk_io_retire             (trk_io_retire)
  );

  // ---------------------------------------------------------------------------
  // Data array and line buffers
  // ---------------------------------------------------------------------------

  nb_data_array #(
    .LLC_SETS   (LLC_SETS),
    .QUEUE_DEPTH(BqDepth)
  ) u_data_array (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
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

  // I/O write data reaches the line buffer only through the modify step, so
  // the port's own write input stays idle
  nb_line_buf u_line_buf (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ing_lb_wb_want    (ing_lb_wb_want),
    .ing_lb_wb_valid   (ing_lb_wb_valid),
    .lb_ing_wb_ready   (lb_ing_wb_ready),
    .ing_lb_wb         (ing_lb_wb),
    .ing_lb_snp_want   (ing_lb_snp_want),
    .ing_lb_snp_valid  (ing_lb_snp_valid),
    .lb_ing_snp_ready  (lb_ing_snp_ready),
    .ing_lb_snp        (ing_lb_snp),
    .mem_lb_wr_valid   (mem_lb_wr_valid),
    .lb_mem_wr_ready   (lb_mem_wr_ready),
    .mem_lb_wr         (mem_lb_wr),
    .alu_lb_wr_valid   (alu_lb_wr_valid),
    .lb_alu_wr_ready   (lb_alu_wr_ready),
    .alu_lb_wr         (alu_lb_wr),
    .io_lb_wr_valid    (1'b0),
    .lb_io_wr_ready    (lb_io_wr_ready),
    .io_lb_wr          ('0),
    .dat_lb_fill_valid (dat_lb_fill_valid),
    .dat_lb_fill       (dat_lb_fill),
    .lb_dat_fill_room  (lb_dat_fill_room),
    .lb_trk_done_valid (lb_trk_done_valid),
    .lb_trk_done       (lb_trk_done),
    .trk_lb_copy_valid (trk_lb_copy_valid),
    .lb_trk_copy_ready (lb_trk_copy_ready),
    .trk_lb_copy_src   (trk_lb_copy_src),
    .trk_lb_copy_dst   (trk_lb_copy_dst),
    .egr_lb_rd_valid   (amo_lb_rd_valid),
    .lb_egr_rd_ready   (lb_amo_rd_ready),
    .egr_lb_rd         (amo_lb_rd),
    .lb_egr_rdata_valid(lb_amo_rdata_valid),
    .lb_egr_rdata      (lb_amo_rdata),
    .mem_lb_rd_valid   (mem_lb_rd_valid),
    .lb_mem_rd_ready   (lb_mem_rd_ready),
    .mem_lb_rd         (mem_lb_rd),
    .lb_mem_rdata_valid(lb_mem_rdata_valid),
    .lb_mem_rdata      (lb_mem_rdata),
    .dat_lb_rd_valid   (dat_lb_rd_valid),
    .lb_dat_rd_ready   (lb_dat_rd_ready),
    .dat_lb_rd         (dat_lb_rd),
    .lb_dat_rdata_valid(lb_dat_rdata_valid),
    .lb_dat_rdata      (lb_dat_rdata),
    .alu_lb_rd_valid   (alu_lb_rd_valid),
    .lb_alu_rd_ready   (lb_alu_rd_ready),
    .alu_lb_rd         (alu_lb_rd),
    .lb_alu_rdata_valid(lb_alu_rdata_valid),
    .lb_alu_rdata      (lb_alu_rdata),
    .io_lb_rd_valid    (io_lb_rd_valid),
    .lb_io_rd_ready    (lb_io_rd_ready),
    .io_lb_rd          (io_lb_rd),
    .lb_io_rdata_valid (lb_io_rdata_valid),
    .lb_io_rdata       (lb_io_rdata)
  );

  // ---------------------------------------------------------------------------
  // Modify step of atomics and I/O writes
  // ---------------------------------------------------------------------------

  nb_amo_modify u_modify (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .trk_mod_want      (trk_mod_want),
    .trk_mod_payload   (trk_mod_payload),
    .mod_trk_load      (mod_trk_load),
    .mod_trk_done_valid(mod_trk_done_valid),
    .mod_trk_done_id   (mod_trk_done_id),
    .arb_mod_alloc_p0  (arb_mod_alloc_p0),
    .arb_mod_alloc_id_p0(arb_mod_alloc_id_p0),
    .arb_mod_args_p0   (arb_mod_args_p0),
    .alu_lb_rd_valid   (alu_lb_rd_valid),
    .lb_alu_rd_ready   (lb_alu_rd_ready),
    .alu_lb_rd         (alu_lb_rd),
    .lb_alu_rdata_valid(lb_alu_rdata_valid),
    .lb_alu_rdata      (lb_alu_rdata),
    .alu_lb_wr_valid   (alu_lb_wr_valid),
    .lb_alu_wr_ready   (lb_alu_wr_ready),
    .alu_lb_wr         (alu_lb_wr),
    .mod_io_rd_valid   (mod_io_rd_valid),
    .mod_io_rd_slot    (mod_io_rd_slot),
    .io_mod_rd_line    (io_mod_rd_line),
    .egr_lb_rd_valid   (egr_lb_rd_valid),
    .lb_egr_rd_ready   (lb_egr_rd_ready),
    .egr_lb_rd         (egr_lb_rd),
    .egr_lb_rd_atomic  (egr_lb_rd_atomic),
    .lb_egr_rdata_valid(lb_egr_rdata_valid),
    .lb_egr_rdata      (lb_egr_rdata),
    .amo_lb_rd_valid   (amo_lb_rd_valid),
    .lb_amo_rd_ready   (lb_amo_rd_ready),
    .amo_lb_rd         (amo_lb_rd),
    .lb_amo_rdata_valid(lb_amo_rdata_valid),
    .lb_amo_rdata      (lb_amo_rdata)
  );

  // ---------------------------------------------------------------------------
  // I/O port
  // ---------------------------------------------------------------------------

  nb_io_port u_io (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .pipe_all_init_done   (pipe_all_init_done),
    .reg_io_cap           (reg_io_cap),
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
    .io_slice_wlast       (io_slice_wlast),
    .slice_io_bvalid      (slice_io_bvalid),
    .io_slice_bready      (io_slice_bready),
    .slice_io_bid         (slice_io_bid),
    .slice_io_bresp       (slice_io_bresp),
    .io_slice_arvalid     (io_slice_arvalid),
    .slice_io_arready     (slice_io_arready),
    .io_slice_arid        (io_slice_arid),
    .io_slice_araddr      (io_slice_araddr),
    .io_slice_arlen       (io_slice_arlen),
    .io_slice_arsize      (io_slice_arsize),
    .io_slice_arburst     (io_slice_arburst),
    .slice_io_rvalid      (slice_io_rvalid),
    .io_slice_rready      (io_slice_rready),
    .slice_io_rid         (slice_io_rid),
    .slice_io_rdata       (slice_io_rdata),
    .slice_io_rresp       (slice_io_rresp),
    .slice_io_rlast       (slice_io_rlast),
    .slice_io_ruser       (slice_io_ruser),
    .io_arb_valid         (io_arb_valid),
    .io_arb_op            (io_arb_op),
    .arb_io_issue_p0      (arb_io_issue_p0),
    .arb_io_mshr_p0       (arb_io_mshr_p0),
    .pipe_all_p1_valid    (pipe_all_p1_valid),
    .pipe_all_p1_result   (pipe_all_p1_result),
    .pipe_trk_upd_valid_p4(pipe_trk_upd_valid_p4),
    .pipe_trk_upd_id_p4   (pipe_trk_upd_id_p4),
    .pipe_trk_upd_plan_p4 (pipe_trk_upd_plan_p4),
    .pipe_io_line_p4      (pipe_io_line_p4),
    .trk_io_ready         (trk_io_ready),
    .trk_io_poison        (trk_io_poison),
    .io_trk_done          (io_trk_done),
    .trk_io_retire        (trk_io_retire),
    .io_lb_rd_valid       (io_lb_rd_valid),
    .lb_io_rd_ready       (lb_io_rd_ready),
    .io_lb_rd             (io_lb_rd),
    .lb_io_rdata_valid    (lb_io_rdata_valid),
    .lb_io_rdata          (lb_io_rdata),
    .mod_io_rd_valid      (mod_io_rd_valid),
    .mod_io_rd_slot       (mod_io_rd_slot),
    .io_mod_rd_line       (io_mod_rd_line),
    .io_reg_err_valid     (io_reg_err_valid),
    .io_reg_err           (io_reg_err)
  );

  // ---------------------------------------------------------------------------
  // Memory port and egress
  // ---------------------------------------------------------------------------

  nb_mem_port u_mem_port (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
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
    .mem_maint_wpt_valid  (mem_maint_wpt_valid),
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

  nb_egress #(
    .HIT_LINES(EgrLines)
  ) u_egress (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .dat_egr_valid         (dat_egr_valid),
    .dat_egr_msg           (dat_egr_msg),
    .egr_arb_hit_credit_ret(egr_arb_hit_credit_ret),
    .trk_egr_dat_valid     (trk_egr_dat_valid),
    .egr_trk_dat_ready     (egr_trk_dat_ready),
    .trk_egr_dat_hdr       (trk_egr_dat_hdr),
    .trk_egr_dat_poison    (trk_egr_dat_poison),
    .egr_trk_dat_done_valid(egr_trk_dat_done_valid),
    .egr_trk_dat_done_id   (egr_trk_dat_done_id),
    .trk_egr_rsp_valid     (trk_egr_rsp_valid),
    .egr_trk_rsp_ready     (egr_trk_rsp_ready),
    .trk_egr_rsp           (trk_egr_rsp),
    .egr_lb_rd_valid       (egr_lb_rd_valid),
    .lb_egr_rd_ready       (lb_egr_rd_ready),
    .egr_lb_rd             (egr_lb_rd),
    .egr_lb_rd_atomic      (egr_lb_rd_atomic),
    .lb_egr_rdata_valid    (lb_egr_rdata_valid),
    .lb_egr_rdata          (lb_egr_rdata),
    .slice_l2_dat_valid    (slice_l2_dat_valid),
    .l2_slice_dat_ready    (l2_slice_dat_ready),
    .slice_l2_dat_msg      (slice_l2_dat_msg),
    .slice_l2_rsp_valid    (slice_l2_rsp_valid),
    .l2_slice_rsp_ready    (l2_slice_rsp_ready),
    .slice_l2_rsp_msg      (slice_l2_rsp_msg)
  );

endmodule
