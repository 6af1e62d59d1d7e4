// Line ownership and completion bound of the tracker file, as proved at four trackers

module nb_trk_props_chk
  import nb_pkg::*;
  import nb_trk_pkg::*;
#(
  // Simulation limit for a tracker that heads its chain. The proof's tighter
  // bound holds only under its fair environment.
  parameter int unsigned LIFE_LIMIT = 4096
) (
  input logic          clk,
  input logic          rst_n,
  input nb_trk_vec_t   busy,
  input nb_trk_vec_t   blocked,
  input nb_trk_vec_t   retire,
  input nb_line_addr_t line                  [NB_TRACKERS],
  input logic          pipe_trk_upd_valid_p4,
  input nb_trk_t       pipe_trk_upd_id_p4,
  input nb_trk_plan_t  pipe_trk_upd_plan_p4,
  input logic          pipe_trk_alloc_valid_p4,
  input nb_trk_t       pipe_trk_alloc_id_p4,
  input nb_trk_plan_t  pipe_trk_alloc_plan_p4
);

  // A tracker is live from the pass that takes effect until it retires. A
  // WBB whose plan only moves its data to memory or the data array is not.
  nb_trk_vec_t passed_q;
  nb_trk_vec_t drain_q;
  nb_trk_vec_t live;

  function automatic logic drains(nb_trk_plan_t plan);
    return (plan.mem_write || plan.bank_write) && plan.snoop_targets == '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
      drain_q  <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        if (pipe_trk_upd_valid_p4 && pipe_trk_upd_id_p4 == nb_trk_t'(t) &&
            !pipe_trk_upd_plan_p4.repass) begin
          passed_q[t] <= 1'b1;
          drain_q[t]  <= t >= NB_MSHRS && drains(pipe_trk_upd_plan_p4);
        end
        if (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_id_p4 == nb_trk_t'(t)) begin
          passed_q[t] <= 1'b1;
          drain_q[t]  <= drains(pipe_trk_alloc_plan_p4);
        end
        if (retire[t]) begin
          passed_q[t] <= 1'b0;
          drain_q[t]  <= 1'b0;
        end
      end
    end
  end

  assign live = busy & passed_q & ~drain_q;

  // One live tracker per line
  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int i = 0; i < NB_TRACKERS; i++) begin
      for (int j = i + 1; j < NB_TRACKERS; j++) begin
        if (live[i] && live[j] && line[i] == line[j]) line_shared = 1'b1;
      end
    end
  end

  a_one_live_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_shared);

  // A tracker at the head of its chain retires within the limit
  localparam int unsigned AgeW = $clog2(LIFE_LIMIT + 1);
  localparam logic [AgeW-1:0] AgeLimit = AgeW'(LIFE_LIMIT);

  logic [AgeW-1:0] age_q[NB_TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NB_TRACKERS; t++) age_q[t] <= '0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        if (busy[t] && !blocked[t] && !retire[t]) begin
          if (age_q[t] < AgeLimit) age_q[t] <= age_q[t] + 1'b1;
        end else begin
          age_q[t] <= '0;
        end
      end
    end
  end

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_life
    a_head_retires :
    assert property (@(posedge clk) disable iff (!rst_n) age_q[t] < AgeLimit);
  end

endmodule

bind nb_trackers nb_trk_props_chk u_props_chk (.*);
