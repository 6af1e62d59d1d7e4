// Stage bounds of the request slots, the retirement pick and the snoop engine
//
// Each unit sees free inputs that keep only its own contract, and every
// tracker's wait is counted against the stage's bound.

module nb_trk_stage_formal
  import nb_pkg::*;
  import nb_trk_pkg::*;
#(
  parameter int unsigned RESP_MAX = 4,
  // Longest waits in cycles. A request waits for at most N - 1 others and
  // the stall of the request in the slot, a retirement candidate waits for
  // at most one other of its kind, and every SNP of a plan is sent within
  // two turns of every tracker.
  parameter int unsigned SLOT_MSHR_MAX = NB_MSHRS * RESP_MAX - 1,
  parameter int unsigned SLOT_ALL_MAX  = NB_TRACKERS * RESP_MAX - 1,
  parameter int unsigned RETIRE_MAX    = NB_MSHRS - 1,
  parameter int unsigned SNP_MAX       = 2 * NB_TRACKERS * RESP_MAX
) (
  input logic clk,

  input  nb_mshr_vec_t  any_want_mshr,
  input  logic          any_ready_mshr,
  input  nb_trk_vec_t   any_want_all,
  input  logic          any_ready_all,
  input  nb_mshr_vec_t  any_retire_req,
  input  logic          any_load_valid [2],
  input  nb_trk_t       any_load_id    [2],
  input  logic    [1:0] any_load_cores [2],
  input  logic          any_load_inv   [2],
  input  logic          any_snp_ready
);

  localparam int unsigned NT = NB_TRACKERS;
  localparam int unsigned AgeW = 8;

  // Reset for one cycle, then run
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // ---------------------------------------------------------------------
  // Request slots, one over the MSHRs and one over every tracker

  logic                  mshr_valid;
  nb_trk_t               mshr_id;
  logic    [0:0]         mshr_data;
  nb_mshr_vec_t          mshr_load;
  logic                  all_valid;
  nb_trk_t               all_id;
  logic    [0:0]         all_data;
  nb_trk_vec_t           all_load;

  nb_trk_slot #(
    .N(NB_MSHRS),
    .W(1)
  ) u_slot_mshr (
    .clk    (clk),
    .rst_n  (rst_n),
    .want   (any_want_mshr),
    .payload('0),
    .ready  (any_ready_mshr),
    .valid  (mshr_valid),
    .id     (mshr_id),
    .data   (mshr_data),
    .load   (mshr_load)
  );

  nb_trk_slot #(
    .N(NT),
    .W(1)
  ) u_slot_all (
    .clk    (clk),
    .rst_n  (rst_n),
    .want   (any_want_all),
    .payload('0),
    .ready  (any_ready_all),
    .valid  (all_valid),
    .id     (all_id),
    .data   (all_data),
    .load   (all_load)
  );

  // ---------------------------------------------------------------------
  // Retirement pick, which advances every cycle

  nb_mshr_vec_t retire_grant;
  logic         retire_any;

  nb_trk_rr_pick #(
    .N(NB_MSHRS)
  ) u_retire (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (any_retire_req),
    .advance(1'b1),
    .grant  (retire_grant),
    .any    (retire_any)
  );

  // ---------------------------------------------------------------------
  // Snoop engine with plans of at most two target cores

  logic          load_valid  [2];
  nb_core_mask_t load_targets[2];
  nb_snp_op_e    load_op     [2];
  nb_line_addr_t snp_line    [NT];
  nb_trk_vec_t   snp_busy;
  logic          sent_valid;
  nb_trk_t       sent_id;
  nb_core_t      sent_core;
  logic          snp_valid;
  nb_snp_msg_t   snp_msg;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      load_valid[p]   = rst_n && any_load_valid[p];
      load_targets[p] = nb_core_mask_t'(any_load_cores[p]);
      load_op[p]      = any_load_inv[p] ? NB_SNP_INVALIDATE : NB_SNP_SHARED;
    end
    for (int t = 0; t < NT; t++) snp_line[t] = nb_line_addr_t'(t);
  end

  nb_snoop_engine u_snoop (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_snp_load_valid  (load_valid),
    .trk_snp_load_id     (any_load_id),
    .trk_snp_load_targets(load_targets),
    .trk_snp_load_op     (load_op),
    .trk_snp_line        (snp_line),
    .snp_trk_busy        (snp_busy),
    .snp_trk_sent_valid  (sent_valid),
    .snp_trk_sent_id     (sent_id),
    .snp_trk_sent_core   (sent_core),
    .slice_l2_snp_valid  (snp_valid),
    .l2_slice_snp_ready  (any_snp_ready),
    .slice_l2_snp_msg    (snp_msg)
  );

  // ---------------------------------------------------------------------
  // Contracts of the environment

  logic [AgeW-1:0] mshr_stall_q;
  logic [AgeW-1:0] all_stall_q;
  logic [AgeW-1:0] snp_stall_q;
  logic            past_valid_q;
  nb_mshr_vec_t    want_mshr_q;
  nb_mshr_vec_t    load_mshr_q;
  nb_trk_vec_t     want_all_q;
  nb_trk_vec_t     load_all_q;
  nb_mshr_vec_t    retire_req_q;
  nb_mshr_vec_t    retire_grant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_stall_q   <= '0;
      all_stall_q    <= '0;
      snp_stall_q    <= '0;
      past_valid_q   <= 1'b0;
      want_mshr_q    <= '0;
      load_mshr_q    <= '0;
      want_all_q     <= '0;
      load_all_q     <= '0;
      retire_req_q   <= '0;
      retire_grant_q <= '0;
    end else begin
      mshr_stall_q   <= mshr_valid && !any_ready_mshr ? mshr_stall_q + 1'b1 : '0;
      all_stall_q    <= all_valid && !any_ready_all ? all_stall_q + 1'b1 : '0;
      snp_stall_q    <= snp_valid && !any_snp_ready ? snp_stall_q + 1'b1 : '0;
      past_valid_q   <= 1'b1;
      want_mshr_q    <= any_want_mshr;
      load_mshr_q    <= mshr_load;
      want_all_q     <= any_want_all;
      load_all_q     <= all_load;
      retire_req_q   <= any_retire_req;
      retire_grant_q <= retire_grant;
    end
  end

  // A tracker asks until it is served, and two P4 ports never load one tracker
  always_comb begin
    assume (mshr_stall_q < RESP_MAX);
    assume (all_stall_q < RESP_MAX);
    assume (snp_stall_q < RESP_MAX);
    if (past_valid_q) begin
      assume ((want_mshr_q & ~load_mshr_q & ~any_want_mshr) == '0);
      assume ((want_all_q & ~load_all_q & ~any_want_all) == '0);
      assume ((retire_req_q & ~retire_grant_q & ~any_retire_req) == '0);
    end
    if (any_load_valid[0] && any_load_valid[1]) assume (any_load_id[0] != any_load_id[1]);
    for (int p = 0; p < 2; p++) begin
      if (any_load_valid[p]) assume (any_load_id[p] < nb_trk_t'(NT));
    end
  end

  // ---------------------------------------------------------------------
  // Waits, each below its stage's bound

  logic [AgeW-1:0] mshr_wait_q  [NB_MSHRS];
  logic [AgeW-1:0] all_wait_q   [NT];
  logic [AgeW-1:0] retire_wait_q[NB_MSHRS];
  logic [AgeW-1:0] snp_wait_q   [NT];
  nb_trk_vec_t     snp_loaded;

  always_comb begin
    snp_loaded = '0;
    for (int p = 0; p < 2; p++) begin
      if (load_valid[p]) snp_loaded |= nb_trk_decode(1'b1, any_load_id[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < NB_MSHRS; m++) begin
        mshr_wait_q[m]   <= '0;
        retire_wait_q[m] <= '0;
      end
      for (int t = 0; t < NT; t++) begin
        all_wait_q[t] <= '0;
        snp_wait_q[t] <= '0;
      end
    end else begin
      for (int m = 0; m < NB_MSHRS; m++) begin
        mshr_wait_q[m]   <= any_want_mshr[m] && !mshr_load[m] ? mshr_wait_q[m] + 1'b1 : '0;
        retire_wait_q[m] <= any_retire_req[m] && !retire_grant[m] ? retire_wait_q[m] + 1'b1 : '0;
      end
      for (int t = 0; t < NT; t++) begin
        all_wait_q[t] <= any_want_all[t] && !all_load[t] ? all_wait_q[t] + 1'b1 : '0;
        snp_wait_q[t] <= snp_busy[t] && !snp_loaded[t] ? snp_wait_q[t] + 1'b1 : '0;
      end
    end
  end

  for (genvar m = 0; m < NB_MSHRS; m++) begin : g_mshr
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (mshr_wait_q[m] <= SLOT_MSHR_MAX);
        assert (retire_wait_q[m] <= RETIRE_MAX);
      end
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_all
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (all_wait_q[t] <= SLOT_ALL_MAX);
        assert (snp_wait_q[t] <= SNP_MAX);
      end
    end
  end

endmodule
