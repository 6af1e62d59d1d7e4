// Class counters, dead threshold and verdict vector
//
// Each tag pipeline event updates the counters of one core: the core's values
// are muxed out, incremented and written back, halved when the event is the
// core's 128th sample eviction. That eviction also leaves a snapshot of the
// incremented values, from which the next stage takes the threshold n and the
// stage after it compares (L << n) < E per class and publishes the vector.
// Only one core can halve per event, so the threshold logic exists once.

module nb_learn
  import nb_pkg::*;
  import nb_tag_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Events from P5
  input logic        pipe_lrn_evt_valid_p5,
  input nb_lrn_evt_t pipe_lrn_evt_p5,

  // Control and counter read port
  input  logic            reg_lrn_static,
  input  logic     [ 3:0] reg_lrn_static_n,
  input  nb_core_t        reg_lrn_core,
  output logic     [31:0] lrn_reg_learn_l,
  output logic     [31:0] lrn_reg_learn_e,
  output logic     [31:0] lrn_reg_learn_e4,

  // Verdict sideband
  output logic                    lrn_l2_verdict_valid,
  output logic [NB_VERDICT_W-1:0] lrn_l2_verdict
);

  localparam int unsigned LiveClasses = NB_CLASSES - 1;
  localparam int unsigned CountW = 8;
  localparam int unsigned EvictCountW = 7;
  localparam int unsigned SumW = 11;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned WideW = CountW + 10;
  localparam logic [ShiftW-1:0] NoHitShift = 4'd8;

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    count_t [LiveClasses-1:0] live;
    count_t [NB_CLASSES-1:0]  evict;
    logic [EvictCountW-1:0]   samples;
  } core_counts_t;

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------

  logic event_hit;
  logic event_evict;

  assign event_hit = pipe_lrn_evt_valid_p5 && pipe_lrn_evt_p5.read_hit &&
                     pipe_lrn_evt_p5.sample && (pipe_lrn_evt_p5.cls < NB_CLASS_C4);
  assign event_evict = pipe_lrn_evt_valid_p5 && pipe_lrn_evt_p5.evict &&
                       pipe_lrn_evt_p5.sample && (pipe_lrn_evt_p5.cls <= NB_CLASS_C4);

  // ---------------------------------------------------------------------------
  // Counter update
  // ---------------------------------------------------------------------------

  core_counts_t counts_q     [NB_CORES];
  core_counts_t event_old;
  core_counts_t event_new;
  core_counts_t event_halved;
  logic         event_wrap;

  function automatic count_t saturating_inc(count_t value, logic inc);
    return (inc && (value != '1)) ? value + 1'b1 : value;
  endfunction

  assign event_old = counts_q[pipe_lrn_evt_p5.core];

  always_comb begin
    event_new = event_old;
    for (int k = 0; k < LiveClasses; k++) begin
      event_new.live[k] =
          saturating_inc(event_old.live[k], event_hit && (pipe_lrn_evt_p5.cls == nb_class_e'(k)));
    end
    for (int k = 0; k < NB_CLASSES; k++) begin
      event_new.evict[k] = saturating_inc(event_old.evict[k],
                                          event_evict && (pipe_lrn_evt_p5.cls == nb_class_e'(k)));
    end
    event_new.samples = event_old.samples + EvictCountW'(event_evict);
  end

  // The increments are applied first and the halving acts on their result
  assign event_wrap = event_evict && (event_old.samples == '1);

  always_comb begin
    event_halved = event_new;
    for (int k = 0; k < LiveClasses; k++) begin
      event_halved.live[k] = event_new.live[k] >> 1;
    end
    for (int k = 0; k < NB_CLASSES; k++) begin
      event_halved.evict[k] = event_new.evict[k] >> 1;
    end
  end

  for (genvar core = 0; core < NB_CORES; core++) begin : g_core
    logic write;

    assign write = (event_hit || event_evict) && (pipe_lrn_evt_p5.core == nb_core_t'(core));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts_q[core] <= '0;
      end else if (write) begin
        counts_q[core] <= event_wrap ? event_halved : event_new;
      end
    end
  end

  // Read port
  core_counts_t read_counts;

  assign read_counts = counts_q[reg_lrn_core];

  always_comb begin
    lrn_reg_learn_l  = '0;
    lrn_reg_learn_e  = '0;
    lrn_reg_learn_e4 = '0;
    for (int k = 0; k < LiveClasses; k++) begin
      lrn_reg_learn_l[CountW*k+:CountW] = read_counts.live[k];
      lrn_reg_learn_e[CountW*k+:CountW] = read_counts.evict[k];
    end
    lrn_reg_learn_e4[CountW-1:0]          = read_counts.evict[NB_CLASS_C4];
    lrn_reg_learn_e4[CountW+:EvictCountW] = read_counts.samples;
  end

  // ---------------------------------------------------------------------------
  // Snapshot of the wrapping core, before halving
  // ---------------------------------------------------------------------------

  logic                       snap_valid_q;
  nb_core_t                   snap_core_q;
  count_t   [LiveClasses-1:0] snap_live_q;
  count_t   [ NB_CLASSES-1:0] snap_evict_q;
  logic                       snap_static_q;
  logic     [     ShiftW-1:0] snap_static_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= event_wrap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_core_q     <= '0;
      snap_live_q     <= '0;
      snap_evict_q    <= '0;
      snap_static_q   <= 1'b0;
      snap_static_n_q <= '0;
    end else if (event_wrap) begin
      snap_core_q     <= pipe_lrn_evt_p5.core;
      snap_live_q     <= event_new.live;
      snap_evict_q    <= event_new.evict;
      snap_static_q   <= reg_lrn_static;
      snap_static_n_q <= reg_lrn_static_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold
  // ---------------------------------------------------------------------------

  function automatic logic [ShiftW-1:0] msb(logic [SumW-1:0] value);
    logic [ShiftW-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < SumW; bit_index++) begin
      if (value[bit_index]) position = ShiftW'(bit_index);
    end
    return position;
  endfunction

  logic [  SumW-1:0] evict_sum;
  logic [ShiftW-1:0] dynamic_n;
  logic [ShiftW-1:0] shift_n;

  always_comb begin
    evict_sum = '0;
    for (int k = 0; k < NB_CLASSES; k++) begin
      evict_sum = evict_sum + SumW'(snap_evict_q[k]);
    end
  end

  // No sample hits at all: n = 8, so a class is dead only with no hits of its own
  assign dynamic_n = (snap_evict_q[NB_CLASS_C4] == '0) ? NoHitShift : msb(
      evict_sum
  ) - msb(
      SumW'(snap_evict_q[NB_CLASS_C4])
  );
  assign shift_n = snap_static_q ? snap_static_n_q : dynamic_n;

  logic                       thr_valid_q;
  nb_core_t                   thr_core_q;
  count_t   [LiveClasses-1:0] thr_live_q;
  count_t   [LiveClasses-1:0] thr_evict_q;
  logic     [     ShiftW-1:0] thr_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_valid_q <= 1'b0;
    end else begin
      thr_valid_q <= snap_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_core_q  <= '0;
      thr_live_q  <= '0;
      thr_evict_q <= '0;
      thr_n_q     <= '0;
    end else if (snap_valid_q) begin
      thr_core_q  <= snap_core_q;
      thr_live_q  <= snap_live_q;
      thr_evict_q <= snap_evict_q[LiveClasses-1:0];
      thr_n_q     <= shift_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  logic [LiveClasses-1:0] dead;

  for (genvar k = 0; k < LiveClasses; k++) begin : g_dead
    logic [WideW-1:0] scaled_live;

    assign scaled_live = WideW'(thr_live_q[k]) << thr_n_q;
    assign dead[k]     = (thr_evict_q[k] != '0) && (scaled_live < WideW'(thr_evict_q[k]));
  end

  logic                    verdict_valid_q;
  logic [NB_VERDICT_W-1:0] verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= thr_valid_q;
    end
  end

  for (genvar core = 0; core < NB_CORES; core++) begin : g_verdict
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verdict_q[LiveClasses*core+:LiveClasses] <= '0;
      end else if (thr_valid_q && (thr_core_q == nb_core_t'(core))) begin
        verdict_q[LiveClasses*core+:LiveClasses] <= dead;
      end
    end
  end

  assign lrn_l2_verdict_valid = verdict_valid_q;
  assign lrn_l2_verdict       = verdict_q;

endmodule
