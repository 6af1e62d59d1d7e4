// Unit testbench of the class counters and verdict against a model of the learning rules

module tb_verdict;

  import nb_pkg::*;
  import nb_tag_pkg::*;

  localparam int unsigned PulseDelay = 3;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           evt_valid;
  nb_lrn_evt_t                    evt;
  logic                           static_mode;
  logic        [             3:0] static_n;
  nb_core_t                       read_core;
  logic        [            31:0] read_l;
  logic        [            31:0] read_e;
  logic        [            31:0] read_e4;
  logic                           verdict_valid;
  logic        [NB_VERDICT_W-1:0] verdict;

  nb_learn dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_lrn_evt_valid_p5(evt_valid),
    .pipe_lrn_evt_p5      (evt),
    .reg_lrn_static       (static_mode),
    .reg_lrn_static_n     (static_n),
    .reg_lrn_core         (read_core),
    .lrn_reg_learn_l      (read_l),
    .lrn_reg_learn_e      (read_e),
    .lrn_reg_learn_e4     (read_e4),
    .lrn_l2_verdict_valid (verdict_valid),
    .lrn_l2_verdict       (verdict)
  );

  always #5 clk = !clk;

  int unsigned seed = 1;
  int          checks = 0;
  int          pulses = 0;
  int          back_to_back = 0;
  int          last_pulse = -10;
  int          saturated = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (seed %0d)", reason, seed);
    $fatal(1, "tb_verdict failed");
  endtask

  // Model state, written from the learning rules
  int                    model_l      [NB_CORES] [4];
  int                    model_e      [NB_CORES] [5];
  int                    model_samples[NB_CORES];
  bit [NB_VERDICT_W-1:0] model_vector;

  // Expected pulses by cycle
  bit [NB_VERDICT_W-1:0] expect_vector[int];
  int                    cycle = 0;

  function automatic int msb(int value);
    int position = 0;
    for (int bit_index = 0; bit_index < 31; bit_index++) begin
      if (value >= (1 << bit_index)) position = bit_index;
    end
    return position;
  endfunction

  // One event into the model; returns 1 when it publishes
  function automatic bit model_event(nb_lrn_evt_t e, bit use_static, int use_n);
    int c = int'(e.core);
    int k = int'(e.cls);
    int sum;
    int n;
    bit publish = 0;
    if (e.read_hit && e.sample && (k <= 3)) begin
      if (model_l[c][k] < 255) model_l[c][k]++;
    end
    if (e.evict && e.sample && (k <= 4)) begin
      if (model_e[c][k] < 255) model_e[c][k]++;
      else saturated++;
      model_samples[c] = (model_samples[c] + 1) % 128;
      if (model_samples[c] == 0) begin
        publish = 1;
        sum = 0;
        for (int j = 0; j < 5; j++) sum += model_e[c][j];
        if (use_static) n = use_n;
        else if (model_e[c][4] == 0) n = 8;
        else n = msb(sum) - msb(model_e[c][4]);
        for (int j = 0; j < 4; j++) begin
          model_vector[4*c+j] = (model_e[c][j] != 0) &&
                                ((longint'(model_l[c][j]) << n) < longint'(model_e[c][j]));
        end
        for (int j = 0; j < 4; j++) model_l[c][j] = model_l[c][j] / 2;
        for (int j = 0; j < 5; j++) model_e[c][j] = model_e[c][j] / 2;
      end
    end
    return publish;
  endfunction

  // Compare the read port with the model for one core
  task automatic check_counters(int c);
    for (int k = 0; k < 4; k++) begin
      if (read_l[8*k+:8] != 8'(model_l[c][k])) begin
        fail($sformatf("core %0d L%0d is %0d, model %0d", c, k, read_l[8*k+:8], model_l[c][k]));
      end
      if (read_e[8*k+:8] != 8'(model_e[c][k])) begin
        fail($sformatf("core %0d E%0d is %0d, model %0d", c, k, read_e[8*k+:8], model_e[c][k]));
      end
    end
    if (read_e4[7:0] != 8'(model_e[c][4])) begin
      fail($sformatf("core %0d E4 is %0d, model %0d", c, read_e4[7:0], model_e[c][4]));
    end
    if (read_e4[14:8] != 7'(model_samples[c]) || read_e4[31:15] != '0) begin
      fail($sformatf("core %0d sample count word %h, model %0d", c, read_e4, model_samples[c]));
    end
    checks++;
  endtask

  // Check the sideband in the current cycle
  task automatic check_verdict();
    if (expect_vector.exists(cycle)) begin
      if (!verdict_valid) fail($sformatf("no pulse in cycle %0d", cycle));
      if (verdict !== expect_vector[cycle]) begin
        fail($sformatf("vector %h, model %h in cycle %0d", verdict, expect_vector[cycle], cycle));
      end
      if (last_pulse == cycle - 1) back_to_back++;
      last_pulse = cycle;
      pulses++;
      expect_vector.delete(cycle);
    end else if (verdict_valid) begin
      fail($sformatf("unexpected pulse in cycle %0d", cycle));
    end
    checks++;
  endtask

  // Drive one event for the coming edge and feed the model
  task automatic drive(bit valid, nb_lrn_evt_t e);
    evt_valid = valid;
    evt       = e;
    if (valid && model_event(e, static_mode, int'(static_n))) begin
      expect_vector[cycle+PulseDelay] = model_vector;
    end
  endtask

  function automatic nb_lrn_evt_t make_event(bit hit, bit evict, int c, int k, bit sample);
    nb_lrn_evt_t e = '0;
    e.read_hit = hit;
    e.evict    = evict;
    e.core     = nb_core_t'(c);
    e.cls      = nb_class_e'(k);
    e.sample   = sample;
    return e;
  endfunction

  // One cycle: check what the last edge left, then drive the next event
  task automatic step(bit valid, nb_lrn_evt_t e);
    @(negedge clk);
    cycle++;
    check_verdict();
    check_counters(int'(read_core));
    drive(valid, e);
    read_core = nb_core_t'($urandom_range(NB_CORES - 1));
  endtask

  // Worked example of the learning rules: core 3 in dynamic mode
  task automatic worked_example();
    int evicts[5] = '{40, 30, 20, 10, 27};
    int hits  [4] = '{0, 3, 10, 2};
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < hits[k]; i++) step(1, make_event(1, 0, 3, k, 1));
    end
    for (int k = 0; k < 5; k++) begin
      for (int i = 0; i < evicts[k]; i++) step(1, make_event(0, 1, 3, k, 1));
    end
    step(1, make_event(0, 1, 3, 4, 1));
    for (int i = 0; i < PulseDelay; i++) step(0, '0);
    if (verdict[15:12] != 4'b0011) fail($sformatf("worked example bits %b", verdict[15:12]));
    read_core = 4'd3;
    #1;
    if (read_e != {8'd5, 8'd10, 8'd15, 8'd20} || read_e4[7:0] != 8'd14 ||
        read_l != {8'd1, 8'd5, 8'd1, 8'd0}) begin
      fail($sformatf("worked example counters L %h E %h E4 %h", read_l, read_e, read_e4));
    end
  endtask

  // No class-4 evictions: n is 8, so L0 = 1 against E0 = 192 stays live
  task automatic no_sample_hits();
    for (int round = 0; round < 2; round++) begin
      step(1, make_event(1, 0, 13, 0, 1));
      for (int i = 0; i < 128; i++) step(1, make_event(0, 1, 13, 0, 1));
    end
    for (int i = 0; i < PulseDelay; i++) step(0, '0);
    if (verdict[52] != 1'b0) fail("class 0 of core 13 dead with E4 = 0, L0 = 1, E0 = 192");
  endtask

  // Four cores wrap in four consecutive cycles
  task automatic back_to_back_wraps();
    for (int c = 8; c < 12; c++) begin
      while (model_samples[c] != 127) step(1, make_event(0, 1, c, $urandom_range(4), 1));
    end
    for (int c = 8; c < 12; c++) step(1, make_event(0, 1, c, $urandom_range(4), 1));
  endtask

  initial begin
    automatic int cycles = 200000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    evt_valid   = 1'b0;
    evt         = '0;
    static_mode = 1'b0;
    static_n    = 4'd3;
    read_core   = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    if (verdict !== '0 || verdict_valid !== 1'b0) fail("vector not zero after reset");

    worked_example();
    back_to_back_wraps();
    no_sample_hits();

    // Random events, a few busy cores so halvings come often
    for (int i = 0; i < cycles; i++) begin
      automatic bit valid = ($urandom_range(9) != 0);
      automatic int c = $urandom_range(3) == 0 ? $urandom_range(NB_CORES - 1) : $urandom_range(3);
      automatic int kind = $urandom_range(9);
      automatic int k = $urandom_range(4);
      automatic bit sample = ($urandom_range(7) != 0);
      automatic nb_lrn_evt_t e;
      // Hit-heavy phases drive L towards saturation
      if ((i / 20000) % 3 == 1) begin
        e = make_event(kind < 7, kind >= 7, c, k, sample);
      end else begin
        e = make_event(kind < 3, kind >= 3 && kind < 8, c, k, sample);
      end
      e.alloc     = ($urandom_range(3) == 0);
      e.bypass    = ($urandom_range(3) == 0);
      e.dead_hint = ($urandom_range(3) == 0);
      e.alloc_cls = nb_class_e'($urandom_range(4));
      if (e.read_hit == 0 && e.evict == 0) e.alloc = 1'b1;
      if ($urandom_range(4999) == 0) begin
        static_mode = !static_mode;
        static_n    = 4'($urandom_range(8));
      end
      step(valid, e);
    end
    for (int i = 0; i < PulseDelay + 1; i++) step(0, '0);

    if (pulses < 100) fail($sformatf("only %0d pulses", pulses));
    if (back_to_back == 0) fail("no back-to-back pulses");
    $display("tb_verdict: %0d checks, %0d pulses, %0d back to back, %0d saturated increments",
             checks, pulses, back_to_back, saturated);
    $display("TEST PASSED");
    $finish;
  end

endmodule
