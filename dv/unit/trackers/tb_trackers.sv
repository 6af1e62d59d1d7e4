// Unit test of nb_trackers against a tracker model kept in the testbench

module tb_trackers;
  import nb_pkg::*;
  import nb_trk_pkg::*;

  // The testbench plays the arbiter, the tag pipe, the ingress, the memory
  // port, the egress, the data array, the line buffer and the L2s. Its model
  // keeps every tracker's record and plan progress and the chain of every line
  // as a queue in arrival order. It predicts the CAM answers, pass requests,
  // views and headers exactly, and checks every decision of the DUT (slot
  // loads, SNPs, retirements) against what the model allows in that cycle.

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned Lines = 64;
  localparam int unsigned WantLimit = 2000;
  localparam nb_line_addr_t HighA = 42'h2A5_5A5A_5A40;
  localparam nb_line_addr_t HighB = 42'h155_A5A5_A500;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                 trk_ing_wbb_avail;
  nb_trk_t              trk_ing_wbb_id;
  logic                 ing_trk_wbb_alloc;
  nb_trk_rec_t          ing_trk_wbb_rec;
  logic                 ing_trk_wbb_ready;
  nb_trk_t              ing_trk_wbb_ready_id;
  logic                 ing_trk_snp_answer_valid;
  nb_snp_answer_t       ing_trk_snp_answer;
  logic                 ing_trk_ack_valid;
  nb_ack_msg_t          ing_trk_ack;
  nb_trk_t              ing_trk_snp_query_trk;
  nb_core_t             ing_trk_snp_query_core;
  logic                 trk_ing_snp_query_expected;
  logic                 trk_ing_snp_query_data;
  logic                 trk_arb_pass_req           [ NB_TRACKERS];
  nb_trk_pass_t         trk_arb_pass               [ NB_TRACKERS];
  logic                 arb_trk_pass_grant_p0;
  nb_trk_t              arb_trk_pass_id_p0;
  logic                 trk_arb_mshr_free          [    NB_MSHRS];
  logic           [6:0] trk_arb_mshr_free_cnt;
  logic                 trk_arb_core_busy          [    NB_CORES];
  logic                 trk_arb_spare_avail;
  nb_trk_t              trk_arb_spare_id;
  logic                 arb_trk_alloc_p0;
  nb_trk_t              arb_trk_alloc_id_p0;
  nb_trk_rec_t          arb_trk_alloc_rec_p0;
  logic                 arb_trk_spare_take_p0;
  nb_trk_t              arb_trk_spare_id_p0;
  logic                 pipe_all_p1_valid;
  nb_p1_result_t        pipe_all_p1_result;
  logic                 pipe_trk_cam_valid_p1;
  nb_line_addr_t        pipe_trk_cam_line_p1;
  nb_trk_t              pipe_trk_cam_id_p1;
  logic                 trk_pipe_cam_hit_p1;
  nb_trk_t              trk_pipe_cam_tail_p1;
  logic                 trk_pipe_cam_fwd_p1;
  logic                 trk_pipe_stale_p1;
  nb_pipe_rec_t         trk_pipe_rec_p1;
  nb_trk_own_t          trk_pipe_own               [ NB_TRACKERS];
  logic                 pipe_trk_upd_valid_p4;
  nb_trk_t              pipe_trk_upd_id_p4;
  nb_trk_plan_t         pipe_trk_upd_plan_p4;
  logic                 pipe_trk_alloc_valid_p4;
  nb_trk_t              pipe_trk_alloc_id_p4;
  nb_trk_rec_t          pipe_trk_alloc_rec_p4;
  nb_trk_plan_t         pipe_trk_alloc_plan_p4;
  logic                 pipe_trk_spare_free_p4;
  nb_trk_t              pipe_trk_spare_free_id_p4;
  logic                 dat_trk_wr_done_valid      [    NB_BANKS];
  nb_trk_t              dat_trk_wr_done_id         [    NB_BANKS];
  logic                 lb_trk_done_valid          [NB_LB_ARRAYS];
  nb_lb_done_t          lb_trk_done                [NB_LB_ARRAYS];
  logic                 trk_lb_copy_valid;
  logic                 lb_trk_copy_ready;
  nb_trk_t              trk_lb_copy_src;
  nb_trk_t              trk_lb_copy_dst;
  logic                 trk_mem_rd_valid;
  logic                 mem_trk_rd_ready;
  nb_mem_req_t          trk_mem_rd;
  logic                 mem_trk_rd_done_valid;
  nb_trk_t              mem_trk_rd_done_id;
  logic                 mem_trk_rd_done_err;
  logic                 trk_mem_wr_valid;
  logic                 mem_trk_wr_ready;
  nb_mem_req_t          trk_mem_wr;
  logic                 mem_trk_wr_done_valid;
  nb_trk_t              mem_trk_wr_done_id;
  logic                 trk_egr_dat_valid;
  logic                 egr_trk_dat_ready;
  nb_dat_hdr_t          trk_egr_dat_hdr;
  logic                 trk_egr_dat_poison;
  logic                 egr_trk_dat_done_valid;
  nb_trk_t              egr_trk_dat_done_id;
  logic                 trk_egr_rsp_valid;
  logic                 egr_trk_rsp_ready;
  nb_rsp_msg_t          trk_egr_rsp;
  logic                 slice_l2_snp_valid;
  logic                 l2_slice_snp_ready;
  nb_snp_msg_t          slice_l2_snp_msg;
  logic                 trk_reg_err_valid[NB_TRK_ERR_SOURCES];
  nb_err_evt_t          trk_reg_err      [NB_TRK_ERR_SOURCES];

  nb_trackers u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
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
      .trk_maint_busy            (),
      .trk_mod_want              (),
      .trk_mod_payload           (),
      .mod_trk_load              ('0),
      .mod_trk_done_valid        (1'b0),
      .mod_trk_done_id           ('0),
      .trk_io_ready              (),
      .trk_io_poison             (),
      .io_trk_done               ('0),
      .trk_io_retire             ()
  );

  // ---------------------------------------------------------------------------
  // Failure and bookkeeping

  int     seed = 1;
  longint cycle = 0;

  // Reporting and random helpers are class functions, so that they compile
  // once instead of at every call
  class tb_util;
    static int     errors      = 0;
    static string  first_error = "";
    static longint now         = 0;

    static function void fail(string msg);
      if (errors == 0) first_error = msg;
      errors++;
      $display("[%0d] ERROR: %s", now, msg);
    endfunction

    static function int rnd(int lo, int hi);
      return lo + int'($urandom_range(0, hi - lo));
    endfunction

    static function bit chance(int percent);
      return int'($urandom_range(0, 99)) < percent;
    endfunction
  endclass

  task automatic finish_test();
    if (tb_util::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", tb_util::first_error);
      $fatal(1, "tb_trackers failed");
    end
  endtask

  // Lines: a pool of 64 in eight sets, with two high patterns so that the
  // whole line address takes part in every compare
  function automatic nb_line_addr_t line_of(int index);
    return ((index & 32) != 0 ? HighB : HighA) | nb_line_addr_t'(5'(index));
  endfunction

  function automatic int index_of(nb_line_addr_t line);
    return (line[NB_LINE_ADDR_W-1:NB_LINE_ADDR_W-4] == HighB[NB_LINE_ADDR_W-1:NB_LINE_ADDR_W-4] ?
            32 : 0) + int'(line[4:0]);
  endfunction

  function automatic int set_of(nb_line_addr_t line);
    return int'(line[2:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker model

  typedef struct {
    bit              busy;
    bit              spare;
    bit              created_p4;
    bit              in_cam;
    bit              in_pipe;
    bit              data_wait;
    bit              pass_due;
    bit              retry;
    bit              planned;
    nb_pipe_opcode_e pass_op;
    nb_trk_rec_t     rec;
    nb_core_t        cleanup_core;
    nb_trk_plan_t    plan;
    bit              rd_need;
    bit              rd_issued;
    bit              bank_rd;
    bit              copy_need;
    bit              copy_issued;
    bit              dat_need;
    bit              dat_issued;
    bit              rsp_need;
    bit              rsp_issued;
    bit              ack_need;
    bit              wr_need;
    bit              wr_cond;
    bit              wr_issued;
    bit              bank_wr;
    bit              dpass_need;
    bit              dpass_cond;
    bit              cleanup;
    bit              dirty;
    nb_core_mask_t   snp_left;
    nb_core_mask_t   snp_wait;
    bit              pinned;
    bit              fwd_hold;
    int              fwd_src;
    nb_trk_own_t     own;
    int              want_age;
    int              ok_age;
  } mtrk_t;

  // The model's state and its queries live in a class, so that they compile
  // once rather than at every place they are used
  class trk_model;
    mtrk_t m[NB_TRACKERS];
    int    chain[Lines][$];

    // Index of a pool line
    function int index_of(nb_line_addr_t line);
      return (line[NB_LINE_ADDR_W-1:NB_LINE_ADDR_W-4] == HighB[NB_LINE_ADDR_W-1:NB_LINE_ADDR_W-4] ?
              32 : 0) + int'(line[4:0]);
    endfunction

    function void clear(int t);
      m[t].busy        = 1'b0;
      m[t].spare       = 1'b0;
      m[t].created_p4  = 1'b0;
      m[t].in_cam      = 1'b0;
      m[t].in_pipe     = 1'b0;
      m[t].data_wait   = 1'b0;
      m[t].pass_due    = 1'b0;
      m[t].retry       = 1'b0;
      m[t].planned     = 1'b0;
      m[t].pass_op     = NB_OP_READ_SHARED;
      m[t].rec         = '0;
      m[t].cleanup_core = '0;
      m[t].plan        = '0;
      m[t].rd_need     = 1'b0;
      m[t].rd_issued   = 1'b0;
      m[t].bank_rd     = 1'b0;
      m[t].copy_need   = 1'b0;
      m[t].copy_issued = 1'b0;
      m[t].dat_need    = 1'b0;
      m[t].dat_issued  = 1'b0;
      m[t].rsp_need    = 1'b0;
      m[t].rsp_issued  = 1'b0;
      m[t].ack_need    = 1'b0;
      m[t].wr_need     = 1'b0;
      m[t].wr_cond     = 1'b0;
      m[t].wr_issued   = 1'b0;
      m[t].bank_wr     = 1'b0;
      m[t].dpass_need  = 1'b0;
      m[t].dpass_cond  = 1'b0;
      m[t].cleanup     = 1'b0;
      m[t].dirty       = 1'b0;
      m[t].snp_left    = '0;
      m[t].snp_wait    = '0;
      m[t].pinned      = 1'b0;
      m[t].fwd_hold    = 1'b0;
      m[t].fwd_src     = 0;
      m[t].own         = '0;
      m[t].want_age    = 0;
      m[t].ok_age      = 0;
    endfunction

    function bit live(int t);
      return m[t].busy && !m[t].spare;
    endfunction

    function bit head(int t);
      int li;
      li = index_of(m[t].rec.line);
      return m[t].in_cam && chain[li].size() > 0 && chain[li][0] == t;
    endfunction

    function bit blocked(int t);
      return m[t].in_cam && !head(t);
    endfunction

    function bit snoops_done(int t);
      return m[t].snp_left == '0 && m[t].snp_wait == '0;
    endfunction

    function bit data_ready(int t);
      return snoops_done(t) && !m[t].rd_need && !m[t].bank_rd && !m[t].copy_need;
    endfunction

    function bit wr_pend(int t);
      return m[t].wr_need || (m[t].wr_cond && m[t].dirty);
    endfunction

    function bit dpass_pend(int t);
      return m[t].dpass_need || (m[t].dpass_cond && m[t].dirty);
    endfunction

    // Everything of the current plan is done; a cleanup or data pass, if any,
    // goes now, and otherwise the tracker may retire
    function bit work_done(int t);
      return !m[t].in_pipe && !m[t].pass_due && !m[t].retry && !m[t].data_wait && data_ready(t) &&
          !m[t].dat_need && !m[t].rsp_need && !m[t].ack_need && !wr_pend(t) && !m[t].bank_wr;
    endfunction

    function bit pass_req(int t);
      return m[t].busy && m[t].pass_due && !blocked(t);
    endfunction

    function bit fwd_ok(int t);
      return t >= NB_MSHRS && live(t) && m[t].in_cam && m[t].planned && head(t) && !m[t].in_pipe &&
          !m[t].pass_due && !m[t].retry && !m[t].pinned && data_ready(t) && !dpass_pend(t) &&
          (m[t].plan.mem_write || m[t].plan.bank_write ||
           (m[t].plan.mem_write_if_dirty && m[t].dirty));
    endfunction

    function bit ack_expect(int t);
      return live(t) && m[t].ack_need &&
          (m[t].plan.dat_by_hit || m[t].dat_issued ||
           (m[t].rsp_issued && m[t].plan.rsp_op == NB_RSP_UPGRADE_GRANT));
    endfunction

    function bit want_dat(int t);
      return t < NB_MSHRS && live(t) && m[t].dat_need && !m[t].dat_issued && data_ready(t);
    endfunction

    function bit want_rsp(int t);
      return live(t) && m[t].rsp_need && !m[t].rsp_issued && data_ready(t);
    endfunction

    // Memory reads and writes go only from the head of a chain
    function bit want_wr(int t);
      return live(t) && wr_pend(t) && !m[t].wr_issued && data_ready(t) && !blocked(t);
    endfunction

    function bit want_rd(int t);
      return t < NB_MSHRS && live(t) && m[t].rd_need && !m[t].rd_issued && !blocked(t);
    endfunction

    function bit passed(int t);
      return m[t].in_cam && m[t].planned;
    endfunction

    // Place of a tracker created at P4: behind the members that have made
    // their pass, in front of the first one that has not
    function int insert_at(int li);
      int k;
      k = 0;
      while (k < chain[li].size() && passed(chain[li][k])) k++;
      return k;
    endfunction

    function bit want_copy(int t);
      return t < NB_MSHRS && live(t) && m[t].copy_need && !m[t].copy_issued;
    endfunction

    function nb_dat_hdr_t dat_hdr(int t);
      nb_dat_hdr_t hdr;
      hdr       = '0;
      hdr.core  = m[t].rec.core;
      hdr.txn   = m[t].rec.txn;
      hdr.trk   = nb_trk_t'(t);
      hdr.op    = (m[t].rec.op == NB_OP_ATOMIC) ? NB_DAT_ATOMIC : NB_DAT_READ;
      hdr.state = (m[t].plan.grant_m_if_dirty && m[t].dirty) ? NB_MESI_M : m[t].plan.grant;
      hdr.c4    = m[t].plan.grant_c4;
      return hdr;
    endfunction

    function nb_rsp_msg_t rsp(int t);
      nb_rsp_msg_t rsp;
      rsp      = '0;
      rsp.core = m[t].rec.core;
      rsp.txn  = m[t].rec.txn;
      rsp.op   = m[t].plan.rsp_op;
      if (m[t].plan.rsp_op == NB_RSP_UPGRADE_GRANT) begin
        rsp.trk   = nb_trk_t'(t);
        rsp.dirty = m[t].plan.rsp_dirty;
      end
      return rsp;
    endfunction

    function int free_mshrs();
      int n;
      n = 0;
      for (int t = 0; t < NB_MSHRS; t++) if (!m[t].busy) n++;
      return n;
    endfunction

    function int free_wbbs();
      int n;
      n = 0;
      for (int t = NB_MSHRS; t < NB_TRACKERS; t++) if (!m[t].busy) n++;
      return n;
    endfunction

    function bit core_busy(int c);
      for (int t = 0; t < NB_MSHRS; t++) begin
        if (m[t].busy && m[t].rec.src == NB_SRC_CORE && m[t].rec.core == nb_core_t'(c)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int busy_count();
      int n;
      n = 0;
      for (int t = 0; t < NB_TRACKERS; t++) if (m[t].busy) n++;
      return n;
    endfunction
  endclass

  trk_model md = new();
  int       retire_hist;

  // ---------------------------------------------------------------------------
  // Environment knobs and forced stimulus

  int       k_core_req = 30;
  int       k_io_req = 5;
  int       k_wb = 20;
  int       k_notice = 25;
  int       k_grant = 80;
  int       k_squash = 8;
  int       k_repass = 5;
  int       k_spare = 40;
  int       k_p4_alloc = 50;
  int       k_rdy_snp = 70;
  int       k_rdy_rd = 70;
  int       k_rdy_wr = 70;
  int       k_rdy_dat = 70;
  int       k_rdy_rsp = 70;
  int       k_rdy_copy = 70;
  int       k_err = 2;
  int       k_lines = 16;
  int       k_cores = 16;
  int       k_ans_max = 20;
  int       k_rd_max = 40;
  int       k_wr_max = 20;
  int       k_copy_max = 10;
  int       k_ack_max = 12;
  bit       k_random = 1'b1;
  bit       k_draining = 1'b0;
  bit       k_all_miss = 1'b0;
  bit       hold_ack = 1'b0;
  longint   ack_release_at = 0;
  bit       hold_wb_ready = 1'b0;
  bit       hold_wr_done = 1'b0;
  bit       hold_copy_done = 1'b0;

  typedef struct {
    nb_op_source_e   src;
    nb_pipe_opcode_e op;
    int              core;
    int              line;
  } req_t;

  typedef struct {
    bit           valid;
    nb_trk_plan_t plan;
    bit           alloc;
    nb_trk_plan_t alloc_plan;
    int           alloc_line;
  } force_t;

  typedef struct {
    bit has_data;
    bit dirty;
    bit final_shared;
  } answer_force_t;

  req_t          force_req_q        [          $];
  req_t          force_wb_q         [          $];
  force_t        force_plan         [NB_TRACKERS];
  bit            force_answer_valid [NB_TRACKERS];
  answer_force_t force_answer       [NB_TRACKERS];

  // Last tracker picked by each consumer and retirement pool
  int            rr_last            [          8];

  // Logs for the directed checks
  longint        log_alloc_cycle    [NB_TRACKERS];
  longint        log_plan_cycle     [NB_TRACKERS];
  longint        log_retire_cycle   [NB_TRACKERS];
  longint        log_wr_done_cycle  [NB_TRACKERS];
  longint        log_copy_done_cycle[NB_TRACKERS];
  longint        log_aw_cycle       [NB_TRACKERS];
  int            last_alloc_trk;
  int            forced_taken;
  int            last_wb_trk;
  int            cleanup_passes;
  int            snps_sent;
  int            err_injected;
  int            err_seen;
  int            retired_total;
  int            fwd_total;
  int            link_total;
  int            displace_total;
  int            behind_total;
  int            stale_total;
  int            squash_retire_total;
  int            front_retire_total;
  int            rearm_total;
  int            retry_total;
  int            order_window_total;
  int            order_aw_total;
  int            stale_window_total;
  int            stale_lookup_total;

  // Request store per MSHR: the row of its latest allocation, whether that
  // row replaced a different one of an earlier owner, and the allocations
  // since the last reset
  nb_trk_req_t   row_q              [   NB_MSHRS];
  bit            row_seen           [   NB_MSHRS];
  bit            row_reused         [   NB_MSHRS];
  int            taken_since_reset  [   NB_MSHRS];
  int            rec_first_checks;
  int            rec_store_checks;
  int            rec_reuse_checks;
  int            rec_after_reset_checks;
  longint        log_reset_cycle;

  // ---------------------------------------------------------------------------
  // Device queues

  typedef struct {
    longint due;
    int     trk;
    int     aux;
  } ev_t;

  typedef struct {
    longint         due;
    nb_snp_answer_t msg;
  } ans_ev_t;

  ev_t     rd_q     [$];
  ev_t     wr_q     [$];
  ev_t     dat_q    [$];
  ev_t     ack_q    [$];
  ev_t     bank_rd_q[$];
  ev_t     bank_wr_q[$];
  ev_t     copy_q   [$];
  ev_t     ready_q  [$];
  ans_ev_t ans_q    [$];

  // Take the first due event of a queue
  function automatic bit pop_due(ref ev_t q[$], output ev_t ev);
    ev = '{due: 0, trk: 0, aux: 0};
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].due <= cycle) begin
        ev = q[i];
        q.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipe model: slot 0 is P0 of this cycle, slot k is Pk

  typedef struct {
    bit              valid;
    bit              is_alloc;
    int              trk;
    bit              repass;
    nb_pipe_opcode_e op;
    nb_line_addr_t   line;
    bit              spare;
    int              spare_id;
    bit              fwd;
    int              fwd_wbb;
    bit              proceeded;
    bit              forced;
    req_t            req;
  } pop_t;

  pop_t pipe[6];

  function automatic void pop_clear(ref pop_t op);
    op.valid     = 1'b0;
    op.is_alloc  = 1'b0;
    op.trk       = 0;
    op.repass    = 1'b0;
    op.op        = NB_OP_READ_SHARED;
    op.line      = '0;
    op.spare     = 1'b0;
    op.spare_id  = 0;
    op.fwd       = 1'b0;
    op.fwd_wbb   = 0;
    op.proceeded = 1'b0;
    op.forced    = 1'b0;
    op.req       = '{src: NB_SRC_CORE, op: NB_OP_READ_SHARED, core: 0, line: 0};
  endfunction

  // The pipe squashes a P1 operation whose set is in P2 to P5
  function automatic bit set_conflict(nb_line_addr_t line);
    for (int s = 2; s <= 5; s++) begin
      if (pipe[s].valid && pipe[s].proceeded && set_of(pipe[s].line) == set_of(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Plans, in the shapes of the decision table

  function automatic nb_core_mask_t random_mask(int count, int exclude);
    nb_core_mask_t mask;
    mask = '0;
    for (int i = 0; i < 64 && $countones(mask) < count; i++) begin
      int c;
      c = tb_util::rnd(0, k_cores - 1);
      if (c != exclude) mask[c] = 1'b1;
    end
    return mask;
  endfunction

  function automatic void random_own(ref nb_trk_plan_t plan);
    if (tb_util::chance(30)) begin
      plan.own_llc = 1'b1;
      plan.llc_set = nb_llc_set_t'($urandom());
      plan.llc_way = nb_llc_way_t'($urandom());
    end
    if (tb_util::chance(30)) begin
      plan.own_sf = 1'b1;
      plan.sf_set = nb_sf_set_t'($urandom());
      plan.sf_way = nb_sf_way_t'($urandom());
    end
  endfunction

  // A retry is given only while several other trackers are busy, so one of
  // them retires and wakes it. Only a first pass waits for a way, because
  // cleanup and data passes never take a victim.
  function automatic bit may_repass(int t);
    int others;
    others = 0;
    for (int u = 0; u < NB_TRACKERS; u++) if (u != t && md.m[u].busy && !md.m[u].retry) others++;
    return !k_draining && !md.m[t].planned && others >= 3 && tb_util::chance(k_repass);
  endfunction

  function automatic nb_trk_plan_t plan_miss();
    nb_trk_plan_t plan;
    plan              = '0;
    plan.mem_read     = 1'b1;
    plan.send_dat     = 1'b1;
    plan.grant        = NB_MESI_E;
    plan.wait_compack = 1'b1;
    return plan;
  endfunction

  function automatic nb_trk_plan_t plan_forward(int wbb);
    nb_trk_plan_t plan;
    plan              = '0;
    plan.fwd_valid    = 1'b1;
    plan.fwd_wbb      = nb_trk_t'(wbb);
    plan.send_dat     = 1'b1;
    plan.grant        = NB_MESI_E;
    plan.wait_compack = 1'b1;
    return plan;
  endfunction

  function automatic nb_trk_plan_t plan_for(int t, bit was_fwd, int fwd_wbb);
    nb_trk_plan_t plan;
    int           flow;
    plan = '0;
    if (may_repass(t)) begin
      plan.repass = 1'b1;
      return plan;
    end
    if (k_all_miss && t < NB_MSHRS && !(md.m[t].pass_op inside {NB_OP_CLEANUP, NB_OP_DATA_WRITE})) begin
      return plan_miss();
    end
    if (was_fwd && md.m[t].fwd_hold && t < NB_MSHRS && tb_util::chance(85)) begin
      plan = plan_forward(fwd_wbb);
      random_own(plan);
      return plan;
    end
    case (md.m[t].pass_op)
      NB_OP_CLEANUP: begin
      end
      NB_OP_DATA_WRITE: begin
        if (tb_util::chance(50)) plan.bank_write = 1'b1;
        else plan.mem_write = 1'b1;
      end
      NB_OP_WRITE_BACK: begin
        plan.send_rsp = 1'b1;
        plan.rsp_op = NB_RSP_WB_ACK;
        flow = tb_util::rnd(0, 3);
        if (flow == 1 || flow == 2) plan.bank_write = 1'b1;
        if (flow == 3) plan.mem_write = 1'b1;
      end
      NB_OP_EVICT_NOTICE: begin
        plan.send_rsp = 1'b1;
        plan.rsp_op   = NB_RSP_WB_ACK;
      end
      default: begin
        flow              = tb_util::rnd(0, 7);
        plan.grant        = tb_util::chance(50) ? NB_MESI_E : NB_MESI_S;
        plan.grant_c4     = tb_util::chance(30);
        plan.force_poison = tb_util::chance(5);
        case (flow)
          0: begin
            plan.dat_by_hit   = 1'b1;
            plan.wait_compack = 1'b1;
          end
          1: begin
            plan.mem_read     = 1'b1;
            plan.send_dat     = 1'b1;
            plan.wait_compack = 1'b1;
          end
          2: begin
            plan.snoop_targets      = random_mask(1, int'(md.m[t].rec.core));
            plan.snoop_op           = NB_SNP_SHARED;
            plan.snoop_owner        = 1'b1;
            plan.send_dat           = 1'b1;
            plan.grant              = NB_MESI_S;
            plan.mem_write_if_dirty = 1'b1;
            plan.wait_compack       = 1'b1;
          end
          3: begin
            plan.snoop_targets    = random_mask(1, int'(md.m[t].rec.core));
            plan.snoop_op         = NB_SNP_INVALIDATE;
            plan.snoop_owner      = 1'b1;
            plan.send_dat         = 1'b1;
            plan.grant            = NB_MESI_E;
            plan.grant_m_if_dirty = 1'b1;
            plan.wait_compack     = 1'b1;
          end
          4: begin
            plan.snoop_targets = random_mask(tb_util::rnd(1, 5), int'(md.m[t].rec.core));
            plan.snoop_op      = NB_SNP_INVALIDATE;
            if (tb_util::chance(50)) plan.mem_read = 1'b1;
            else plan.bank_read = 1'b1;
            plan.send_dat     = 1'b1;
            plan.grant        = NB_MESI_E;
            plan.wait_compack = 1'b1;
          end
          5: begin
            plan.snoop_targets = tb_util::chance(70) ?
                random_mask(tb_util::rnd(1, 4), int'(md.m[t].rec.core)) : '0;
            plan.snoop_op = NB_SNP_INVALIDATE;
            plan.send_rsp = 1'b1;
            plan.rsp_op = NB_RSP_UPGRADE_GRANT;
            plan.rsp_dirty = tb_util::chance(50);
            plan.wait_compack = 1'b1;
          end
          6: begin
            plan.snoop_targets = random_mask(1, -1);
            plan.snoop_op      = NB_SNP_INVALIDATE;
            plan.snoop_owner   = 1'b1;
            plan.send_dat      = 1'b1;
            plan.grant         = NB_MESI_I;
            plan.data_pass     = 1'b1;
          end
          default: begin
            plan.send_rsp = 1'b1;
            plan.rsp_op   = NB_RSP_ERROR;
          end
        endcase
        if (t >= NB_MSHRS) begin
          plan          = '0;
          plan.send_rsp = 1'b1;
        end
      end
    endcase
    random_own(plan);
    return plan;
  endfunction

  // A dirty LLC victim or a back-invalidation, taken on the spare at P4
  function automatic nb_trk_plan_t victim_plan();
    nb_trk_plan_t plan;
    plan = '0;
    if (tb_util::chance(50)) begin
      plan.bank_read = 1'b1;
      plan.mem_write = 1'b1;
    end else begin
      plan.snoop_targets      = random_mask(tb_util::rnd(1, 6), -1);
      plan.snoop_op           = NB_SNP_INVALIDATE;
      plan.data_pass_if_dirty = 1'b1;
    end
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs at rest

  task automatic drive_idle();
    ing_trk_wbb_alloc         = 1'b0;
    ing_trk_wbb_rec           = '0;
    ing_trk_wbb_ready         = 1'b0;
    ing_trk_wbb_ready_id      = '0;
    ing_trk_snp_answer_valid  = 1'b0;
    ing_trk_snp_answer        = '0;
    ing_trk_ack_valid         = 1'b0;
    ing_trk_ack               = '0;
    ing_trk_snp_query_trk     = '0;
    ing_trk_snp_query_core    = '0;
    arb_trk_pass_grant_p0     = 1'b0;
    arb_trk_pass_id_p0        = '0;
    arb_trk_alloc_p0          = 1'b0;
    arb_trk_alloc_id_p0       = '0;
    arb_trk_alloc_rec_p0      = '0;
    arb_trk_spare_take_p0     = 1'b0;
    arb_trk_spare_id_p0       = '0;
    pipe_all_p1_valid         = 1'b0;
    pipe_all_p1_result        = '0;
    pipe_trk_cam_valid_p1     = 1'b0;
    pipe_trk_cam_line_p1      = '0;
    pipe_trk_cam_id_p1        = '0;
    pipe_trk_upd_valid_p4     = 1'b0;
    pipe_trk_upd_id_p4        = '0;
    pipe_trk_upd_plan_p4      = '0;
    pipe_trk_alloc_valid_p4   = 1'b0;
    pipe_trk_alloc_id_p4      = '0;
    pipe_trk_alloc_rec_p4     = '0;
    pipe_trk_alloc_plan_p4    = '0;
    pipe_trk_spare_free_p4    = 1'b0;
    pipe_trk_spare_free_id_p4 = '0;
    for (int b = 0; b < NB_BANKS; b++) begin
      dat_trk_wr_done_valid[b] = 1'b0;
      dat_trk_wr_done_id[b]    = '0;
    end
    for (int k = 0; k < NB_LB_ARRAYS; k++) begin
      lb_trk_done_valid[k] = 1'b0;
      lb_trk_done[k]       = '0;
    end
    lb_trk_copy_ready      = 1'b0;
    mem_trk_rd_ready       = 1'b0;
    mem_trk_rd_done_valid  = 1'b0;
    mem_trk_rd_done_id     = '0;
    mem_trk_rd_done_err    = 1'b0;
    mem_trk_wr_ready       = 1'b0;
    mem_trk_wr_done_valid  = 1'b0;
    mem_trk_wr_done_id     = '0;
    egr_trk_dat_ready      = 1'b0;
    egr_trk_dat_done_valid = 1'b0;
    egr_trk_dat_done_id    = '0;
    egr_trk_rsp_ready      = 1'b0;
    l2_slice_snp_ready     = 1'b0;
  endtask

  // Expected contents of the registered requests, from the loads seen
  nb_dat_hdr_t exp_dat_hdr;
  logic        exp_dat_poison;
  nb_rsp_msg_t exp_rsp;
  int          exp_wr_trk;
  int          exp_rd_trk;
  int          exp_copy_dst;
  int          exp_copy_src;
  nb_snp_msg_t exp_snp;
  bit          exp_dat_valid;
  bit          exp_rsp_valid;
  bit          exp_wr_valid;
  bit          exp_rd_valid;
  bit          exp_copy_valid;
  bit          exp_snp_valid;

  task automatic model_reset();
    for (int t = 0; t < NB_TRACKERS; t++) begin
      md.clear(t);
      force_plan[t].valid   = 1'b0;
      force_plan[t].alloc   = 1'b0;
      force_answer_valid[t] = 1'b0;
    end
    for (int l = 0; l < Lines; l++) md.chain[l].delete();
    for (int k = 0; k < 8; k++) rr_last[k] = (k == 7) ? NB_MSHRS - 1 : -1;
    for (int s = 0; s < 6; s++) pop_clear(pipe[s]);
    for (int m = 0; m < NB_MSHRS; m++) taken_since_reset[m] = 0;
    rd_q.delete();
    wr_q.delete();
    dat_q.delete();
    ack_q.delete();
    bank_rd_q.delete();
    bank_wr_q.delete();
    copy_q.delete();
    ready_q.delete();
    ans_q.delete();
    retire_hist    = 0;
    err_injected   = 0;
    err_seen       = 0;
    exp_dat_valid  = 1'b0;
    exp_rsp_valid  = 1'b0;
    exp_wr_valid   = 1'b0;
    exp_rd_valid   = 1'b0;
    exp_copy_valid = 1'b0;
    exp_snp_valid  = 1'b0;
  endtask

  bit env_on = 1'b0;

  // Called at a falling edge: the reset takes effect at once, so no input
  // driven in this cycle reaches the DUT
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    repeat (cycles) begin
      @(negedge clk);
      if (slice_l2_snp_valid || trk_egr_dat_valid || trk_egr_rsp_valid || trk_mem_rd_valid ||
          trk_mem_wr_valid || trk_lb_copy_valid || trk_reg_err_valid[0] ||
          trk_reg_err_valid[1]) begin
        tb_util::fail("a valid is high during reset");
      end
      for (int t = 0; t < NB_TRACKERS; t++)
      if (trk_arb_pass_req[t]) tb_util::fail("pass request in reset");
    end
    rst_n = 1'b1;
    log_reset_cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Registered outputs against the model, at the start of every cycle

  task automatic check_outputs();
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (trk_arb_pass_req[t] !== md.pass_req(t)) begin
        tb_util::fail($sformatf(
                      "pass_req[%0d] is %0b, model %0b (due %0b in_cam %0b head %0b)",
                      t,
                      trk_arb_pass_req[t],
                      md.pass_req(
                          t
                      ),
                      md.m[t].pass_due,
                      md.m[t].in_cam,
                      md.head(
                          t
                      )
                      ));
      end
      if (md.pass_req(
              t
          ) && (trk_arb_pass[t].op !== md.m[t].pass_op || trk_arb_pass[t].line !==
                md.m[t].rec.line || trk_arb_pass[t].in_cam !== md.m[t].in_cam)) begin
        tb_util::fail($sformatf(
                      "pass of %0d is %p, model op %0d", t, trk_arb_pass[t], md.m[t].pass_op));
      end
      if (trk_pipe_own[t] !== md.m[t].own) tb_util::fail($sformatf("ways owned by %0d differ", t));
    end

    // Allocation views
    for (int t = 0; t < NB_MSHRS; t++) begin
      if (trk_arb_mshr_free[t] !== !md.m[t].busy)
        tb_util::fail($sformatf("mshr_free[%0d] differs", t));
    end
    if (int'(trk_arb_mshr_free_cnt) != md.free_mshrs()) begin
      tb_util::fail($sformatf("mshr_free_cnt %0d, model %0d", trk_arb_mshr_free_cnt, md.free_mshrs()
                    ));
    end
    for (int c = 0; c < NB_CORES; c++) begin
      if (trk_arb_core_busy[c] !== md.core_busy(c))
        tb_util::fail($sformatf("core_busy[%0d] differs", c));
    end
    begin
      int lowest;
      int highest;
      lowest  = -1;
      highest = -1;
      for (int t = NB_MSHRS; t < NB_TRACKERS; t++) begin
        if (!md.m[t].busy) begin
          if (lowest < 0) lowest = t;
          highest = t;
        end
      end
      if (trk_ing_wbb_avail !== (md.free_wbbs() > NB_WBB_RESERVE))
        tb_util::fail("wbb_avail differs");
      if (trk_arb_spare_avail !== (md.free_wbbs() > 0)) tb_util::fail("spare_avail differs");
      if (trk_ing_wbb_avail && int'(trk_ing_wbb_id) != lowest) tb_util::fail("wbb_id differs");
      if (trk_arb_spare_avail && int'(trk_arb_spare_id) != highest)
        tb_util::fail("spare_id differs");
    end

    // Requests loaded in the cycle before, or still waiting for ready
    if (exp_dat_valid !== trk_egr_dat_valid ||
        (exp_dat_valid && (trk_egr_dat_hdr !== exp_dat_hdr ||
                           trk_egr_dat_poison !== exp_dat_poison))) begin
      tb_util::fail($sformatf(
                    "DAT %0b %p, expected %0b %p",
                    trk_egr_dat_valid,
                    trk_egr_dat_hdr,
                    exp_dat_valid,
                    exp_dat_hdr
                    ));
    end
    if (exp_rsp_valid !== trk_egr_rsp_valid || (exp_rsp_valid && trk_egr_rsp !== exp_rsp)) begin
      tb_util::fail(
          $sformatf(
          "RSP %0b %p, expected %0b %p", trk_egr_rsp_valid, trk_egr_rsp, exp_rsp_valid, exp_rsp));
    end
    if (exp_wr_valid !== trk_mem_wr_valid ||
        (exp_wr_valid && (int'(trk_mem_wr.trk) != exp_wr_trk ||
                          trk_mem_wr.line !== md.m[exp_wr_trk].rec.line))) begin
      tb_util::fail("memory write request differs");
    end
    if (exp_rd_valid !== trk_mem_rd_valid ||
        (exp_rd_valid && (int'(trk_mem_rd.trk) != exp_rd_trk ||
                          trk_mem_rd.line !== md.m[exp_rd_trk].rec.line))) begin
      tb_util::fail("memory read request differs");
    end
    if (exp_copy_valid !== trk_lb_copy_valid ||
        (exp_copy_valid && (int'(trk_lb_copy_dst) != exp_copy_dst ||
                            int'(trk_lb_copy_src) != exp_copy_src))) begin
      tb_util::fail("copy request differs");
    end
    if (exp_snp_valid !== slice_l2_snp_valid || (exp_snp_valid && slice_l2_snp_msg !== exp_snp)) begin
      tb_util::fail($sformatf(
                    "SNP %0b %p, expected %0b %p",
                    slice_l2_snp_valid,
                    slice_l2_snp_msg,
                    exp_snp_valid,
                    exp_snp
                    ));
    end

    for (int source = 0; source < NB_TRK_ERR_SOURCES; source++) begin
      if (trk_reg_err_valid[source]) begin
        err_seen++;
        if (trk_reg_err[source].kind != NB_ERR_PROTOCOL)
          tb_util::fail("error kind is not protocol");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the environment: what each unit does this cycle

  pop_t           p0;
  bit             ing_alloc_now;
  nb_trk_rec_t    ing_rec_now;
  int             ing_id_now;
  bit             ready_now;
  int             ready_id_now;
  bit             ans_now;
  nb_snp_answer_t ans_msg_now;
  bit             ans_bogus;
  bit             ack_now;
  nb_ack_msg_t    ack_msg_now;
  bit             ack_bogus;
  bit             rd_done_now;
  int             rd_done_id_now;
  bit             wr_done_now;
  int             wr_done_id_now;
  bit             dat_done_now;
  int             dat_done_id_now;
  bit             bank_wr_now       [    NB_BANKS];
  int             bank_wr_id_now    [    NB_BANKS];
  bit             lb_now            [NB_LB_ARRAYS];
  int             lb_id_now         [NB_LB_ARRAYS];
  bit             lb_copy_now       [NB_LB_ARRAYS];
  bit             p1_now;
  nb_p1_outcome_e p1_outcome_now;
  bit             p1_fwd_now;
  int             p1_tail_now;
  bit             upd_now;
  int             upd_id_now;
  nb_trk_plan_t   upd_plan_now;
  bit             alloc_now;
  int             alloc_id_now;
  nb_trk_rec_t    alloc_rec_now;
  nb_trk_plan_t   alloc_plan_now;
  bit             spare_free_now;
  int             spare_free_id_now;
  int             query_trk;

  function automatic nb_trk_req_t row_of(nb_trk_rec_t rec);
    return '{
        part: rec.part,
        stash: rec.stash,
        maint_inval: rec.maint_inval,
        amo_reserved: rec.amo_reserved,
        amo_misaligned: rec.amo_misaligned
    };
  endfunction

  function automatic void note_row(int t, nb_trk_rec_t rec);
    if (t >= NB_MSHRS) return;
    row_reused[t] = row_seen[t] && row_q[t] != row_of(rec);
    row_q[t]      = row_of(rec);
    row_seen[t]   = 1'b1;
    taken_since_reset[t]++;
  endfunction

  // The pipe's view of a tracker's record
  function automatic nb_pipe_rec_t pipe_rec_of(int t);
    nb_pipe_rec_t want;
    nb_trk_rec_t  rec;
    rec                 = md.m[t].rec;
    want                = '0;
    want.op             = rec.op;
    want.core           = rec.core;
    want.txn            = rec.txn;
    want.part           = rec.part;
    if (t < NB_MSHRS) begin
      want.stash          = rec.stash;
      want.maint          = rec.op == NB_OP_MAINT_LINE;
      want.maint_inval    = rec.maint_inval;
      want.amo_reserved   = rec.amo_reserved;
      want.amo_misaligned = rec.amo_misaligned;
      want.cleanup_core   = md.m[t].cleanup_core;
    end else begin
      want.cls   = rec.cls;
      want.dead  = rec.dead;
      want.dirty = rec.dirty;
      want.maint = rec.maint;
    end
    return want;
  endfunction
  int             query_core;

  // Request-store fields of the next core record, when a directed case sets them
  bit          force_row_valid = 1'b0;
  nb_trk_req_t force_row;

  function automatic nb_trk_rec_t core_rec(req_t req);
    nb_trk_rec_t rec;
    rec       = '0;
    rec.op    = req.op;
    rec.src   = req.src;
    rec.core  = nb_core_t'(req.core);
    rec.txn   = nb_txn_t'($urandom());
    rec.line  = line_of(req.line);
    rec.part  = nb_part_t'($urandom());
    rec.stash = 1'($urandom());
    if (req.op == NB_OP_ATOMIC) begin
      rec.amo_reserved   = tb_util::chance(20);
      rec.amo_misaligned = tb_util::chance(20);
      rec.amo_beat       = 1'($urandom());
    end
    if (force_row_valid) begin
      rec.part           = force_row.part;
      rec.stash          = force_row.stash;
      rec.maint_inval    = force_row.maint_inval;
      rec.amo_reserved   = force_row.amo_reserved;
      rec.amo_misaligned = force_row.amo_misaligned;
    end
    return rec;
  endfunction

  // Core c may take an MSHR when it holds none, or when more are free than
  // there are cores holding none
  function automatic bit quota_ok(int core);
    int idle;
    idle = 0;
    for (int c = 0; c < NB_CORES; c++) if (!trk_arb_core_busy[c]) idle++;
    return !trk_arb_core_busy[core] || int'(trk_arb_mshr_free_cnt) > idle;
  endfunction

  task automatic decide_p0();
    int   candidates[$];
    bit   have_req;
    req_t req;
    pop_clear(p0);
    for (int t = 0; t < NB_TRACKERS; t++) if (trk_arb_pass_req[t]) candidates.push_back(t);

    if (candidates.size() > 0 && (!k_random || tb_util::chance(k_grant))) begin
      int t;
      t                     = candidates[tb_util::rnd(0, candidates.size()-1)];
      p0.valid              = 1'b1;
      p0.trk                = t;
      p0.repass             = trk_arb_pass[t].in_cam;
      p0.op                 = trk_arb_pass[t].op;
      p0.line               = trk_arb_pass[t].line;
      arb_trk_pass_grant_p0 = 1'b1;
      arb_trk_pass_id_p0    = nb_trk_t'(t);
    end else begin
      have_req = 1'b0;
      req      = '{src: NB_SRC_CORE, op: NB_OP_READ_SHARED, core: 0, line: 0};
      if (force_req_q.size() > 0) begin
        // One forced request at a time, so a squashed one keeps its place
        req      = force_req_q[0];
        have_req = !pipe[1].forced;
      end else if (k_random && !k_draining && tb_util::chance(k_core_req)) begin
        int pick;
        pick = tb_util::rnd(0, 99);
        req.src = tb_util::chance(k_io_req) ? NB_SRC_IO : NB_SRC_CORE;
        req.op   = pick < 35 ? NB_OP_READ_SHARED : pick < 65 ? NB_OP_READ_UNIQUE :
                   pick < 85 ? NB_OP_UPGRADE : NB_OP_ATOMIC;
        req.core = tb_util::rnd(0, k_cores - 1);
        req.line = tb_util::rnd(0, k_lines - 1);
        have_req = 1'b1;
      end
      if (have_req && trk_arb_mshr_free_cnt != 0 && (req.src != NB_SRC_CORE || quota_ok(
              req.core
          ))) begin
        int mshr;
        mshr = -1;
        for (int t = NB_MSHRS - 1; t >= 0; t--) if (trk_arb_mshr_free[t]) mshr = t;
        if (force_req_q.size() > 0) begin
          void'(force_req_q.pop_front());
          p0.forced = 1'b1;
          p0.req    = req;
        end
        p0.valid             = 1'b1;
        p0.is_alloc          = 1'b1;
        p0.trk               = mshr;
        p0.op                = req.op;
        p0.line              = line_of(req.line);
        arb_trk_alloc_p0     = 1'b1;
        arb_trk_alloc_id_p0  = nb_trk_t'(mshr);
        arb_trk_alloc_rec_p0 = core_rec(req);
      end
    end
    if (p0.valid && trk_arb_spare_avail && tb_util::chance(
            k_spare
        ) && !(p0.op inside {NB_OP_CLEANUP, NB_OP_EVICT_NOTICE})) begin
      p0.spare              = 1'b1;
      p0.spare_id           = int'(trk_arb_spare_id);
      arb_trk_spare_take_p0 = 1'b1;
      arb_trk_spare_id_p0   = trk_arb_spare_id;
    end
  endtask

  task automatic decide_ingress();
    req_t req;
    bit   have;
    ev_t  ev;
    have          = 1'b0;
    ing_alloc_now = 1'b0;
    req           = '{src: NB_SRC_TRACKER, op: NB_OP_WRITE_BACK, core: 0, line: 0};
    if (force_wb_q.size() > 0) begin
      req  = force_wb_q[0];
      have = 1'b1;
    end else if (k_random && !k_draining && tb_util::chance(k_wb)) begin
      req.op   = tb_util::chance(k_notice) ? NB_OP_EVICT_NOTICE : NB_OP_WRITE_BACK;
      req.src  = NB_SRC_TRACKER;
      req.core = tb_util::rnd(0, k_cores - 1);
      req.line = tb_util::rnd(0, k_lines - 1);
      have     = 1'b1;
    end
    if (have && trk_ing_wbb_avail) begin
      if (force_wb_q.size() > 0) void'(force_wb_q.pop_front());
      ing_alloc_now     = 1'b1;
      ing_id_now        = int'(trk_ing_wbb_id);
      ing_rec_now       = '0;
      ing_rec_now.op    = req.op;
      ing_rec_now.src   = NB_SRC_TRACKER;
      ing_rec_now.core  = nb_core_t'(req.core);
      ing_rec_now.txn   = nb_txn_t'($urandom());
      ing_rec_now.line  = line_of(req.line);
      ing_rec_now.part  = nb_part_t'($urandom());
      ing_rec_now.cls   = NB_CLASS_C2;
      ing_rec_now.dead  = 1'($urandom());
      ing_rec_now.dirty = req.op == NB_OP_WRITE_BACK;
      ing_trk_wbb_alloc = 1'b1;
      ing_trk_wbb_rec   = ing_rec_now;
      last_wb_trk       = ing_id_now;
    end

    // Data complete a few cycles after the first flit
    ready_now = 1'b0;
    if (!hold_wb_ready && pop_due(ready_q, ev)) begin
      ready_now            = 1'b1;
      ready_id_now         = ev.trk;
      ing_trk_wbb_ready    = 1'b1;
      ing_trk_wbb_ready_id = nb_trk_t'(ev.trk);
    end
  endtask

  task automatic decide_answers();
    ev_t ev;
    ans_now   = 1'b0;
    ans_bogus = 1'b0;
    for (int i = 0; i < ans_q.size(); i++) begin
      if (ans_q[i].due <= cycle) begin
        ans_now     = 1'b1;
        ans_msg_now = ans_q[i].msg;
        ans_q.delete(i);
        break;
      end
    end
    if (!ans_now && k_err > 0 && tb_util::chance(k_err)) begin
      // A stray answer: a tracker that waits for nothing from that core
      int t;
      int c;
      t = tb_util::rnd(0, NB_TRACKERS + 7);
      c = tb_util::rnd(0, NB_CORES - 1);
      if (t >= NB_TRACKERS || !md.m[t].snp_wait[c]) begin
        ans_now              = 1'b1;
        ans_bogus            = 1'b1;
        ans_msg_now          = '0;
        ans_msg_now.trk      = nb_trk_t'(t);
        ans_msg_now.core     = nb_core_t'(c);
        ans_msg_now.has_data = tb_util::chance(50);
        err_injected++;
      end
    end
    if (ans_now) begin
      ing_trk_snp_answer_valid = 1'b1;
      ing_trk_snp_answer       = ans_msg_now;
    end

    ack_now   = 1'b0;
    ack_bogus = 1'b0;
    if ((!hold_ack || (ack_release_at != 0 && cycle >= ack_release_at)) && pop_due(ack_q, ev)) begin
      ack_now          = 1'b1;
      ack_msg_now.trk  = nb_trk_t'(ev.trk);
      ack_msg_now.core = nb_core_t'(ev.aux);
    end else if (k_err > 0 && tb_util::chance(k_err)) begin
      int t;
      t                = tb_util::rnd(0, NB_TRACKERS + 7);
      ack_now          = 1'b1;
      ack_msg_now.trk  = nb_trk_t'(t);
      ack_msg_now.core = nb_core_t'($urandom());
      if (t < NB_TRACKERS && md.ack_expect(t)) ack_msg_now.core = md.m[t].rec.core + 4'd1;
    end
    // A CompAck the model does not expect, scheduled or stray, is an error
    if (ack_now) begin
      int t;
      t = int'(ack_msg_now.trk);
      if (t >= NB_TRACKERS || !md.ack_expect(t) || md.m[t].rec.core != ack_msg_now.core) begin
        ack_bogus = 1'b1;
        err_injected++;
      end
      ing_trk_ack_valid = 1'b1;
      ing_trk_ack       = ack_msg_now;
    end
  endtask

  task automatic decide_devices();
    ev_t ev;
    rd_done_now = 1'b0;
    if (pop_due(rd_q, ev)) begin
      rd_done_now           = 1'b1;
      rd_done_id_now        = ev.trk;
      mem_trk_rd_done_valid = 1'b1;
      mem_trk_rd_done_id    = nb_trk_t'(ev.trk);
      mem_trk_rd_done_err   = tb_util::chance(10);
    end
    wr_done_now = 1'b0;
    if (!hold_wr_done && pop_due(wr_q, ev)) begin
      wr_done_now           = 1'b1;
      wr_done_id_now        = ev.trk;
      mem_trk_wr_done_valid = 1'b1;
      mem_trk_wr_done_id    = nb_trk_t'(ev.trk);
    end
    dat_done_now = 1'b0;
    if (pop_due(dat_q, ev)) begin
      dat_done_now           = 1'b1;
      dat_done_id_now        = ev.trk;
      egr_trk_dat_done_valid = 1'b1;
      egr_trk_dat_done_id    = nb_trk_t'(ev.trk);
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      bank_wr_now[b] = 1'b0;
      if (tb_util::chance(60) && pop_due(bank_wr_q, ev)) begin
        bank_wr_now[b]           = 1'b1;
        bank_wr_id_now[b]        = ev.trk;
        dat_trk_wr_done_valid[b] = 1'b1;
        dat_trk_wr_done_id[b]    = nb_trk_t'(ev.trk);
      end
    end
    for (int k = 0; k < NB_LB_ARRAYS; k++) begin
      lb_now[k]      = 1'b0;
      lb_copy_now[k] = 1'b0;
      if (!hold_copy_done && tb_util::chance(50) && pop_due(copy_q, ev)) begin
        lb_now[k]            = 1'b1;
        lb_copy_now[k]       = 1'b1;
        lb_id_now[k]         = ev.trk;
        lb_trk_done_valid[k] = 1'b1;
        lb_trk_done[k]       = '{trk: nb_trk_t'(ev.trk), src: NB_LB_SRC_COPY, poison: 1'b0};
      end else if (tb_util::chance(60) && pop_due(bank_rd_q, ev)) begin
        lb_now[k] = 1'b1;
        lb_id_now[k] = ev.trk;
        lb_trk_done_valid[k] = 1'b1;
        lb_trk_done[k] = '{trk: nb_trk_t'(ev.trk), src: NB_LB_SRC_BANK, poison: 1'($urandom())};
      end
    end

    l2_slice_snp_ready     = tb_util::chance(k_rdy_snp);
    mem_trk_rd_ready       = tb_util::chance(k_rdy_rd);
    mem_trk_wr_ready       = tb_util::chance(k_rdy_wr);
    egr_trk_dat_ready      = tb_util::chance(k_rdy_dat);
    egr_trk_rsp_ready      = tb_util::chance(k_rdy_rsp);
    lb_trk_copy_ready      = tb_util::chance(k_rdy_copy);

    // Probe of the snoop query
    query_trk              = tb_util::rnd(0, NB_TRACKERS - 1);
    query_core             = tb_util::rnd(0, NB_CORES - 1);
    ing_trk_snp_query_trk  = nb_trk_t'(query_trk);
    ing_trk_snp_query_core = nb_core_t'(query_core);
  endtask

  // P4: the plan of the pass, and what becomes of its spare
  task automatic decide_p4();
    pop_t op;
    op             = pipe[4];
    upd_now        = 1'b0;
    alloc_now      = 1'b0;
    spare_free_now = 1'b0;
    if (!(op.valid && op.proceeded)) return;
    upd_now    = 1'b1;
    upd_id_now = op.trk;
    if (force_plan[op.trk].valid) begin
      upd_plan_now = force_plan[op.trk].plan;
      force_plan[op.trk].valid = 1'b0;
    end else begin
      upd_plan_now = plan_for(op.trk, op.fwd, op.fwd_wbb);
    end
    pipe_trk_upd_valid_p4 = 1'b1;
    pipe_trk_upd_id_p4    = nb_trk_t'(op.trk);
    pipe_trk_upd_plan_p4  = upd_plan_now;
    if (!op.spare) return;
    if (force_plan[op.trk].alloc || (k_random && !upd_plan_now.repass && tb_util::chance(
            k_p4_alloc
        ))) begin
      int li;
      alloc_now    = 1'b1;
      alloc_id_now = op.spare_id;
      if (force_plan[op.trk].alloc) begin
        li                       = force_plan[op.trk].alloc_line;
        alloc_plan_now           = force_plan[op.trk].alloc_plan;
        force_plan[op.trk].alloc = 1'b0;
      end else begin
        // The victim shares the creator's set, so a P1 operation on it is
        // squashed while the creator is in P2 to P5
        li = (tb_util::rnd(0, (k_lines - 1) / 8) * 8 + set_of(op.line)) % Lines;
        if (line_of(li) == op.line) li = (li + 8) % Lines;
        alloc_plan_now = victim_plan();
      end
      alloc_rec_now           = '0;
      alloc_rec_now.op        = NB_OP_WRITE_BACK;
      alloc_rec_now.src       = NB_SRC_TRACKER;
      alloc_rec_now.line      = line_of(li);
      alloc_rec_now.core      = nb_core_t'($urandom());
      alloc_rec_now.txn       = nb_txn_t'($urandom());
      pipe_trk_alloc_valid_p4 = 1'b1;
      pipe_trk_alloc_id_p4    = nb_trk_t'(op.spare_id);
      pipe_trk_alloc_rec_p4   = alloc_rec_now;
      pipe_trk_alloc_plan_p4  = alloc_plan_now;
    end else begin
      spare_free_now            = 1'b1;
      spare_free_id_now         = op.spare_id;
      pipe_trk_spare_free_p4    = 1'b1;
      pipe_trk_spare_free_id_p4 = nb_trk_t'(op.spare_id);
    end
  endtask

  // P1: CAM lookup, answer check and outcome
  task automatic decide_p1();
    pop_t op;
    int   li;
    bit   exp_hit;
    int   exp_tail;
    bit   exp_fwd;
    op     = pipe[1];
    p1_now = 1'b0;
    if (!op.valid) return;
    p1_now   = 1'b1;
    li       = md.index_of(op.line);
    exp_hit  = 1'b0;
    exp_tail = 0;
    foreach (md.chain[li][i]) if (md.chain[li][i] != op.trk) exp_hit = 1'b1;
    if (md.chain[li].size() > 0 && md.chain[li][md.chain[li].size()-1] != op.trk) begin
      exp_tail = md.chain[li][md.chain[li].size()-1];
    end
    exp_fwd = exp_hit && md.chain[li].size() > 0 && md.chain[li][md.chain[li].size()-1] != op.trk &&
              md.fwd_ok(exp_tail);

    pipe_trk_cam_valid_p1 = 1'b1;
    pipe_trk_cam_line_p1 = op.line;
    pipe_trk_cam_id_p1 = nb_trk_t'(op.trk);
    #1;
    if (trk_pipe_cam_hit_p1 !== exp_hit ||
        (exp_hit && int'(trk_pipe_cam_tail_p1) != exp_tail) ||
        trk_pipe_cam_fwd_p1 !== exp_fwd) begin
      tb_util::fail($sformatf(
                    "CAM for %0d on line %0d: hit %0b tail %0d fwd %0b, model %0b %0d %0b",
                    op.trk,
                    li,
                    trk_pipe_cam_hit_p1,
                    trk_pipe_cam_tail_p1,
                    trk_pipe_cam_fwd_p1,
                    exp_hit,
                    exp_tail,
                    exp_fwd
                    ));
    end

    // A pass of a tracker that no longer heads its chain is flagged stale
    if (trk_pipe_stale_p1 !== (!op.is_alloc && md.blocked(op.trk))) begin
      tb_util::fail($sformatf("P1 stale flag %0b for %0d, model %0b", trk_pipe_stale_p1, op.trk,
                              !op.is_alloc && md.blocked(op.trk)));
    end

    if (!op.repass && stale_source(li) >= 0 && exp_tail != stale_source(li)) stale_lookup_total++;

    p1_fwd_now  = 1'b0;
    p1_tail_now = exp_tail;
    if (op.repass && trk_pipe_stale_p1) begin
      p1_outcome_now = NB_P1_SQUASH;
      stale_total++;
    end else if (set_conflict(op.line) || (k_random && tb_util::chance(k_squash))) begin
      p1_outcome_now = NB_P1_SQUASH;
    end else if (op.repass) begin
      p1_outcome_now = NB_P1_PROCEED;
    end else if (exp_hit && exp_fwd) begin
      p1_outcome_now = NB_P1_PROCEED;
      p1_fwd_now     = 1'b1;
    end else if (exp_hit) begin
      p1_outcome_now = NB_P1_LINK;
    end else begin
      p1_outcome_now = NB_P1_PROCEED;
    end
    pipe_all_p1_valid                 = 1'b1;
    pipe_all_p1_result                = '0;
    pipe_all_p1_result.outcome        = p1_outcome_now;
    pipe_all_p1_result.fwd            = p1_fwd_now;
    pipe_all_p1_result.fwd_wbb        = nb_trk_t'(exp_tail);
    pipe_all_p1_result.tail           = nb_trk_t'(exp_tail);
    pipe_all_p1_result.op.op          = op.op;
    pipe_all_p1_result.op.src         = op.is_alloc ? NB_SRC_CORE : NB_SRC_TRACKER;
    pipe_all_p1_result.op.repass      = op.repass;
    pipe_all_p1_result.op.trk         = nb_trk_t'(op.trk);
    pipe_all_p1_result.op.line        = op.line;
    pipe_all_p1_result.op.spare_valid = op.spare;
    pipe_all_p1_result.op.spare_wbb   = nb_trk_t'(op.spare_id);
  endtask

  // ---------------------------------------------------------------------------
  // DUT decisions of this cycle, checked against the model before it moves

  bit retire_now[NB_TRACKERS];
  bit any_retire_now;

  // Every consumer and both retirement pools pick round robin: the pick is
  // the first tracker that asks after the one picked last time
  function automatic void fair(int kind, nb_trk_vec_t want, nb_trk_vec_t load, int first, int last,
                               string what);
    int expected;
    int picked;
    if (load == '0) return;
    expected = -1;
    picked   = -1;
    for (int t = last; t >= first; t--) begin
      if (want[t] && t > rr_last[kind]) expected = t;
      if (load[t]) picked = t;
    end
    if (expected < 0) begin
      for (int t = last; t >= first; t--) if (want[t]) expected = t;
    end
    if ($countones(load) != 1 || picked != expected) begin
      tb_util::fail(
          $sformatf(
          "%s: picked %0d, round robin after %0d gives %0d", what, picked, rr_last[kind], expected
          ));
    end
    rr_last[kind] = picked;
  endfunction

  task automatic check_decisions();
    nb_trk_vec_t mshr_mask;
    nb_trk_vec_t can_retire;
    nb_trk_vec_t want_dat;
    nb_trk_vec_t want_rsp;
    nb_trk_vec_t want_wr;
    nb_trk_vec_t want_rd;
    nb_trk_vec_t want_copy;
    nb_trk_vec_t want_snp;
    nb_trk_vec_t retire_vec;
    nb_trk_vec_t dat_load;
    nb_trk_vec_t rsp_load;
    nb_trk_vec_t wr_load;
    nb_trk_vec_t rd_load;
    nb_trk_vec_t copy_load;
    int          p1_line;
    mshr_mask      = nb_trk_vec_t'({NB_MSHRS{1'b1}});
    retire_vec     = u_dut.retire;
    dat_load       = u_dut.ev_dat_load;
    rsp_load       = u_dut.ev_rsp_load;
    wr_load        = u_dut.ev_wr_load;
    rd_load        = u_dut.ev_rd_load;
    copy_load      = u_dut.ev_copy_load;
    // A squashed lookup joins no chain, so it holds nobody back
    p1_line        = (pipe[1].valid && p1_outcome_now != NB_P1_SQUASH) ? md.index_of(pipe[1].line) : -1;
    any_retire_now = 1'b0;
    exp_dat_valid  = trk_egr_dat_valid && !egr_trk_dat_ready;
    exp_rsp_valid  = trk_egr_rsp_valid && !egr_trk_rsp_ready;
    exp_wr_valid   = trk_mem_wr_valid && !mem_trk_wr_ready;
    exp_rd_valid   = trk_mem_rd_valid && !mem_trk_rd_ready;
    exp_copy_valid = trk_lb_copy_valid && !lb_trk_copy_ready;
    exp_snp_valid  = slice_l2_snp_valid && !l2_slice_snp_ready;

    for (int t = 0; t < NB_TRACKERS; t++) begin
      bit ok;
      bit work;
      bit head;
      retire_now[t] = retire_vec[t];
      work = md.work_done(t);
      head = md.head(t);
      ok = md.live(t) && md.m[t].in_cam && work && !md.m[t].cleanup && !md.dpass_pend(t) && head &&
          !md.m[t].pinned && !md.m[t].fwd_hold &&
          !(md.index_of(md.m[t].rec.line) == p1_line && t != pipe[1].trk);
      can_retire[t] = ok;
      if (retire_vec[t] && !ok) begin
        tb_util::fail($sformatf(
                      "tracker %0d retires too early (work %0b head %0b pinned %0b)",
                      t,
                      work,
                      head,
                      md.m[t].pinned
                      ));
      end
      if (retire_vec[t]) any_retire_now = 1'b1;
      if (retire_vec[t] && pipe[1].valid && p1_outcome_now == NB_P1_SQUASH && t != pipe[1].trk &&
          md.index_of(md.m[t].rec.line) == md.index_of(pipe[1].line)) begin
        squash_retire_total++;
      end
      md.m[t].ok_age = (ok && !retire_vec[t]) ? md.m[t].ok_age + 1 : 0;
      if (md.m[t].ok_age == 200) begin
        tb_util::fail($sformatf("tracker %0d could retire for 200 cycles", t));
      end

      want_dat[t]  = md.want_dat(t);
      want_rsp[t]  = md.want_rsp(t);
      want_wr[t]   = md.want_wr(t);
      want_rd[t]   = md.want_rd(t);
      want_copy[t] = md.want_copy(t);
      want_snp[t]  = md.m[t].snp_left != '0;
      if (dat_load[t]) begin
        if (!want_dat[t]) tb_util::fail($sformatf("DAT loaded for %0d, which does not ask", t));
        exp_dat_valid  = 1'b1;
        exp_dat_hdr    = md.dat_hdr(t);
        exp_dat_poison = md.m[t].plan.force_poison;
      end
      if (rsp_load[t]) begin
        if (!want_rsp[t]) tb_util::fail($sformatf("RSP loaded for %0d, which does not ask", t));
        exp_rsp_valid = 1'b1;
        exp_rsp       = md.rsp(t);
      end
      if (wr_load[t]) begin
        if (!want_wr[t]) tb_util::fail($sformatf("write loaded for %0d, which does not ask", t));
        exp_wr_valid = 1'b1;
        exp_wr_trk   = t;
      end
      if (rd_load[t]) begin
        if (!want_rd[t]) tb_util::fail($sformatf("read loaded for %0d, which does not ask", t));
        exp_rd_valid = 1'b1;
        exp_rd_trk   = t;
      end
      if (copy_load[t]) begin
        if (!want_copy[t]) tb_util::fail($sformatf("copy loaded for %0d, which does not ask", t));
        exp_copy_valid = 1'b1;
        exp_copy_dst   = t;
        exp_copy_src   = int'(md.m[t].plan.fwd_wbb);
      end
      if (want_dat[t] || want_rsp[t] || want_wr[t] || want_rd[t] || want_copy[t] || want_snp[t]) begin
        md.m[t].want_age++;
        if (md.m[t].want_age == WantLimit) begin
          tb_util::fail($sformatf("tracker %0d waits %0d cycles for a consumer", t, WantLimit));
        end
      end else begin
        md.m[t].want_age = 0;
      end
    end

    fair(0, want_dat, dat_load, 0, NB_MSHRS - 1, "DAT");
    fair(1, want_rsp, rsp_load, 0, NB_TRACKERS - 1, "RSP");
    fair(2, want_wr, wr_load, 0, NB_TRACKERS - 1, "memory write");
    fair(3, want_rd, rd_load, 0, NB_MSHRS - 1, "memory read");
    fair(4, want_copy, copy_load, 0, NB_MSHRS - 1, "copy");
    fair(5, want_snp, u_dut.ev_snp_sent, 0, NB_TRACKERS - 1, "SNP");
    fair(6, can_retire, retire_vec & mshr_mask, 0, NB_MSHRS - 1, "MSHR retirement");
    fair(7, can_retire, retire_vec & ~mshr_mask, NB_MSHRS, NB_TRACKERS - 1, "WBB retirement");

    if (u_dut.snp_sent_valid) begin
      int t;
      int c;
      t = int'(u_dut.snp_sent_id);
      c = int'(u_dut.snp_sent_core);
      if (!md.m[t].snp_left[c])
        tb_util::fail($sformatf("SNP to core %0d for %0d, not in its targets", c, t));
      exp_snp_valid = 1'b1;
      exp_snp = '{
          core: nb_core_t'(c),
          trk: nb_trk_t'(t),
          op: md.m[t].plan.snoop_op,
          line: md.m[t].rec.line
      };
    end

    // Record of the P1 operation: a first pass takes the row written in its
    // own allocation cycle, a later pass of an MSHR reads the request store
    if (pipe[1].valid) begin
      nb_pipe_rec_t want;
      int           t;
      t    = pipe[1].trk;
      want = pipe_rec_of(t);
      if (trk_pipe_rec_p1 !== want) begin
        tb_util::fail($sformatf("P1 record of %0d is %h, expected %h", t, trk_pipe_rec_p1, want));
      end
      if (pipe[1].is_alloc) rec_first_checks++;
      else if (t < NB_MSHRS) rec_store_checks++;
      if (t < NB_MSHRS && !pipe[1].is_alloc && row_reused[t]) rec_reuse_checks++;
      if (t < NB_MSHRS && taken_since_reset[t] <= 1) rec_after_reset_checks++;
    end else if (trk_pipe_rec_p1 !== '0) begin
      tb_util::fail("P1 record without an operation");
    end
    if (trk_ing_snp_query_expected !== md.m[query_trk].snp_wait[query_core] ||
        trk_ing_snp_query_data !== (md.m[query_trk].snp_wait[query_core] &&
                                    (md.m[query_trk].plan.snoop_owner || query_trk >= NB_MSHRS))) begin
      tb_util::fail("snoop query differs");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model update with the events of this cycle

  function automatic void m_plan_load(int t, nb_trk_plan_t plan, bit recent);
    if (md.m[t].fwd_hold && !plan.fwd_valid) begin
      md.m[md.m[t].fwd_src].pinned = 1'b0;
      md.m[t].fwd_hold             = 1'b0;
    end
    md.m[t].plan    = plan;
    md.m[t].planned = !plan.repass;
    md.m[t].retry   = plan.repass && !recent;
    if (plan.repass && recent) md.m[t].pass_due = 1'b1;
    if (plan.repass) retry_total++;
    md.m[t].rd_need     = t < NB_MSHRS && plan.mem_read;
    md.m[t].rd_issued   = 1'b0;
    md.m[t].bank_rd     = plan.bank_read;
    md.m[t].copy_need   = t < NB_MSHRS && plan.fwd_valid;
    md.m[t].copy_issued = 1'b0;
    md.m[t].dat_need    = t < NB_MSHRS && plan.send_dat;
    md.m[t].dat_issued  = 1'b0;
    md.m[t].rsp_need    = plan.send_rsp;
    md.m[t].rsp_issued  = 1'b0;
    md.m[t].ack_need    = plan.wait_compack;
    md.m[t].wr_need     = plan.mem_write;
    md.m[t].wr_cond     = plan.mem_write_if_dirty;
    md.m[t].wr_issued   = 1'b0;
    md.m[t].bank_wr     = plan.bank_write;
    md.m[t].dpass_need  = md.m[t].dpass_need || plan.data_pass;
    md.m[t].dpass_cond  = md.m[t].dpass_cond || plan.data_pass_if_dirty;
    md.m[t].snp_left    = plan.snoop_targets;
    md.m[t].snp_wait    = '0;
    if (plan.own_llc) begin
      md.m[t].own.own_llc = 1'b1;
      md.m[t].own.llc_set = plan.llc_set;
      md.m[t].own.llc_way = plan.llc_way;
    end
    if (plan.own_sf) begin
      md.m[t].own.own_sf = 1'b1;
      md.m[t].own.sf_set = plan.sf_set;
      md.m[t].own.sf_way = plan.sf_way;
    end
    log_plan_cycle[t] = cycle;

    // What the plan started in the data array and the L2
    if (plan.bank_read)
      bank_rd_q.push_back('{due: cycle + longint'(tb_util::rnd(2, 12)), trk: t, aux: 0});
    if (plan.bank_write)
      bank_wr_q.push_back('{due: cycle + longint'(tb_util::rnd(2, 12)), trk: t, aux: 0});
    if (plan.dat_by_hit && plan.wait_compack) begin
      ack_q.push_back('{due: cycle + longint'(tb_util::rnd(3, 3 + k_ack_max)), trk: t,
                      aux: int'(md.m[t].rec.core)});
    end
  endfunction

  task automatic update_model();
    bit cleanup_go[NB_TRACKERS];
    bit dpass_go  [NB_TRACKERS];
    bit recent;
    recent = any_retire_now || (retire_hist != 0);

    // Decisions on the state at the start of the cycle
    for (int t = 0; t < NB_TRACKERS; t++) begin
      cleanup_go[t] = md.live(t) && md.m[t].in_cam && md.work_done(t) && md.m[t].cleanup;
      dpass_go[t] = md.live(t) && md.m[t].in_cam && md.work_done(t) && !md.m[t].cleanup &&
          md.dpass_pend(t);
    end

    if (alloc_now) begin
      int li;
      li = md.index_of(alloc_rec_now.line);
      if (md.chain[li].size() > 0 && retire_now[md.chain[li][0]]) front_retire_total++;
    end

    // Retirements leave the head of their chain, ahead of a P4 insertion
    // in the same cycle
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (retire_now[t]) begin
        int li;
        li = md.index_of(md.m[t].rec.line);
        if (md.chain[li].size() == 0 || md.chain[li][0] != t) begin
          tb_util::fail($sformatf("tracker %0d retires but is not the head of its line", t));
        end else begin
          void'(md.chain[li].pop_front());
        end
        log_retire_cycle[t] = cycle;
        retired_total++;
        md.clear(t);
      end
    end

    // P0
    if (p0.valid) begin
      if (p0.is_alloc) begin
        md.clear(p0.trk);
        md.m[p0.trk].busy       = 1'b1;
        md.m[p0.trk].in_pipe    = 1'b1;
        md.m[p0.trk].rec        = arb_trk_alloc_rec_p0;
        md.m[p0.trk].pass_op    = arb_trk_alloc_rec_p0.op;
        log_alloc_cycle[p0.trk] = cycle;
        note_row(p0.trk, arb_trk_alloc_rec_p0);
        log_aw_cycle[p0.trk]    = 0;
      end else begin
        md.m[p0.trk].pass_due = 1'b0;
        md.m[p0.trk].in_pipe  = 1'b1;
      end
      if (p0.spare) begin
        md.clear(p0.spare_id);
        md.m[p0.spare_id].busy  = 1'b1;
        md.m[p0.spare_id].spare = 1'b1;
      end
    end
    if (ing_alloc_now) begin
      md.clear(ing_id_now);
      md.m[ing_id_now].busy       = 1'b1;
      md.m[ing_id_now].rec        = ing_rec_now;
      md.m[ing_id_now].pass_op    = ing_rec_now.op;
      log_alloc_cycle[ing_id_now] = cycle;
      log_aw_cycle[ing_id_now]    = 0;
      if (ing_rec_now.op == NB_OP_EVICT_NOTICE) begin
        md.m[ing_id_now].pass_due = 1'b1;
      end else begin
        md.m[ing_id_now].data_wait = 1'b1;
        ready_q.push_back('{due: cycle + longint'(tb_util::rnd(1, 4)), trk: ing_id_now, aux: 0});
      end
    end

    // P1
    if (p1_now) begin
      pop_t op;
      int   li;
      op = pipe[1];
      li = md.index_of(op.line);
      if (op.forced && p1_outcome_now != NB_P1_SQUASH) begin
        last_alloc_trk = op.trk;
        forced_taken++;
      end
      case (p1_outcome_now)
        NB_P1_SQUASH: begin
          if (op.forced) force_req_q.push_front(op.req);
          if (op.is_alloc) begin
            md.clear(op.trk);
          end else begin
            md.m[op.trk].in_pipe  = 1'b0;
            md.m[op.trk].pass_due = 1'b1;
            rearm_total++;
          end
          if (op.spare) md.clear(op.spare_id);
        end
        NB_P1_LINK: begin
          md.m[op.trk].in_pipe  = 1'b0;
          md.m[op.trk].in_cam   = 1'b1;
          md.m[op.trk].pass_due = 1'b1;
          md.chain[li].push_back(op.trk);
          link_total++;
          if (op.spare) md.clear(op.spare_id);
        end
        default: begin
          if (!op.repass) begin
            md.m[op.trk].in_cam = 1'b1;
            if (p1_fwd_now) begin
              md.m[op.trk].fwd_hold    = 1'b1;
              md.m[op.trk].fwd_src     = p1_tail_now;
              md.m[p1_tail_now].pinned = 1'b1;
              fwd_total++;
            end else if (md.chain[li].size() != 0) begin
              tb_util::fail("proceed without forwarding on a line with a chain");
            end
            md.chain[li].push_back(op.trk);
          end
          pipe[1].proceeded = 1'b1;
          pipe[1].fwd       = p1_fwd_now;
          pipe[1].fwd_wbb   = p1_tail_now;
        end
      endcase
    end

    // P4
    if (upd_now) begin
      md.m[upd_id_now].in_pipe = 1'b0;
      m_plan_load(upd_id_now, upd_plan_now, recent);
    end
    if (alloc_now) begin
      int li;
      li                            = md.index_of(alloc_rec_now.line);
      md.m[alloc_id_now].spare      = 1'b0;
      md.m[alloc_id_now].created_p4 = 1'b1;
      log_aw_cycle[alloc_id_now]    = 0;
      md.m[alloc_id_now].in_cam     = 1'b1;
      md.m[alloc_id_now].rec        = alloc_rec_now;
      md.m[alloc_id_now].pass_op    = alloc_rec_now.op;
      m_plan_load(alloc_id_now, alloc_plan_now, recent);
      begin
        int k;
        k = md.insert_at(li);
        if (k < md.chain[li].size()) displace_total++;
        if (k > 0) behind_total++;
        md.chain[li].insert(k, alloc_id_now);
      end
    end
    if (spare_free_now) md.clear(spare_free_id_now);

    // Ingress data complete
    if (ready_now && md.m[ready_id_now].data_wait) begin
      md.m[ready_id_now].data_wait = 1'b0;
      md.m[ready_id_now].pass_due  = 1'b1;
    end

    // Snoops and answers
    if (u_dut.snp_sent_valid) begin
      int t;
      int c;
      t = int'(u_dut.snp_sent_id);
      c = int'(u_dut.snp_sent_core);
      md.m[t].snp_left[c] = 1'b0;
      md.m[t].snp_wait[c] = 1'b1;
      snps_sent++;
    end
    if (ans_now && !ans_bogus) begin
      int t;
      int c;
      t = int'(ans_msg_now.trk);
      c = int'(ans_msg_now.core);
      md.m[t].snp_wait[c] = 1'b0;
      if (ans_msg_now.has_data && ans_msg_now.dirty &&
          (md.m[t].plan.snoop_owner || t >= NB_MSHRS)) begin
        md.m[t].dirty = 1'b1;
      end
      if (!ans_msg_now.final_shared && md.m[t].plan.snoop_op == NB_SNP_SHARED) begin
        md.m[t].cleanup          = 1'b1;
        md.m[t].cleanup_core     = nb_core_t'(c);
      end
      if (md.m[t].plan.snoop_owner && !ans_msg_now.has_data && t < NB_MSHRS) begin
        md.m[t].rd_need   = 1'b1;
        md.m[t].rd_issued = 1'b0;
      end
    end
    if (ack_now && !ack_bogus) md.m[int'(ack_msg_now.trk)].ack_need = 1'b0;

    // Completions
    if (rd_done_now) begin
      md.m[rd_done_id_now].rd_need   = 1'b0;
      md.m[rd_done_id_now].rd_issued = 1'b0;
    end
    if (wr_done_now) begin
      md.m[wr_done_id_now].wr_need = 1'b0;
      md.m[wr_done_id_now].wr_cond = 1'b0;
      log_wr_done_cycle[wr_done_id_now] = cycle;
    end
    if (dat_done_now) md.m[dat_done_id_now].dat_need = 1'b0;
    for (int b = 0; b < NB_BANKS; b++) if (bank_wr_now[b]) md.m[bank_wr_id_now[b]].bank_wr = 1'b0;
    for (int k = 0; k < NB_LB_ARRAYS; k++) begin
      if (lb_now[k] && lb_copy_now[k]) begin
        int r;
        r                      = lb_id_now[k];
        md.m[r].copy_need      = 1'b0;
        log_copy_done_cycle[r] = cycle;
        if (md.m[r].fwd_hold) begin
          md.m[md.m[r].fwd_src].pinned = 1'b0;
          md.m[r].fwd_hold             = 1'b0;
        end
      end else if (lb_now[k]) begin
        md.m[lb_id_now[k]].bank_rd = 1'b0;
      end
    end

    // Consumer loads and handshakes
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (u_dut.ev_dat_load[t]) md.m[t].dat_issued = 1'b1;
      if (u_dut.ev_rsp_load[t]) md.m[t].rsp_issued = 1'b1;
      if (u_dut.ev_wr_load[t]) md.m[t].wr_issued = 1'b1;
      if (u_dut.ev_rd_load[t]) md.m[t].rd_issued = 1'b1;
      if (u_dut.ev_copy_load[t]) md.m[t].copy_issued = 1'b1;
    end
    if (trk_egr_dat_valid && egr_trk_dat_ready) begin
      int t;
      t = int'(trk_egr_dat_hdr.trk);
      dat_q.push_back('{due: cycle + longint'(tb_util::rnd(1, 6)), trk: t, aux: 0});
      if (md.m[t].ack_need) begin
        ack_q.push_back('{due: cycle + longint'(tb_util::rnd(2, 2 + k_ack_max)), trk: t,
                        aux: int'(md.m[t].rec.core)});
      end
    end
    if (trk_egr_rsp_valid && egr_trk_rsp_ready) begin
      int t;
      t = int'(u_dut.rsp_id);
      md.m[t].rsp_need = 1'b0;
      if (md.m[t].ack_need && md.m[t].plan.rsp_op == NB_RSP_UPGRADE_GRANT) begin
        ack_q.push_back('{due: cycle + longint'(tb_util::rnd(2, 2 + k_ack_max)), trk: t,
                        aux: int'(md.m[t].rec.core)});
      end
    end
    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      log_aw_cycle[int'(trk_mem_wr.trk)] = cycle;
      wr_q.push_back('{due: cycle + longint'(tb_util::rnd(1, k_wr_max)),
                     trk: int'(trk_mem_wr.trk), aux: 0});
    end
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      rd_q.push_back('{due: cycle + longint'(tb_util::rnd(3, k_rd_max)),
                     trk: int'(trk_mem_rd.trk), aux: 0});
    end
    if (trk_lb_copy_valid && lb_trk_copy_ready) begin
      copy_q.push_back('{due: cycle + longint'(tb_util::rnd(2, k_copy_max)),
                       trk: int'(trk_lb_copy_dst), aux: 0});
    end
    if (slice_l2_snp_valid && l2_slice_snp_ready) begin
      ans_ev_t ans;
      int      t;
      t            = int'(slice_l2_snp_msg.trk);
      ans.due      = cycle + longint'(tb_util::rnd(1, k_ans_max));
      ans.msg      = '0;
      ans.msg.trk  = slice_l2_snp_msg.trk;
      ans.msg.core = slice_l2_snp_msg.core;
      if (force_answer_valid[t]) begin
        ans.msg.has_data     = force_answer[t].has_data;
        ans.msg.dirty        = force_answer[t].dirty;
        ans.msg.final_shared = force_answer[t].final_shared;
      end else if (md.m[t].plan.snoop_owner) begin
        ans.msg.has_data     = tb_util::chance(85);
        ans.msg.dirty        = ans.msg.has_data && tb_util::chance(50);
        ans.msg.final_shared = slice_l2_snp_msg.op == NB_SNP_SHARED && tb_util::chance(70);
      end else begin
        ans.msg.has_data     = t >= NB_MSHRS && tb_util::chance(20);
        ans.msg.dirty        = ans.msg.has_data && tb_util::chance(60);
        ans.msg.final_shared = slice_l2_snp_msg.op == NB_SNP_SHARED && tb_util::chance(70);
      end
      ans.msg.poison = tb_util::chance(5);
      ans_q.push_back(ans);
    end

    // Cleanup and data passes, retries
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (cleanup_go[t]) begin
        md.m[t].cleanup  = 1'b0;
        md.m[t].pass_op  = NB_OP_CLEANUP;
        md.m[t].pass_due = 1'b1;
        cleanup_passes++;
      end else if (dpass_go[t]) begin
        md.m[t].dpass_need = 1'b0;
        md.m[t].dpass_cond = 1'b0;
        md.m[t].pass_op    = NB_OP_DATA_WRITE;
        md.m[t].pass_due   = 1'b1;
      end
      if (md.m[t].retry && any_retire_now) begin
        md.m[t].retry    = 1'b0;
        md.m[t].pass_due = 1'b1;
      end
    end

    retire_hist = ((retire_hist << 1) | int'(any_retire_now)) & 3;

    // The pipe moves on
    for (int s = 5; s >= 2; s--) pipe[s] = pipe[s-1];
    pipe[1] = p0;
    pop_clear(pipe[0]);
  endtask

  // ---------------------------------------------------------------------------
  // Windows of the protocol-model cases, on the state at the start of the cycle

  bit in_order_window[NB_TRACKERS];
  bit in_stale_window[NB_TRACKERS];

  // A draining WBB that could forward if it were the tail
  function automatic int stale_source(int li);
    if (md.chain[li].size() < 2) return -1;
    if (md.fwd_ok(md.chain[li][0])) return md.chain[li][0];
    return -1;
  endfunction

  task automatic count_windows();
    for (int li = 0; li < Lines; li++) begin
      bit first_owed;
      int source;
      first_owed = 1'b0;
      source     = stale_source(li);
      foreach (md.chain[li][k]) begin
        int  t;
        bit  owes;
        bit  order;
        bit  stale;
        t     = md.chain[li][k];
        owes  = md.m[t].dirty && (md.wr_pend(t) || md.dpass_pend(t) ||
                                  (md.m[t].pass_due && md.m[t].pass_op == NB_OP_DATA_WRITE));
        order = first_owed && owes;
        stale = source >= 0 && t != source && md.m[t].dirty;
        if (order && !in_order_window[t]) order_window_total++;
        if (stale && !in_stale_window[t]) stale_window_total++;
        in_order_window[t] = order;
        in_stale_window[t] = stale;
        if (md.wr_pend(t) && log_aw_cycle[t] == 0) first_owed = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop, one pass per cycle at the falling edge

  always @(negedge clk) begin
    tb_util::now = cycle;
    if (rst_n && env_on) begin
      check_outputs();
      drive_idle();
      decide_p0();
      decide_ingress();
      decide_answers();
      decide_devices();
      decide_p4();
      decide_p1();
      #1;
      check_decisions();
      count_windows();
      update_model();
      if (tb_util::errors >= 10) finish_test();
    end else begin
      drive_idle();
    end
    cycle++;
    if (cycle > longint'(Watchdog)) begin
      tb_util::fail("watchdog");
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Directed cases and random phases

  task automatic run_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle(int limit, string what);
    int n;
    int err_rate;
    n = 0;
    while (md.busy_count() != 0 || force_req_q.size() != 0 || force_wb_q.size() != 0) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        tb_util::fail($sformatf(
                      "%s: %0d trackers still busy after %0d cycles", what, md.busy_count(), n));
        return;
      end
    end
    // Stray messages stop while the last reports come out
    err_rate = k_err;
    k_err    = 0;
    run_cycles(12);
    k_err = err_rate;
    if (err_seen != err_injected) begin
      tb_util::fail($sformatf(
                    "%s: %0d protocol errors reported, %0d caused", what, err_seen, err_injected));
    end
  endtask

  task automatic quiet_knobs();
    k_random       = 1'b0;
    k_err          = 0;
    k_squash       = 0;
    k_repass       = 0;
    k_spare        = 40;
    k_all_miss     = 1'b0;
    k_rdy_snp      = 70;
    k_rdy_rsp      = 70;
    hold_ack       = 1'b0;
    ack_release_at = 0;
    hold_wb_ready  = 1'b0;
    hold_wr_done   = 1'b0;
    hold_copy_done = 1'b0;
  endtask

  task automatic push_req(nb_op_source_e src, nb_pipe_opcode_e op, int core, int line);
    force_req_q.push_back('{src: src, op: op, core: core, line: line});
  endtask

  task automatic push_wb(nb_pipe_opcode_e op, int core, int line);
    force_wb_q.push_back('{src: NB_SRC_TRACKER, op: op, core: core, line: line});
  endtask

  // Wait until the oldest forced request has passed P1 with its MSHR
  task automatic wait_alloc(output int trk);
    int taken;
    taken = forced_taken;
    while (forced_taken == taken) @(negedge clk);
    trk = last_alloc_trk;
  endtask

  task automatic wait_wb(output int trk);
    while (force_wb_q.size() != 0) @(negedge clk);
    trk = last_wb_trk;
  endtask

  // Five requests and a write-back on one line take effect in arrival order,
  // each after the one before it has retired
  task automatic test_chain_order();
    int trks[6];
    quiet_knobs();
    $display("[%0d] chain order", cycle);
    for (int i = 0; i < 3; i++) push_req(NB_SRC_CORE, NB_OP_READ_UNIQUE, i + 1, 5);
    for (int i = 0; i < 3; i++) begin
      wait_alloc(trks[i]);
      force_plan[trks[i]].valid = 1'b1;
      force_plan[trks[i]].plan  = plan_miss();
    end
    push_wb(NB_OP_WRITE_BACK, 9, 5);
    wait_wb(trks[3]);
    while (!md.m[trks[3]].in_cam) @(negedge clk);
    for (int i = 4; i < 6; i++) push_req(NB_SRC_CORE, NB_OP_READ_SHARED, i + 1, 5);
    for (int i = 4; i < 6; i++) begin
      wait_alloc(trks[i]);
      force_plan[trks[i]].valid = 1'b1;
      force_plan[trks[i]].plan  = plan_miss();
    end
    wait_idle(3000, "chain order");
    for (int i = 1; i < 6; i++) begin
      if (log_plan_cycle[trks[i]] <= log_retire_cycle[trks[i-1]]) begin
        tb_util::fail($sformatf("operation %0d took effect before operation %0d retired", i, i - 1
                      ));
      end
    end
  endtask

  // MSHR quotas, and both pools filled to their limits
  task automatic test_quota();
    int n;
    quiet_knobs();
    $display("[%0d] quotas and full pools", cycle);
    k_all_miss = 1'b1;
    k_spare    = 0;
    hold_ack   = 1'b1;
    for (int i = 0; i < 60; i++) push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 0, i % 48);
    run_cycles(300);
    if (int'(trk_arb_mshr_free_cnt) != NB_CORES - 1) begin
      tb_util::fail($sformatf(
                    "core 0 left %0d MSHRs free, expected %0d", trk_arb_mshr_free_cnt, NB_CORES - 1
                    ));
    end
    force_req_q.delete();
    for (int c = 1; c < NB_CORES; c++) push_req(NB_SRC_CORE, NB_OP_READ_SHARED, c, 48 + c);
    run_cycles(150);
    n = 0;
    for (int c = 0; c < NB_CORES; c++) if (trk_arb_core_busy[c]) n++;
    if (trk_arb_mshr_free_cnt != 0 || n != NB_CORES)
      tb_util::fail("MSHR pool not full with every core in");

    // The ingress stops at four free WBBs, spares may take those
    hold_wb_ready = 1'b1;
    for (int i = 0; i < 40; i++) push_wb(NB_OP_WRITE_BACK, i % 16, i % 64);
    run_cycles(80);
    if (md.free_wbbs() != NB_WBB_RESERVE || trk_ing_wbb_avail || !trk_arb_spare_avail) begin
      tb_util::fail($sformatf("WBB pool stops at %0d free", md.free_wbbs()));
    end
    force_wb_q.delete();
    hold_wb_ready = 1'b0;
    hold_ack      = 1'b0;
    wait_idle(6000, "quota");
  endtask

  // Forwarding: the WBB stays pinned after its last W beat until the copy
  // has read both beats, and the next request waits for both
  task automatic test_forward_pin();
    int           wbb;
    int           rd;
    int           late;
    nb_trk_plan_t plan;
    quiet_knobs();
    $display("[%0d] forwarding with pinning", cycle);
    hold_wr_done   = 1'b1;
    hold_copy_done = 1'b1;
    push_wb(NB_OP_WRITE_BACK, 3, 9);
    wait_wb(wbb);
    plan                  = '0;
    plan.mem_write        = 1'b1;
    plan.send_rsp         = 1'b1;
    force_plan[wbb].valid = 1'b1;
    force_plan[wbb].plan  = plan;
    run_cycles(30);
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 5, 9);
    wait_alloc(rd);
    force_plan[rd].valid = 1'b1;
    force_plan[rd].plan  = plan_forward(wbb);
    run_cycles(30);
    if (!md.m[rd].fwd_hold || !md.m[wbb].pinned)
      tb_util::fail("the read did not forward from the WBB");
    push_req(NB_SRC_CORE, NB_OP_READ_UNIQUE, 6, 9);
    wait_alloc(late);
    force_plan[late].valid = 1'b1;
    force_plan[late].plan = plan_miss();
    hold_wr_done = 1'b0;
    run_cycles(80);
    if (!md.m[wbb].busy || !u_dut.busy[wbb])
      tb_util::fail("pinned WBB retired before the copy finished");
    if (log_wr_done_cycle[wbb] < log_alloc_cycle[wbb])
      tb_util::fail("the WBB's write never finished");
    hold_copy_done = 1'b0;
    wait_idle(3000, "forwarding");
    if (log_retire_cycle[wbb] <= log_copy_done_cycle[rd])
      tb_util::fail("WBB retired before its copy");
    if (log_retire_cycle[rd] <= log_retire_cycle[wbb]) tb_util::fail("read retired before its WBB");
    if (log_plan_cycle[late] <= log_retire_cycle[rd]) begin
      tb_util::fail("successor took effect before the forwarding read retired");
    end
  endtask

  // A victim WBB retires only after its last W beat
  task automatic test_write_beat();
    int           rd;
    int           victim;
    nb_trk_plan_t plan;
    quiet_knobs();
    $display("[%0d] retirement after the last W beat", cycle);
    k_spare      = 100;
    hold_wr_done = 1'b1;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 2, 12);
    wait_alloc(rd);
    plan                      = '0;
    plan.bank_read            = 1'b1;
    plan.mem_write            = 1'b1;
    force_plan[rd].valid      = 1'b1;
    force_plan[rd].plan       = plan_miss();
    force_plan[rd].alloc      = 1'b1;
    force_plan[rd].alloc_plan = plan;
    force_plan[rd].alloc_line = 20;
    run_cycles(80);
    victim = -1;
    for (int t = NB_MSHRS; t < NB_TRACKERS; t++) if (md.m[t].busy && md.m[t].created_p4) victim = t;
    if (victim < 0) begin
      tb_util::fail("no victim WBB was created");
    end else if (!u_dut.busy[victim] || !md.m[victim].wr_issued) begin
      tb_util::fail("victim WBB is not waiting for its write");
    end
    hold_wr_done = 1'b0;
    wait_idle(3000, "write beat");
    if (victim >= 0 && log_retire_cycle[victim] <= log_wr_done_cycle[victim]) begin
      tb_util::fail("victim WBB retired before its last W beat");
    end
  endtask

  // CompAck after UpgradeGrant, and a CompAck that comes too early
  task automatic test_upgrade();
    int           up;
    nb_trk_plan_t plan;
    int           errs;
    quiet_knobs();
    $display("[%0d] CompAck after UpgradeGrant", cycle);
    k_rdy_rsp = 0;
    push_req(NB_SRC_CORE, NB_OP_UPGRADE, 7, 30);
    wait_alloc(up);
    plan                 = '0;
    plan.snoop_targets   = 16'h0003;
    plan.snoop_op        = NB_SNP_INVALIDATE;
    plan.send_rsp        = 1'b1;
    plan.rsp_op          = NB_RSP_UPGRADE_GRANT;
    plan.rsp_dirty       = 1'b1;
    plan.wait_compack    = 1'b1;
    force_plan[up].valid = 1'b1;
    force_plan[up].plan  = plan;
    errs                 = err_seen;
    ack_q.push_back('{due: cycle, trk: up, aux: 7});
    run_cycles(40);
    if (err_seen != errs + 1) tb_util::fail("early CompAck was not reported");
    if (!u_dut.busy[up]) tb_util::fail("Upgrade retired before its CompAck");
    k_rdy_rsp = 70;
    wait_idle(3000, "upgrade");
  endtask

  // Cleanup pass after a SnpShared answered without final_shared
  task automatic test_cleanup();
    int           rd;
    nb_trk_plan_t plan;
    int           cleanups_before;
    quiet_knobs();
    $display("[%0d] cleanup pass", cycle);
    cleanups_before = cleanup_passes;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 4, 33);
    wait_alloc(rd);
    plan                    = '0;
    plan.snoop_targets      = 16'h0100;
    plan.snoop_op           = NB_SNP_SHARED;
    plan.snoop_owner        = 1'b1;
    plan.send_dat           = 1'b1;
    plan.grant              = NB_MESI_S;
    plan.mem_write_if_dirty = 1'b1;
    plan.wait_compack       = 1'b1;
    force_plan[rd].valid    = 1'b1;
    force_plan[rd].plan     = plan;
    force_answer_valid[rd]  = 1'b1;
    force_answer[rd]        = '{has_data: 1'b1, dirty: 1'b1, final_shared: 1'b0};
    wait_idle(3000, "cleanup");
    force_answer_valid[rd] = 1'b0;
    if (cleanup_passes != cleanups_before + 1) tb_util::fail("no cleanup pass ran");
  endtask

  // A back-invalidation of all sixteen cores under SNP backpressure
  // A tracker created at P4 while the head of its line retires in the same
  // cycle: it goes in front of the head's successor, which stays blocked
  task automatic test_front_retire();
    int           head;
    int           next;
    int           creator;
    nb_trk_plan_t plan;
    int           fronts_before;
    quiet_knobs();
    $display("[%0d] insertion in front of a retiring head", cycle);
    fronts_before = front_retire_total;
    k_spare       = 100;
    hold_ack      = 1'b1;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 3, 17);
    wait_alloc(head);
    plan                   = '0;
    plan.dat_by_hit        = 1'b1;
    plan.wait_compack      = 1'b1;
    force_plan[head].valid = 1'b1;
    force_plan[head].plan  = plan;
    push_req(NB_SRC_CORE, NB_OP_READ_UNIQUE, 4, 17);
    wait_alloc(next);
    force_plan[next].valid = 1'b1;
    force_plan[next].plan  = plan_miss();
    run_cycles(20);

    // The creator works on another line of the same set; the head's CompAck
    // arrives so that it retires in the creator's P4 cycle
    plan           = '0;
    plan.bank_read = 1'b1;
    plan.mem_write = 1'b1;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 5, 25);
    wait_alloc(creator);
    force_plan[creator].valid      = 1'b1;
    force_plan[creator].plan       = plan_miss();
    force_plan[creator].alloc      = 1'b1;
    force_plan[creator].alloc_plan = plan;
    force_plan[creator].alloc_line = 17;
    ack_release_at                 = log_alloc_cycle[creator] + 3;
    wait_idle(3000, "front of a retiring head");
    if (front_retire_total != fronts_before + 1) begin
      tb_util::fail("no insertion in front of a retiring head happened");
    end
  endtask

  task automatic test_snoop_count();
    int           rd;
    nb_trk_plan_t plan;
    int           snps_before;
    quiet_knobs();
    $display("[%0d] snoop counting", cycle);
    k_spare = 100;
    k_rdy_snp = 15;
    snps_before = snps_sent;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 1, 40);
    wait_alloc(rd);
    plan                      = '0;
    plan.snoop_targets        = 16'hFFFF;
    plan.snoop_op             = NB_SNP_INVALIDATE;
    plan.data_pass_if_dirty   = 1'b1;
    force_plan[rd].valid      = 1'b1;
    force_plan[rd].plan       = plan_miss();
    force_plan[rd].alloc      = 1'b1;
    force_plan[rd].alloc_plan = plan;
    force_plan[rd].alloc_line = 48;
    wait_idle(4000, "snoop counting");
    if (snps_sent != snps_before + 16)
      tb_util::fail($sformatf("%0d SNPs sent, expected 16", snps_sent - snps_before));
  endtask

  // The request store. One MSHR serves two owners with different rows, and
  // each owner's data pass reads its own row back. Then a reset, and the
  // first request after it takes an MSHR whose row still holds an older one.
  task automatic test_payload_store();
    int           first;
    int           again;
    int           after;
    nb_trk_plan_t plan;
    int           first_before;
    int           reuse_before;
    int           reset_before;
    quiet_knobs();
    $display("[%0d] request store", cycle);
    first_before = rec_first_checks;
    reuse_before = rec_reuse_checks;
    plan           = plan_miss();
    plan.data_pass = 1'b1;

    force_row_valid = 1'b1;
    force_row       = '{part: 4'd2, stash: 1'b0, maint_inval: 1'b0, amo_reserved: 1'b0,
                        amo_misaligned: 1'b0};
    push_req(NB_SRC_CORE, NB_OP_READ_UNIQUE, 3, 12);
    wait_alloc(first);
    force_plan[first].valid = 1'b1;
    force_plan[first].plan  = plan;
    wait_idle(3000, "first owner of an MSHR");

    force_row = '{part: 4'd9, stash: 1'b1, maint_inval: 1'b1, amo_reserved: 1'b0,
                  amo_misaligned: 1'b0};
    push_req(NB_SRC_IO, NB_OP_READ_UNIQUE, 4, 13);
    wait_alloc(again);
    force_plan[again].valid = 1'b1;
    force_plan[again].plan  = plan;
    wait_idle(3000, "second owner of an MSHR");
    if (again != first) tb_util::fail($sformatf("MSHR %0d taken, expected %0d again", again, first));
    if (rec_reuse_checks == reuse_before) tb_util::fail("no pass of a reused MSHR read the store");

    // The request waits in its queue across the reset and issues in the
    // first cycle after it
    reset_before = rec_after_reset_checks;
    force_row    = '{part: 4'd5, stash: 1'b0, maint_inval: 1'b0, amo_reserved: 1'b0,
                     amo_misaligned: 1'b1};
    env_on = 1'b0;
    push_req(NB_SRC_CORE, NB_OP_ATOMIC, 6, 14);
    apply_reset(3);
    env_on = 1'b1;
    wait_alloc(after);
    force_plan[after].valid = 1'b1;
    force_plan[after].plan  = plan;
    wait_idle(3000, "allocation after reset");
    force_row_valid = 1'b0;
    if (log_alloc_cycle[after] > log_reset_cycle + 2) begin
      tb_util::fail($sformatf("first request after reset taken %0d cycles late",
                              log_alloc_cycle[after] - log_reset_cycle));
    end
    if (rec_after_reset_checks < reset_before + 2) begin
      tb_util::fail("the first pass and the data pass after reset were not both checked");
    end
    if (rec_first_checks < first_before + 3) tb_util::fail("first passes were not checked");
  endtask

  // Plans used by the two protocol-model cases below
  function automatic nb_trk_plan_t plan_drain();
    nb_trk_plan_t plan;
    plan           = '0;
    plan.mem_write = 1'b1;
    plan.send_rsp  = 1'b1;
    plan.rsp_op    = NB_RSP_WB_ACK;
    return plan;
  endfunction

  function automatic nb_trk_plan_t plan_owner_shared(int owner);
    nb_trk_plan_t plan;
    plan                    = '0;
    plan.snoop_targets      = nb_core_mask_t'(1) << owner;
    plan.snoop_op           = NB_SNP_SHARED;
    plan.snoop_owner        = 1'b1;
    plan.send_dat           = 1'b1;
    plan.grant              = NB_MESI_S;
    plan.mem_write_if_dirty = 1'b1;
    plan.wait_compack       = 1'b1;
    return plan;
  endfunction

  function automatic nb_trk_plan_t plan_back_inval(int holder);
    nb_trk_plan_t plan;
    plan                    = '0;
    plan.snoop_targets      = nb_core_mask_t'(1) << holder;
    plan.snoop_op           = NB_SNP_INVALIDATE;
    plan.data_pass_if_dirty = 1'b1;
    return plan;
  endfunction

  function automatic nb_trk_plan_t plan_victim();
    nb_trk_plan_t plan;
    plan           = '0;
    plan.bank_read = 1'b1;
    plan.mem_write = 1'b1;
    return plan;
  endfunction

  // Data pass of a back-invalidation: into the LLC or to memory
  function automatic nb_trk_plan_t plan_data(bit to_llc);
    nb_trk_plan_t plan;
    plan            = '0;
    plan.bank_write = to_llc;
    plan.own_llc    = to_llc;
    plan.mem_write  = !to_llc;
    return plan;
  endfunction

  // Newest tracker created at P4 for a line, or -1
  function automatic int created_on(int line, int other);
    for (int t = NB_MSHRS; t < NB_TRACKERS; t++) begin
      if (t != other && md.m[t].busy && md.m[t].created_p4 && md.m[t].rec.line == line_of(line))
        return t;
    end
    return -1;
  endfunction

  task automatic wait_plan(int t, int limit, string what);
    int n;
    n = 0;
    while (!md.m[t].planned && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (!md.m[t].planned) tb_util::fail($sformatf("%s: tracker %0d never made its pass", what, t));
  endtask

  // Write order toward memory (rule 2 of the protocol models). A WriteBack of
  // B drains to memory while AWREADY is low. A ReadShared of B matches it at
  // P1 and forwards, but its plan meets a dirty X owner and drops the forward,
  // so the read owes a write of B behind the WBB. Then a dirty victim of B
  // waits for memory while a back-invalidation of B, placed behind it, gets
  // dirty data and owes its data pass. In both windows the second write may
  // leave only after the first, from the head of the chain.
  task automatic test_write_order();
    int wbb;
    int rd;
    int creator;
    int victim;
    int inval;
    int wr_rate;
    int windows;
    quiet_knobs();
    $display("[%0d] write order toward memory", cycle);
    wr_rate  = k_rdy_wr;
    k_rdy_wr = 0;
    windows  = order_window_total;

    // Forwarding read that ends up owing a write
    push_wb(NB_OP_WRITE_BACK, 3, 41);
    wait_wb(wbb);
    force_plan[wbb].valid = 1'b1;
    force_plan[wbb].plan  = plan_drain();
    wait_plan(wbb, 200, "write order");
    run_cycles(10);
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 5, 41);
    wait_alloc(rd);
    force_plan[rd].valid   = 1'b1;
    force_plan[rd].plan    = plan_owner_shared(7);
    force_answer_valid[rd] = 1'b1;
    force_answer[rd]       = '{has_data: 1'b1, dirty: 1'b1, final_shared: 1'b1};
    run_cycles(120);
    if (!md.m[rd].dirty || !md.wr_pend(rd)) tb_util::fail("write order: the read owes no write of B");
    if (log_aw_cycle[rd] != 0) tb_util::fail("write order: the read sent its AW ahead of the WBB");
    k_rdy_wr = wr_rate;
    wait_idle(3000, "write order, forwarding read");
    force_answer_valid[rd] = 1'b0;
    if (log_aw_cycle[wbb] == 0 || log_aw_cycle[rd] == 0) begin
      tb_util::fail("write order: a write of B never left");
    end else begin
      order_aw_total += 2;
      if (log_aw_cycle[rd] <= log_retire_cycle[wbb])
        tb_util::fail("write order: the read's AW left before the WBB retired");
    end

    // Victim and back-invalidation of one line
    k_rdy_wr = 0;
    k_spare  = 100;
    for (int t = NB_MSHRS; t < NB_TRACKERS; t++) begin
      force_answer_valid[t] = 1'b1;
      force_answer[t]       = '{has_data: 1'b1, dirty: 1'b1, final_shared: 1'b0};
    end
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 2, 49);
    wait_alloc(creator);
    force_plan[creator].valid      = 1'b1;
    force_plan[creator].plan       = plan_miss();
    force_plan[creator].alloc      = 1'b1;
    force_plan[creator].alloc_plan = plan_victim();
    force_plan[creator].alloc_line = 41;
    run_cycles(40);
    victim = created_on(41, -1);
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 4, 57);
    wait_alloc(creator);
    force_plan[creator].valid      = 1'b1;
    force_plan[creator].plan       = plan_miss();
    force_plan[creator].alloc      = 1'b1;
    force_plan[creator].alloc_plan = plan_back_inval(6);
    force_plan[creator].alloc_line = 41;
    run_cycles(40);
    inval = created_on(41, victim);
    if (victim < 0 || inval < 0) begin
      tb_util::fail("write order: the victim or the back-invalidation of B was not created");
    end else begin
      force_plan[inval].valid = 1'b1;
      force_plan[inval].plan  = plan_data(1'b0);
      run_cycles(60);
      if (!md.m[inval].dirty || !md.m[inval].pass_due || md.m[inval].pass_op != NB_OP_DATA_WRITE ||
          !md.blocked(inval) || log_aw_cycle[inval] != 0) begin
        tb_util::fail("write order: the back-invalidation's data pass is not waiting behind the victim");
      end
    end
    k_rdy_wr = wr_rate;
    wait_idle(3000, "write order, victim and back-invalidation");
    for (int t = NB_MSHRS; t < NB_TRACKERS; t++) force_answer_valid[t] = 1'b0;
    if (victim >= 0 && inval >= 0) begin
      if (log_aw_cycle[victim] == 0 || log_aw_cycle[inval] == 0) begin
        tb_util::fail("write order: a write of B never left");
      end else begin
        order_aw_total += 2;
        if (log_aw_cycle[inval] <= log_retire_cycle[victim])
          tb_util::fail("write order: the back-invalidation's AW left before the victim retired");
      end
    end
    if (order_window_total < windows + 2)
      tb_util::fail("write order: a second write of B was never owed behind the first");
  endtask

  // Forwarding only from the tail (rule 4 of the protocol models). A dirty
  // WriteBack of B drains while AWREADY is low. A back-invalidation of B is
  // placed behind it and gets newer dirty data. A ReadShared of B then finds
  // the draining WBB, but the WBB is no longer the tail, so the read links
  // behind the back-invalidation and is woken only after both have retired.
  // A forwarding read also keeps a later read behind it until both it and
  // its WBB have retired.
  task automatic test_tail_forward();
    int wbb;
    int rd;
    int late;
    int creator;
    int inval;
    int wr_rate;
    int fwd_before;
    int windows;
    int lookups;
    quiet_knobs();
    $display("[%0d] forwarding only from the tail", cycle);
    wr_rate  = k_rdy_wr;
    k_rdy_wr = 0;
    k_spare  = 100;

    // A later read waits for the forwarding read and its WBB
    push_wb(NB_OP_WRITE_BACK, 3, 42);
    wait_wb(wbb);
    force_plan[wbb].valid = 1'b1;
    force_plan[wbb].plan  = plan_drain();
    wait_plan(wbb, 200, "tail forward");
    run_cycles(10);
    fwd_before = fwd_total;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 5, 42);
    wait_alloc(rd);
    force_plan[rd].valid = 1'b1;
    force_plan[rd].plan  = plan_forward(wbb);
    if (fwd_total != fwd_before + 1)
      tb_util::fail("tail forward: the read did not forward from the draining WBB");
    push_req(NB_SRC_CORE, NB_OP_READ_UNIQUE, 6, 42);
    wait_alloc(late);
    force_plan[late].valid = 1'b1;
    force_plan[late].plan  = plan_miss();
    run_cycles(20);
    if (fwd_total != fwd_before + 1)
      tb_util::fail("tail forward: a read forwarded from a WBB that is not the tail");
    k_rdy_wr = wr_rate;
    wait_idle(3000, "tail forward, forwarding read");
    if (log_plan_cycle[late] <= log_retire_cycle[rd] ||
        log_plan_cycle[late] <= log_retire_cycle[wbb]) begin
      tb_util::fail("tail forward: a successor took effect before the read and its WBB retired");
    end

    // Stale WBB: a back-invalidation with newer data sits behind it
    k_rdy_wr = 0;
    windows  = stale_window_total;
    lookups  = stale_lookup_total;
    for (int t = NB_MSHRS; t < NB_TRACKERS; t++) begin
      force_answer_valid[t] = 1'b1;
      force_answer[t]       = '{has_data: 1'b1, dirty: 1'b1, final_shared: 1'b0};
    end
    push_wb(NB_OP_WRITE_BACK, 1, 42);
    wait_wb(wbb);
    force_plan[wbb].valid = 1'b1;
    force_plan[wbb].plan  = plan_drain();
    wait_plan(wbb, 200, "tail forward");
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 2, 50);
    wait_alloc(creator);
    force_plan[creator].valid      = 1'b1;
    force_plan[creator].plan       = plan_miss();
    force_plan[creator].alloc      = 1'b1;
    force_plan[creator].alloc_plan = plan_back_inval(1);
    force_plan[creator].alloc_line = 42;
    run_cycles(40);
    inval = created_on(42, -1);
    if (inval < 0) begin
      tb_util::fail("tail forward: the back-invalidation of B was not created");
    end else begin
      force_plan[inval].valid = 1'b1;
      force_plan[inval].plan  = plan_data(1'b1);
    end
    fwd_before = fwd_total;
    push_req(NB_SRC_CORE, NB_OP_READ_SHARED, 1, 42);
    wait_alloc(late);
    force_plan[late].valid = 1'b1;
    force_plan[late].plan  = plan_miss();
    run_cycles(20);
    if (fwd_total != fwd_before)
      tb_util::fail("tail forward: a read forwarded from a WBB with newer data behind it");
    k_rdy_wr = wr_rate;
    wait_idle(3000, "tail forward, stale WBB");
    for (int t = NB_MSHRS; t < NB_TRACKERS; t++) force_answer_valid[t] = 1'b0;
    if (inval >= 0 && (log_plan_cycle[late] <= log_retire_cycle[wbb] ||
                       log_plan_cycle[late] <= log_retire_cycle[inval])) begin
      tb_util::fail("tail forward: the read took effect before the WBB and the back-invalidation retired");
    end
    if (stale_window_total == windows || stale_lookup_total == lookups)
      tb_util::fail("tail forward: no lookup met a draining WBB that was not the tail");
  endtask

  task automatic random_phase(int cycles, int lines, int reset_at);
    $display("[%0d] random phase on %0d lines", cycle, lines);
    k_random = 1'b1;
    k_lines  = lines;
    k_err    = 2;
    k_squash = 8;
    k_repass = 5;
    k_spare  = 40;
    hold_ack = 1'b0;
    ack_release_at = 0;
    if (k_rdy_snp < 25) k_rdy_snp = 70;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (n == reset_at) begin
        $display("[%0d] reset with %0d trackers busy", cycle, md.busy_count());
        env_on = 1'b0;
        apply_reset(3);
        env_on = 1'b1;
      end
    end
    k_draining = 1'b1;
    wait_idle(10000, "random drain");
    k_draining = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_trackers seed %0d", seed);
    for (int t = 0; t < NB_TRACKERS; t++) begin
      log_alloc_cycle[t]     = 0;
      log_plan_cycle[t]      = 0;
      log_retire_cycle[t]    = 0;
      log_wr_done_cycle[t]   = 0;
      log_copy_done_cycle[t] = 0;
      log_aw_cycle[t]        = 0;
    end
    last_alloc_trk     = 0;
    forced_taken       = 0;
    last_wb_trk        = 0;
    cleanup_passes     = 0;
    snps_sent          = 0;
    retired_total      = 0;
    fwd_total          = 0;
    link_total         = 0;
    displace_total     = 0;
    behind_total       = 0;
    stale_total        = 0;
    squash_retire_total = 0;
    front_retire_total = 0;
    order_window_total = 0;
    order_aw_total     = 0;
    stale_window_total = 0;
    stale_lookup_total = 0;
    rearm_total        = 0;
    retry_total        = 0;
    rec_first_checks   = 0;
    rec_store_checks   = 0;
    rec_reuse_checks   = 0;
    rec_after_reset_checks = 0;
    log_reset_cycle    = 0;
    for (int m = 0; m < NB_MSHRS; m++) begin
      row_q[m]             = '0;
      row_seen[m]          = 1'b0;
      row_reused[m]        = 1'b0;
      taken_since_reset[m] = 0;
    end
    drive_idle();
    apply_reset(4);
    env_on = 1'b1;

    test_chain_order();
    test_quota();
    test_forward_pin();
    test_write_beat();
    test_upgrade();
    test_cleanup();
    test_snoop_count();
    test_front_retire();
    test_payload_store();
    test_write_order();
    test_tail_forward();

    random_phase(4000, 8, -1);
    random_phase(4000, 64, 1500);
    k_rdy_snp  = 25;
    k_rdy_dat  = 30;
    k_rdy_wr   = 30;
    k_core_req = 60;
    k_wb       = 40;
    random_phase(3000, 4, 900);

    $display("retired %0d, forwarded %0d, linked %0d, displaced %0d, cleanups %0d, retries %0d",
             retired_total, fwd_total, link_total, displace_total, cleanup_passes, retry_total);
    $display("squashed passes %0d, SNPs %0d, P4 insertions in front of a retiring head %0d",
             rearm_total, snps_sent, front_retire_total);
    $display("P4 insertions behind passed trackers %0d, stale re-passes %0d", behind_total,
             stale_total);
    $display("retirements beside a squashed P1 lookup of the line %0d", squash_retire_total);
    $display("P1 records: %0d first passes, %0d store reads, %0d of a reused MSHR, %0d after reset",
             rec_first_checks, rec_store_checks, rec_reuse_checks, rec_after_reset_checks);
    $display("writes owed behind an unsent write of the line %0d, AWs in order %0d", order_window_total,
             order_aw_total);
    $display("newer data behind a draining WBB %0d, P1 lookups that met it %0d", stale_window_total,
             stale_lookup_total);
    if (fwd_total == 0 || link_total == 0 || displace_total == 0 || cleanup_passes == 0 ||
        retry_total == 0 || rearm_total == 0 || front_retire_total == 0 || behind_total == 0 ||
        squash_retire_total == 0 || rec_first_checks == 0 || rec_store_checks == 0 ||
        rec_reuse_checks == 0 || rec_after_reset_checks == 0) begin
      tb_util::fail("the random streams missed a case they are meant to reach");
    end
    finish_test();
  end

endmodule
