// Snoop engine: one SNP per target core of every tracker's plan
//
// A plan hands over its target mask when it arrives at P4. Each cycle in
// which the SNP register is free, a round-robin pick over the trackers with
// targets left sends the lowest remaining core of the chosen tracker, and the
// tracker file is told which core will answer.

module nb_snoop_engine
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Targets of the plans arriving at P4 (update and allocation ports)
    input logic          trk_snp_load_valid  [          2],
    input nb_trk_t       trk_snp_load_id     [          2],
    input nb_core_mask_t trk_snp_load_targets[          2],
    input nb_snp_op_e    trk_snp_load_op     [          2],
    input nb_line_addr_t trk_snp_line        [NB_TRACKERS],

    // Progress toward the tracker file
    output nb_trk_vec_t snp_trk_busy,
    output logic        snp_trk_sent_valid,
    output nb_trk_t     snp_trk_sent_id,
    output nb_core_t    snp_trk_sent_core,

    // SNP channel
    output logic        slice_l2_snp_valid,
    input  logic        l2_slice_snp_ready,
    output nb_snp_msg_t slice_l2_snp_msg
);

  nb_core_mask_t left_q     [NB_TRACKERS];
  nb_core_mask_t left_d     [NB_TRACKERS];
  nb_trk_vec_t   op_q;
  nb_trk_vec_t   busy_q;
  nb_trk_vec_t   grant;
  nb_trk_t       pick;
  logic          any;
  logic          free;
  logic          send;
  nb_core_mask_t mask;
  nb_core_mask_t first_core;
  logic          mask_any;
  nb_line_addr_t line;
  nb_trk_vec_t   load_hit   [          2];

  assign free = !slice_l2_snp_valid || l2_slice_snp_ready;
  assign send = free && any;

  nb_trk_rr_pick #(
      .N(NB_TRACKERS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (busy_q),
      .advance(free),
      .grant  (grant),
      .any    (any)
  );

  // Targets, operation and line of the chosen tracker
  assign pick = nb_trk_encode(grant);
  assign mask = left_q[pick];
  assign line = trk_snp_line[pick];

  nb_trk_find_first #(
      .N(NB_CORES)
  ) u_core (
      .bits (mask),
      .first(first_core),
      .any  (mask_any)
  );

  assign snp_trk_sent_valid = send && mask_any;
  assign snp_trk_sent_id    = pick;
  assign snp_trk_sent_core  = nb_core_encode(first_core);

  // Target masks: a plan loads its mask, a send clears one core
  for (genvar p = 0; p < 2; p++) begin : g_load
    assign load_hit[p] = nb_trk_decode(trk_snp_load_valid[p], trk_snp_load_id[p]);
  end

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (load_hit[0][t]) left_d[t] = trk_snp_load_targets[0];
      else if (load_hit[1][t]) left_d[t] = trk_snp_load_targets[1];
      else if (send && grant[t]) left_d[t] = left_q[t] & ~first_core;
      else left_d[t] = left_q[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) left_q[t] <= '0;
      op_q   <= '0;
      busy_q <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        left_q[t] <= left_d[t];
        busy_q[t] <= |left_d[t];
        if (load_hit[0][t]) op_q[t] <= trk_snp_load_op[0];
        else if (load_hit[1][t]) op_q[t] <= trk_snp_load_op[1];
      end
    end
  end

  assign snp_trk_busy = busy_q;

  // SNP register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_l2_snp_valid <= 1'b0;
      slice_l2_snp_msg   <= '0;
    end else if (free) begin
      slice_l2_snp_valid <= send;
      if (send) begin
        slice_l2_snp_msg.core <= snp_trk_sent_core;
        slice_l2_snp_msg.trk  <= snp_trk_sent_id;
        slice_l2_snp_msg.op   <= nb_snp_op_e'(op_q[pick]);
        slice_l2_snp_msg.line <= line;
      end
    end
  end

endmodule
