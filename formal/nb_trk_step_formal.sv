// Step rules of the tracker file at four trackers, for any input sequence
//
// Every input is free, so each rule holds whatever the pipe and the units
// around it do.

module nb_trk_step_formal
  import nb_pkg::*;
  import nb_trk_pkg::*;
  import nb_io_pkg::*;
(
  input logic clk,

  // Ingress
  input logic           ing_wbb_alloc,
  input nb_trk_rec_t    ing_wbb_rec,
  input logic           ing_wbb_ready,
  input nb_trk_t        ing_wbb_ready_id,
  input logic           ing_answer_valid,
  input nb_snp_answer_t ing_answer,
  input logic           ing_ack_valid,
  input nb_ack_msg_t    ing_ack,
  input nb_trk_t        ing_query_trk,
  input nb_core_t       ing_query_core,

  // Arbiter
  input logic        arb_grant,
  input nb_trk_t     arb_grant_id,
  input logic        arb_alloc,
  input nb_trk_t     arb_alloc_id,
  input nb_trk_rec_t arb_alloc_rec,
  input logic        arb_spare_take,
  input nb_trk_t     arb_spare_id,

  // Pipe
  input logic          p1_valid,
  input nb_p1_result_t p1_result,
  input logic          cam_valid,
  input nb_line_addr_t cam_line,
  input nb_trk_t       cam_id,
  input logic          upd_valid,
  input nb_trk_t       upd_id,
  input nb_trk_plan_t  upd_plan,
  input logic          alloc_valid,
  input nb_trk_t       alloc_id,
  input nb_trk_rec_t   alloc_rec,
  input nb_trk_plan_t  alloc_plan,
  input logic          spare_free,
  input nb_trk_t       spare_free_id,

  // Data array, line buffer, memory, egress, SNP channel
  input logic        [NB_BANKS-1:0] bank_wr_done,
  input nb_trk_t     [NB_BANKS-1:0] bank_wr_done_id,
  input logic    [NB_LB_ARRAYS-1:0] lb_done_valid,
  input nb_lb_done_t [NB_LB_ARRAYS-1:0] lb_done,
  input logic                       copy_ready,
  input logic                       rd_ready,
  input logic                       rd_done,
  input nb_trk_t                    rd_done_id,
  input logic                       rd_done_err,
  input logic                       wr_ready,
  input logic                       wr_done,
  input nb_trk_t                    wr_done_id,
  input logic                       dat_ready,
  input logic                       dat_done,
  input nb_trk_t                    dat_done_id,
  input logic                       rsp_ready,
  input logic                       snp_ready,

  // Modify step and I/O port
  input nb_mshr_vec_t mod_load,
  input logic         mod_done,
  input nb_trk_t      mod_done_id,
  input nb_mshr_vec_t io_done
);

  localparam int unsigned NT = NB_TRACKERS;

  // Reset for one cycle, then run
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // ---------------------------------------------------------------------
  // Tracker file

  logic           bank_wr_done_arr [NB_BANKS];
  nb_trk_t        bank_wr_done_ids [NB_BANKS];
  logic           lb_done_valid_arr[NB_LB_ARRAYS];
  nb_lb_done_t    lb_done_arr      [NB_LB_ARRAYS];

  always_comb begin
    for (int b = 0; b < NB_BANKS; b++) begin
      bank_wr_done_arr[b] = bank_wr_done[b];
      bank_wr_done_ids[b] = bank_wr_done_id[b];
    end
    for (int k = 0; k < NB_LB_ARRAYS; k++) begin
      lb_done_valid_arr[k] = lb_done_valid[k];
      lb_done_arr[k]       = lb_done[k];
    end
  end

  logic          wbb_avail;
  nb_trk_t       wbb_id;
  logic          query_expected;
  logic          query_data;
  logic          pass_req     [NT];
  nb_trk_pass_t  pass         [NT];
  logic          mshr_free    [NB_MSHRS];
  logic    [6:0] mshr_free_cnt;
  logic          core_busy    [NB_CORES];
  logic          spare_avail;
  nb_trk_t       spare_id;
  logic          cam_hit;
  nb_trk_t       cam_tail;
  logic          cam_fwd;
  logic          stale;
  nb_pipe_rec_t  rec_out;
  nb_trk_own_t   own          [NT];
  logic          copy_valid;
  nb_trk_t       copy_src;
  nb_trk_t       copy_dst;
  logic          mem_rd_valid;
  nb_mem_req_t   mem_rd;
  logic          mem_wr_valid;
  nb_mem_req_t   mem_wr;
  logic          dat_valid;
  nb_dat_hdr_t   dat_hdr;
  logic          dat_poison;
  logic          rsp_valid;
  nb_rsp_msg_t   rsp_msg;
  logic          snp_valid;
  nb_snp_msg_t   snp_msg;
  logic          err_valid[NB_TRK_ERR_SOURCES];
  nb_err_evt_t   err      [NB_TRK_ERR_SOURCES];
  nb_mshr_vec_t  mod_want;
  nb_mod_ctl_t   mod_payload  [NB_MSHRS];
  nb_mshr_vec_t  io_ready;
  nb_mshr_vec_t  io_poison;
  nb_mshr_vec_t  io_retire;

  nb_trackers u_dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .trk_ing_wbb_avail         (wbb_avail),
    .trk_ing_wbb_id            (wbb_id),
    .ing_trk_wbb_alloc         (ing_wbb_alloc),
    .ing_trk_wbb_rec           (ing_wbb_rec),
    .ing_trk_wbb_ready         (ing_wbb_ready),
    .ing_trk_wbb_ready_id      (ing_wbb_ready_id),
    .ing_trk_snp_answer_valid  (ing_answer_valid),
    .ing_trk_snp_answer        (ing_answer),
    .ing_trk_ack_valid         (ing_ack_valid),
    .ing_trk_ack               (ing_ack),
    .ing_trk_snp_query_trk     (ing_query_trk),
    .ing_trk_snp_query_core    (ing_query_core),
    .trk_ing_snp_query_expected(query_expected),
    .trk_ing_snp_query_data    (query_data),
    .trk_arb_pass_req          (pass_req),
    .trk_arb_pass              (pass),
    .arb_trk_pass_grant_p0     (arb_grant),
    .arb_trk_pass_id_p0        (arb_grant_id),
    .trk_arb_mshr_free         (mshr_free),
    .trk_arb_mshr_free_cnt     (mshr_free_cnt),
    .trk_arb_core_busy         (core_busy),
    .trk_arb_spare_avail       (spare_avail),
    .trk_arb_spare_id          (spare_id),
    .arb_trk_alloc_p0          (arb_alloc),
    .arb_trk_alloc_id_p0       (arb_alloc_id),
    .arb_trk_alloc_rec_p0      (arb_alloc_rec),
    .arb_trk_spare_take_p0     (arb_spare_take),
    .arb_trk_spare_id_p0       (arb_spare_id),
    .pipe_all_p1_valid         (p1_valid),
    .pipe_all_p1_result        (p1_result),
    .pipe_trk_cam_valid_p1     (cam_valid),
    .pipe_trk_cam_line_p1      (cam_line),
    .pipe_trk_cam_id_p1        (cam_id),
    .trk_pipe_cam_hit_p1       (cam_hit),
    .trk_pipe_cam_tail_p1      (cam_tail),
    .trk_pipe_cam_fwd_p1       (cam_fwd),
    .trk_pipe_stale_p1         (stale),
    .trk_pipe_rec_p1           (rec_out),
    .trk_pipe_own              (own),
    .pipe_trk_upd_valid_p4     (upd_valid),
    .pipe_trk_upd_id_p4        (upd_id),
    .pipe_trk_upd_plan_p4      (upd_plan),
    .pipe_trk_alloc_valid_p4   (alloc_valid),
    .pipe_trk_alloc_id_p4      (alloc_id),
    .pipe_trk_alloc_rec_p4     (alloc_rec),
    .pipe_trk_alloc_plan_p4    (alloc_plan),
    .pipe_trk_spare_free_p4    (spare_free),
    .pipe_trk_spare_free_id_p4 (spare_free_id),
    .dat_trk_wr_done_valid     (bank_wr_done_arr),
    .dat_trk_wr_done_id        (bank_wr_done_ids),
    .lb_trk_done_valid         (lb_done_valid_arr),
    .lb_trk_done               (lb_done_arr),
    .trk_lb_copy_valid         (copy_valid),
    .lb_trk_copy_ready         (copy_ready),
    .trk_lb_copy_src           (copy_src),
    .trk_lb_copy_dst           (copy_dst),
    .trk_mem_rd_valid          (mem_rd_valid),
    .mem_trk_rd_ready          (rd_ready),
    .trk_mem_rd                (mem_rd),
    .mem_trk_rd_done_valid     (rd_done),
    .mem_trk_rd_done_id        (rd_done_id),
    .mem_trk_rd_done_err       (rd_done_err),
    .trk_mem_wr_valid          (mem_wr_valid),
    .mem_trk_wr_ready          (wr_ready),
    .trk_mem_wr                (mem_wr),
    .mem_trk_wr_done_valid     (wr_done),
    .mem_trk_wr_done_id        (wr_done_id),
    .trk_egr_dat_valid         (dat_valid),
    .egr_trk_dat_ready         (dat_ready),
    .trk_egr_dat_hdr           (dat_hdr),
    .trk_egr_dat_poison        (dat_poison),
    .egr_trk_dat_done_valid    (dat_done),
    .egr_trk_dat_done_id       (dat_done_id),
    .trk_egr_rsp_valid         (rsp_valid),
    .egr_trk_rsp_ready         (rsp_ready),
    .trk_egr_rsp               (rsp_msg),
    .slice_l2_snp_valid        (snp_valid),
    .l2_slice_snp_ready        (snp_ready),
    .slice_l2_snp_msg          (snp_msg),
    .trk_reg_err_valid         (err_valid),
    .trk_reg_err               (err),
    .trk_maint_busy            (),
    .trk_mod_want              (mod_want),
    .trk_mod_payload           (mod_payload),
    .mod_trk_load              (mod_load),
    .mod_trk_done_valid        (mod_done),
    .mod_trk_done_id           (mod_done_id),
    .trk_io_ready              (io_ready),
    .trk_io_poison             (io_poison),
    .io_trk_done               (io_done),
    .trk_io_retire             (io_retire)
  );

  // ---------------------------------------------------------------------
  // What happens to each tracker this cycle, from the ports

  nb_trk_vec_t plan;
  nb_trk_vec_t held;
  nb_trk_vec_t granted;
  nb_trk_vec_t ack_in;
  nb_trk_vec_t answer_in;
  nb_trk_vec_t rd_in;
  nb_trk_vec_t fill_in;
  nb_trk_vec_t copy_in;
  nb_trk_vec_t dat_in;
  nb_trk_vec_t rsp_in;
  nb_trk_vec_t wr_in;
  nb_trk_vec_t bank_wr_in;
  nb_trk_vec_t mod_in;
  nb_trk_vec_t io_in;

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      plan[t]      = (upd_valid && upd_id == nb_trk_t'(t)) ||
                     (alloc_valid && alloc_id == nb_trk_t'(t));
      granted[t]   = arb_grant && arb_grant_id == nb_trk_t'(t);
      ack_in[t]    = ing_ack_valid && ing_ack.trk == nb_trk_t'(t) && u_dut.ack_expect[t] &&
                     u_dut.rec_core[t] == ing_ack.core;
      answer_in[t] = ing_answer_valid && ing_answer.trk == nb_trk_t'(t) &&
                     u_dut.snp_wait[t][ing_answer.core];
      rd_in[t]     = rd_done && rd_done_id == nb_trk_t'(t);
      dat_in[t]    = dat_done && dat_done_id == nb_trk_t'(t);
      rsp_in[t]    = rsp_valid && rsp_ready && u_dut.rsp_id == nb_trk_t'(t);
      wr_in[t]     = wr_done && wr_done_id == nb_trk_t'(t);
      mod_in[t]    = mod_done && mod_done_id == nb_trk_t'(t);
      io_in[t]     = t < NB_MSHRS && io_done[t % NB_MSHRS];
      fill_in[t]   = 1'b0;
      copy_in[t]   = 1'b0;
      for (int k = 0; k < NB_LB_ARRAYS; k++) begin
        if (lb_done_valid[k] && lb_done[k].trk == nb_trk_t'(t)) begin
          if (lb_done[k].src == NB_LB_SRC_BANK) fill_in[t] = 1'b1;
          if (lb_done[k].src == NB_LB_SRC_COPY) copy_in[t] = 1'b1;
        end
      end
      bank_wr_in[t] = 1'b0;
      for (int b = 0; b < NB_BANKS; b++) begin
        if (bank_wr_done[b] && bank_wr_done_id[b] == nb_trk_t'(t)) bank_wr_in[t] = 1'b1;
      end
    end
  end

  // A pass of the tracker at P1, or a chain event that puts it behind
  // another tracker
  assign held = u_dut.ev_p1_link | u_dut.ev_p1_fwd | u_dut.ev_displace | u_dut.ev_p4_block |
                nb_trk_decode(u_dut.p1_own, u_dut.p1_id_q);

  // ---------------------------------------------------------------------
  // One cycle of history

  logic        past_q;
  nb_trk_vec_t plan_q;
  nb_trk_vec_t held_q;
  nb_trk_vec_t clear_q;
  nb_trk_vec_t fresh_q;
  nb_trk_vec_t ack_in_q;
  nb_trk_vec_t answer_in_q;
  nb_core_t    answer_core_q;
  nb_trk_vec_t rd_in_q;
  nb_trk_vec_t fill_in_q;
  nb_trk_vec_t copy_in_q;
  nb_trk_vec_t dat_in_q;
  nb_trk_vec_t rsp_in_q;
  nb_trk_vec_t wr_in_q;
  nb_trk_vec_t bank_wr_in_q;
  nb_trk_vec_t mod_in_q;
  nb_trk_vec_t io_in_q;
  nb_trk_vec_t retire_q;
  nb_trk_vec_t pass_keep_q;
  nb_trk_vec_t wake_q;
  nb_trk_vec_t rd_keep_q;
  nb_trk_vec_t copy_keep_q;
  nb_trk_vec_t dat_keep_q;
  nb_trk_vec_t rsp_keep_q;
  nb_trk_vec_t wr_keep_q;
  nb_trk_vec_t mod_keep_q;
  nb_trk_vec_t io_keep_q;
  nb_trk_vec_t retire_keep_q;

  nb_trk_vec_t quiet;
  assign quiet = ~plan & ~held & ~u_dut.u_table.clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_q <= 1'b0;
    end else begin
      past_q <= 1'b1;
    end
    plan_q        <= plan;
    held_q        <= held;
    clear_q       <= u_dut.u_table.clear;
    fresh_q       <= u_dut.u_table.fresh;
    ack_in_q      <= ack_in;
    answer_in_q   <= answer_in;
    answer_core_q <= ing_answer.core;
    rd_in_q       <= rd_in & ~u_dut.u_table.owner_miss;
    fill_in_q     <= fill_in;
    copy_in_q     <= copy_in;
    dat_in_q      <= dat_in;
    rsp_in_q      <= rsp_in;
    wr_in_q       <= wr_in;
    bank_wr_in_q  <= bank_wr_in;
    mod_in_q      <= mod_in;
    io_in_q       <= io_in;
    retire_q      <= u_dut.retire;
    pass_keep_q   <= u_dut.pass_req & ~u_dut.ev_grant & ~u_dut.u_table.clear;
    wake_q        <= u_dut.waiting & u_dut.ev_unblock & quiet;
    rd_keep_q     <= u_dut.want_rd & ~u_dut.ev_rd_load & ~rd_in & quiet;
    copy_keep_q   <= u_dut.want_copy & ~u_dut.ev_copy_load & ~copy_in & quiet;
    dat_keep_q    <= u_dut.want_dat & ~u_dut.ev_dat_load & ~dat_in & quiet;
    rsp_keep_q    <= u_dut.want_rsp & ~u_dut.ev_rsp_load & ~rsp_in & quiet;
    wr_keep_q     <= u_dut.want_wr & ~u_dut.ev_wr_load & ~wr_in & quiet;
    mod_keep_q    <= u_dut.want_mod & ~u_dut.ev_mod_load & ~mod_in & quiet;
    io_keep_q     <= u_dut.io_ready & ~io_in & quiet;
    retire_keep_q <= u_dut.retire_ok & ~u_dut.retire & ~granted & ~u_dut.ev_pin & quiet;
  end

  // ---------------------------------------------------------------------
  // Rules

  for (genvar t = 0; t < NT; t++) begin : g_rule
    always_ff @(posedge clk) begin
      if (rst_n && past_q) begin
        // Completions clear what waits for them, unless a new plan arrives
        if (!plan_q[t]) begin
          if (ack_in_q[t]) assert (!u_dut.u_table.ack_need_q[t]);
          if (answer_in_q[t]) assert (!u_dut.snp_wait[t][answer_core_q]);
          if (rd_in_q[t]) assert (!u_dut.u_table.rd_need_q[t]);
          if (fill_in_q[t]) assert (!u_dut.u_table.bank_rd_q[t]);
          if (copy_in_q[t]) assert (!u_dut.u_table.copy_need_q[t]);
          if (dat_in_q[t]) assert (!u_dut.u_table.dat_need_q[t]);
          if (rsp_in_q[t]) assert (!u_dut.u_table.rsp_need_q[t]);
          if (wr_in_q[t]) assert (!u_dut.u_table.wr_need_q[t] && !u_dut.u_table.wr_cond_q[t]);
          if (bank_wr_in_q[t]) assert (!u_dut.u_table.bank_wr_q[t]);
          if (mod_in_q[t]) assert (!u_dut.u_table.mod_need_q[t]);
          if (io_in_q[t]) assert (!u_dut.u_table.io_need_q[t]);
        end
        if (retire_q[t] && !fresh_q[t]) assert (!u_dut.busy[t]);

        // Requests stay up until served
        if (pass_keep_q[t]) assert (u_dut.pass_req[t] || u_dut.waiting[t]);
        if (wake_q[t]) assert (u_dut.pass_req[t]);
        if (rd_keep_q[t]) assert (u_dut.want_rd[t]);
        if (copy_keep_q[t]) assert (u_dut.want_copy[t]);
        if (dat_keep_q[t]) assert (u_dut.want_dat[t]);
        if (rsp_keep_q[t]) assert (u_dut.want_rsp[t]);
        if (wr_keep_q[t]) assert (u_dut.want_wr[t]);
        if (mod_keep_q[t]) assert (u_dut.want_mod[t]);
        if (io_keep_q[t]) assert (u_dut.io_ready[t]);
        if (retire_keep_q[t]) assert (u_dut.retire_ok[t]);
      end
    end
  end

endmodule
