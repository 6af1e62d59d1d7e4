// Unit testbench of the learning counters, threshold and verdict sideband

module tb_learn;

  import nb_pkg::*;
  import nb_tag_pkg::*;

  localparam realtime CLK_HALF = 1.5ns;
  localparam int CLASSES = 5;
  localparam int LIVE_CLASSES = 4;
  // The verdict pulse may trail the event that caused it by this many cycles
  localparam int PULSE_LATENCY_MAX = 8;
  // Counter updates may trail their event by at most this many cycles
  localparam int COUNTER_LATENCY_MAX = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  longint cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                    pipe_lrn_evt_valid_p5 = 1'b0;
  nb_lrn_evt_t             pipe_lrn_evt_p5 = '0;
  logic                    reg_lrn_static = 1'b0;
  logic [3:0]              reg_lrn_static_n = 4'd3;
  nb_core_t                reg_lrn_core = '0;
  logic [31:0]             lrn_reg_learn_l;
  logic [31:0]             lrn_reg_learn_e;
  logic [31:0]             lrn_reg_learn_e4;
  logic                    lrn_l2_verdict_valid;
  logic [NB_VERDICT_W-1:0] lrn_l2_verdict;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [7:0] l[LIVE_CLASSES];
    logic [7:0] e[CLASSES];
    logic [6:0] count;
  } core_counters_t;

  `include "tb_learn_dut.svh"

  core_counters_t          model[NB_CORES];
  logic [NB_VERDICT_W-1:0] model_verdict;
  bit                      model_static;
  int                      model_static_n;

  function automatic logic [7:0] saturating_add(logic [7:0] value);
    return value == 8'd255 ? value : value + 8'd1;
  endfunction

  // Position of the leading one, msb(1) = 0
  function automatic int leading_one(int unsigned value);
    int position = -1;
    for (int i = 0; i < 32; i++) if (value[i]) position = i;
    return position;
  endfunction

  function automatic int threshold_shift(core_counters_t counters);
    int unsigned sum = 0;
    if (model_static) return model_static_n;
    if (counters.e[4] == 0) return 8;
    for (int k = 0; k < CLASSES; k++) sum += counters.e[k];
    return leading_one(sum) - leading_one(counters.e[4]);
  endfunction

  function automatic logic [3:0] core_verdict(core_counters_t counters);
    logic [3:0] dead = '0;
    int shift = threshold_shift(counters);
    for (int k = 0; k < LIVE_CLASSES; k++) begin
      longint unsigned scaled = longint'(counters.l[k]) << shift;
      dead[k] = counters.e[k] != 0 && scaled < longint'(counters.e[k]);
    end
    return dead;
  endfunction

  function automatic void model_reset();
    foreach (model[c]) begin
      foreach (model[c].l[k]) model[c].l[k] = '0;
      foreach (model[c].e[k]) model[c].e[k] = '0;
      model[c].count = '0;
    end
    model_verdict = '0;
  endfunction

  // Applies one event; returns 1 when it publishes a verdict
  function automatic bit model_apply(nb_lrn_evt_t evt);
    int c = int'(evt.core);
    int k = int'(evt.cls);
    if (evt.read_hit && evt.sample && k < LIVE_CLASSES) begin
      model[c].l[k] = saturating_add(model[c].l[k]);
    end
    if (!(evt.evict && evt.sample && k < CLASSES)) return 1'b0;
    model[c].e[k]  = saturating_add(model[c].e[k]);
    model[c].count = model[c].count + 7'd1;
    if (model[c].count != 0) return 1'b0;
    model_verdict[4*c+:4] = core_verdict(model[c]);
    foreach (model[c].l[i]) model[c].l[i] = model[c].l[i] >> 1;
    foreach (model[c].e[i]) model[c].e[i] = model[c].e[i] >> 1;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // Every event is kept with its cycle and the model state after it, so the
  // counters can be compared in every cycle once the unit's latency is known.
  typedef struct {
    longint         cycle;
    int             core;
    core_counters_t after;
  } applied_t;

  applied_t                applied[$];
  int                      counter_latency = -1;

  typedef struct {
    longint                  cycle;
    logic [NB_VERDICT_W-1:0] vector;
  } pulse_t;

  pulse_t                  pulses_due[$];
  int unsigned             pulses_seen = 0;
  int unsigned             pulses_expected = 0;

  // Events in the cycle right after a halving, for the same core
  int unsigned             same_core_after_halving = 0;
  int unsigned             back_to_back = 0;

  function automatic string counters_text(core_counters_t counters);
    return $sformatf("L %0d %0d %0d %0d E %0d %0d %0d %0d %0d count %0d", counters.l[0],
                     counters.l[1], counters.l[2], counters.l[3], counters.e[0], counters.e[1],
                     counters.e[2], counters.e[3], counters.e[4], counters.count);
  endfunction

  function automatic bit same_counters(core_counters_t a, core_counters_t b);
    foreach (a.l[k]) if (a.l[k] !== b.l[k]) return 1'b0;
    foreach (a.e[k]) if (a.e[k] !== b.e[k]) return 1'b0;
    return a.count === b.count;
  endfunction

  // Model state of core c as the unit should show it at cycle now
  function automatic core_counters_t expected_at(int c, longint now, output bit pending);
    core_counters_t result = '{default: '0};
    bit found = 1'b0;
    pending = 1'b0;
    for (int i = applied.size() - 1; i >= 0; i--) begin
      if (applied[i].core != c) continue;
      if (applied[i].cycle + counter_latency <= now) begin
        result = applied[i].after;
        found  = 1'b1;
        break;
      end
      pending = 1'b1;
    end
    if (!found) result = base_counters[c];
    return result;
  endfunction

  core_counters_t reset_counters;
  core_counters_t base_counters[NB_CORES];

  // Verdict pulses: in order, each one within PULSE_LATENCY_MAX of its event
  always @(posedge clk) begin
    if (rst_n && lrn_l2_verdict_valid) begin
      pulses_seen++;
      if (pulses_due.size() == 0) begin
        fail($sformatf("verdict pulse %h with no 128th sample eviction before it", lrn_l2_verdict));
      end else begin
        pulse_t due;
        due = pulses_due.pop_front();
        check(lrn_l2_verdict === due.vector,
              $sformatf("verdict %h, expected %h", lrn_l2_verdict, due.vector));
        check(cycle - due.cycle <= PULSE_LATENCY_MAX && cycle > due.cycle,
              $sformatf("verdict pulse %0d cycles after its event", cycle - due.cycle));
      end
    end
    if (rst_n && pulses_due.size() != 0 && cycle - pulses_due[0].cycle > PULSE_LATENCY_MAX) begin
      fail($sformatf("no verdict pulse within %0d cycles of the 128th sample eviction at %0d",
                     PULSE_LATENCY_MAX, pulses_due[0].cycle));
      void'(pulses_due.pop_front());
    end
  end

  // The vector changes only with a pulse
  logic [NB_VERDICT_W-1:0] verdict_before;
  always @(posedge clk) begin
    if (rst_n && !lrn_l2_verdict_valid && lrn_l2_verdict !== verdict_before)
      fail($sformatf("verdict changed from %h to %h without a pulse", verdict_before,
                     lrn_l2_verdict));
    verdict_before <= lrn_l2_verdict;
  end

  // The read port shows one core at a time. It follows the core of the last
  // event for three cycles, so every update is seen in the cycle it lands,
  // and walks over all cores otherwise.
  int rotate_core = 0;
  int force_core = -1;
  int watched_core = -1;
  longint watched_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && counter_latency >= 0) begin
      bit pending;
      int c;
      core_counters_t wanted;
      core_counters_t seen;
      c      = int'(reg_lrn_core);
      wanted = expected_at(c, cycle, pending);
      seen   = dut_counters();
      checks++;
      if (!same_counters(wanted, seen))
        fail($sformatf("core %0d counters %s, expected %s", c, counters_text(seen),
                       counters_text(wanted)));
    end
    if (pipe_lrn_evt_valid_p5) begin
      watched_core  = int'(pipe_lrn_evt_p5.core);
      watched_cycle = cycle;
    end
    if (force_core >= 0) begin
      reg_lrn_core <= nb_core_t'(force_core);
    end else if (watched_core >= 0 && cycle - watched_cycle < 3) begin
      reg_lrn_core <= nb_core_t'(watched_core);
    end else begin
      reg_lrn_core <= nb_core_t'(rotate_core);
      rotate_core = (rotate_core + 1) % NB_CORES;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  longint last_event_cycle = -10;
  int     last_event_core = -1;
  bit     last_event_halved = 1'b0;

  function automatic nb_lrn_evt_t make_event(bit read_hit, bit evict, int core, int cls,
                                             bit sample);
    nb_lrn_evt_t evt = '0;
    evt.read_hit = read_hit;
    evt.evict    = evict;
    evt.core     = nb_core_t'(core);
    evt.cls      = nb_class_e'(cls);
    evt.sample   = sample;
    return evt;
  endfunction

  // Inputs change on the falling edge. A send leaves the process at a falling
  // edge, so the next send follows in the very next cycle.
  bit at_falling_edge = 1'b0;

  // Drives one event for one cycle, then idles for gap cycles
  task automatic send(nb_lrn_evt_t evt, int gap = 0);
    applied_t entry;
    bit halved;
    if (!at_falling_edge) @(negedge clk);
    pipe_lrn_evt_valid_p5 = 1'b1;
    pipe_lrn_evt_p5       = evt;
    @(posedge clk);
    halved = model_apply(evt);
    if (cycle == last_event_cycle + 1) begin
      back_to_back++;
      if (last_event_halved && last_event_core == int'(evt.core)) same_core_after_halving++;
    end
    entry.cycle = cycle;
    entry.core  = int'(evt.core);
    entry.after = model[evt.core];
    applied.push_back(entry);
    if (applied.size() > 4096) begin
      applied_t oldest;
      oldest = applied.pop_front();
      base_counters[oldest.core] = oldest.after;
    end
    if (halved) begin
      pulses_due.push_back('{cycle: cycle, vector: model_verdict});
      pulses_expected++;
    end
    last_event_cycle  = cycle;
    last_event_core   = int'(evt.core);
    last_event_halved = halved;
    @(negedge clk);
    pipe_lrn_evt_valid_p5 = 1'b0;
    pipe_lrn_evt_p5       = '0;
    repeat (gap) @(negedge clk);
    at_falling_edge = 1'b1;
  endtask

  task automatic sample_evict(int core, int cls, int gap = 0);
    send(make_event(1'b0, 1'b1, core, cls, 1'b1), gap);
  endtask

  task automatic sample_hit(int core, int cls, int gap = 0);
    send(make_event(1'b1, 1'b0, core, cls, 1'b1), gap);
  endtask

  task automatic settle();
    repeat (PULSE_LATENCY_MAX + COUNTER_LATENCY_MAX + 2) @(posedge clk);
    at_falling_edge = 1'b0;
  endtask

  // Mode changes are made while no event is in flight
  task automatic set_mode(bit static_mode, int static_n);
    settle();
    reg_lrn_static   <= static_mode;
    reg_lrn_static_n <= 4'(static_n);
    model_static   = static_mode;
    model_static_n = static_n;
    @(posedge clk);
    at_falling_edge = 1'b0;
  endtask

  // Finds the unit's counter latency from the first event: the first cycle in
  // which core 0's counters move
  task automatic find_latency();
    longint start;
    send(make_event(1'b1, 1'b0, 0, 1, 1'b1));
    start = cycle;
    for (int waited = 0; waited <= COUNTER_LATENCY_MAX; waited++) begin
      core_counters_t seen;
      @(posedge clk);
      seen = dut_counters();
      if (seen.l[1] == 8'd1) begin
        counter_latency = int'(cycle - start);
        break;
      end
    end
    at_falling_edge = 1'b0;
    if (counter_latency < 0) fail("core 0's L(1) never moved after a sample read hit");
    $display("counter latency %0d cycles", counter_latency);
  endtask

  function automatic void expect_counters(int c, logic [7:0] l[LIVE_CLASSES],
                                          logic [7:0] e[CLASSES], string what);
    foreach (l[k])
      check(model[c].l[k] == l[k], $sformatf("%s: model L(%0d) is %0d, the specification gives %0d",
                                             what, k, model[c].l[k], l[k]));
    foreach (e[k])
      check(model[c].e[k] == e[k], $sformatf("%s: model E(%0d) is %0d, the specification gives %0d",
                                             what, k, model[c].e[k], e[k]));
  endfunction

  // The worked example of the specification, on core 3
  task automatic worked_example();
    int counts[CLASSES] = '{40, 30, 20, 10, 27};
    int hits[LIVE_CLASSES] = '{0, 3, 10, 2};
    int order[$];
    logic [NB_VERDICT_W-1:0] earlier;
    foreach (counts[k]) repeat (counts[k]) order.push_back(k);
    order.shuffle();
    foreach (order[i]) sample_evict(3, order[i], i % 3);
    foreach (hits[k]) repeat (hits[k]) sample_hit(3, k);
    check(model[3].count == 7'd127, "worked example: 127 sample evictions before the last");
    earlier = model_verdict;
    sample_evict(3, 4);
    check(model_verdict[15:12] == 4'b0011,
          $sformatf("worked example: verdict bits 15:12 are %b, expected 0011",
                    model_verdict[15:12]));
    check(((model_verdict ^ earlier) & ~(64'hF << 12)) == '0,
          "worked example changed other cores' bits");
    expect_counters(3, '{0, 1, 5, 1}, '{20, 15, 10, 5, 14}, "worked example");
    settle();
  endtask

  // L saturates at 255 and the shift keeps every bit
  task automatic saturation();
    for (int i = 0; i < 300; i++) sample_hit(5, 2);
    check(model[5].l[2] == 8'd255, "L(2) of core 5 did not saturate in the model");
    // 127 class 2 evictions then a class 4: E(2) = 127, E(4) = 1, n = 7
    for (int i = 0; i < 127; i++) sample_evict(5, 2);
    sample_evict(5, 4);
    check(model_verdict[4*5+2] == 1'b0, "core 5 class 2 dead with L(2) = 255");
    check(model[5].l[2] == 8'd127, "L(2) of core 5 not halved from 255 to 127");
    settle();
  endtask

  // E reaches 255 and the 128th eviction halves it to 127
  task automatic e_at_top();
    // After the first period E(0) = 64, after the second 96, ... the count stays
    // at 128 evictions per period, so E(0) approaches 255 at the pulse.
    for (int period = 0; period < 9; period++) begin
      for (int i = 0; i < 128; i++) sample_evict(6, 0, i % 2);
    end
    check(model[6].e[0] == 8'd127, $sformatf("E(0) of core 6 is %0d after nine periods",
                                             model[6].e[0]));
    settle();
  endtask

  // Threshold edges
  task automatic threshold_edges();
    // E4 = 0: n = 8. Class 0 seen 127 times with L(0) = 0 is dead, class 1
    // seen once with L(1) = 1 is live (256 >= 1), classes 2 and 3 have E = 0.
    for (int i = 0; i < 127; i++) sample_evict(7, 0);
    sample_hit(7, 1);
    sample_hit(7, 2);
    sample_evict(7, 1);
    check(model_verdict[4*7+:4] == 4'b0001, "E4 = 0 verdict of core 7");
    // A second period puts E(0) at 63 + 128 = 191. With one hit, 1 << 8 = 256
    // keeps class 0 live, where n = 7 would find it dead.
    sample_hit(7, 0);
    for (int i = 0; i < 128; i++) sample_evict(7, 0);
    check(model_verdict[4*7+0] == 1'b0, "E4 = 0, E(0) = 191, L(0) = 1 dead");

    // n = 0 needs msb(S) = msb(E4). A first period of class 4 only leaves
    // E4 = 64, then 32 class 1 and 96 class 4 evictions give S = 192,
    // E4 = 160. L(1) one below E(1) is dead, equal to it is live.
    for (int i = 0; i < 128; i++) sample_evict(8, 4);
    for (int i = 0; i < 32; i++) sample_evict(8, 1);
    for (int i = 0; i < 31; i++) sample_hit(8, 1);
    for (int i = 0; i < 96; i++) sample_evict(8, 4);
    check(model_verdict[4*8+1] == 1'b1, "n = 0: L(1) = 31 < E(1) = 32 not dead");
    for (int i = 0; i < 128; i++) sample_evict(9, 4);
    for (int i = 0; i < 32; i++) sample_evict(9, 1);
    for (int i = 0; i < 32; i++) sample_hit(9, 1);
    for (int i = 0; i < 96; i++) sample_evict(9, 4);
    check(model_verdict[4*9+1] == 1'b0, "n = 0: L(1) = E(1) = 32 dead");

    // Largest dynamic n from events: S = 128, E4 = 1, n = 7
    for (int i = 0; i < 127; i++) sample_evict(10, 0);
    sample_hit(10, 0);
    sample_evict(10, 4);
    check(model_verdict[4*10+0] == 1'b0, "n = 7: 1 << 7 = 128 >= 127 dead");
    for (int i = 0; i < 127; i++) sample_evict(11, 0);
    sample_evict(11, 4);
    check(model_verdict[4*11+0] == 1'b1, "n = 7: L(0) = 0 live");

    // Static mode at both ends of n
    set_mode(1'b1, 0);
    for (int i = 0; i < 100; i++) sample_evict(12, 3);
    for (int i = 0; i < 99; i++) sample_hit(12, 3);
    for (int i = 0; i < 28; i++) sample_evict(12, 4);
    check(model_verdict[4*12+3] == 1'b1, "static n = 0: 99 < 100 not dead");
    set_mode(1'b1, 8);
    for (int i = 0; i < 128; i++) sample_evict(13, 2);
    check(model_verdict[4*13+2] == 1'b1, "static n = 8: L = 0 live");
    for (int i = 0; i < 128; i++) sample_evict(13, 2);
    check(model_verdict[4*13+2] == 1'b1, "static n = 8, second period");
    set_mode(1'b0, 3);
    settle();
  endtask

  // Events that must not count
  task automatic ignored_events();
    core_counters_t earlier = model[14];
    // Non-sample evictions and hits, C4 hits, and hits and evictions with only
    // the statistics flags set
    for (int i = 0; i < 200; i++) begin
      nb_lrn_evt_t evt;
      evt = make_event(1'b0, 1'b1, 14, i % 5, 1'b0);
      evt.dead_hint = i[0];
      evt.bypass = i[1];
      send(evt);
      send(make_event(1'b1, 1'b0, 14, i % 4, 1'b0));
      send(make_event(1'b1, 1'b0, 14, 4, 1'b1));
      evt = make_event(1'b0, 1'b0, 14, i % 5, 1'b1);
      evt.alloc = 1'b1;
      evt.alloc_cls = nb_class_e'(i % 5);
      send(evt);
    end
    check(same_counters(earlier, model[14]), "model counted an event it should ignore");
    settle();
  endtask

  // An event of the same core in the cycle right after its halving event, for
  // every class and both kinds of event
  task automatic halving_then_increment();
    for (int round = 0; round < 10; round++) begin
      int c = 15;
      int k = round % CLASSES;
      while (model[c].count != 7'd127) sample_evict(c, (round + model[c].count) % CLASSES);
      sample_evict(c, k);
      if (round % 2 == 0 && k < LIVE_CLASSES) sample_hit(c, k);
      else sample_evict(c, k);
      sample_evict(c, k);
    end
    settle();
  endtask

  // Random events back to back over every core
  task automatic random_traffic(int events, int seed);
    logic [31:0] state = 32'h1234_5678 ^ 32'(seed);
    for (int i = 0; i < events; i++) begin
      int core;
      int cls;
      int kind;
      int gap;
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      core  = int'(state[3:0]) % 4 + (state[31] ? int'(state[7:4]) : 0);
      core  = core % NB_CORES;
      cls   = int'(state[10:8]) % CLASSES;
      kind  = int'(state[15:12]);
      gap   = state[20:16] == 0 ? int'(state[23:21]) : 0;
      if (kind < 7) send(make_event(1'b0, 1'b1, core, cls, kind != 0), gap);
      else if (kind < 14) send(make_event(1'b1, 1'b0, core, cls, kind != 7), gap);
      else send(make_event(1'b0, 1'b0, core, cls, 1'b1), gap);
      if (i % 5000 == 4999) set_mode(state[24], int'(state[28:25]) % 9);
    end
    settle();
  endtask

  // A reset in the middle: counters and vector clear, and no pulse follows
  task automatic reset_check();
    int latency;
    for (int i = 0; i < 100; i++) sample_evict(2, i % 5);
    @(posedge clk);
    #(CLK_HALF / 2);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    applied.delete();
    foreach (base_counters[c]) base_counters[c] = reset_counters;
    pulses_due.delete();
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(lrn_l2_verdict == '0, "verdict not zero after reset");
    latency = counter_latency;
    counter_latency = -1;
    for (int c = 0; c < NB_CORES; c++) begin
      force_core = c;
      repeat (2) @(posedge clk);
      check(same_counters(dut_counters(), reset_counters),
            $sformatf("core %0d counters not zero after reset", c));
    end
    force_core = -1;
    counter_latency = latency;
    at_falling_edge = 1'b0;
    settle();
  endtask

  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    reset_counters = '{default: '0};
    foreach (base_counters[c]) base_counters[c] = reset_counters;
    model_reset();
    model_static   = 1'b0;
    model_static_n = 3;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(lrn_l2_verdict == '0, "verdict not zero after reset");

    find_latency();
    worked_example();
    saturation();
    e_at_top();
    threshold_edges();
    ignored_events();
    halving_then_increment();
    random_traffic(20000, seed);
    reset_check();
    random_traffic(3000, seed + 1);

    check(pulses_seen == pulses_expected,
          $sformatf("%0d verdict pulses, expected %0d", pulses_seen, pulses_expected));
    check(same_core_after_halving >= 10,
          $sformatf("only %0d same-core events right after a halving", same_core_after_halving));
    $display("%0d checks, %0d pulses, %0d back-to-back events, %0d right after a halving",
             checks, pulses_seen, back_to_back, same_core_after_halving);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
