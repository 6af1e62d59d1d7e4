// Unit testbench of the learning and statistics registers against a model of the register map

module tb_learn_regs;

  import nb_pkg::*;
  import nb_tag_pkg::*;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic        [NB_APB_ADDR_W-1:0] paddr;
  logic        [             31:0] pwdata;
  logic        [              3:0] pstrb;
  logic                            reg_hit;
  logic        [             31:0] reg_rdata;
  logic                            evt_valid;
  nb_lrn_evt_t                     evt;
  logic                            lrn_static;
  logic        [              3:0] lrn_static_n;
  nb_core_t                        lrn_core;
  logic        [             31:0] learn_l;
  logic        [             31:0] learn_e;
  logic        [             31:0] learn_e4;
  logic                            verdict_valid;
  logic        [ NB_VERDICT_W-1:0] verdict;

  nb_learn_regs dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rst_live             (rst_n),
    .apb_slice_psel       (psel),
    .apb_slice_penable    (penable),
    .apb_slice_pwrite     (pwrite),
    .apb_slice_paddr      (paddr),
    .apb_slice_pwdata     (pwdata),
    .apb_slice_pstrb      (pstrb),
    .learn_reg_hit        (reg_hit),
    .learn_reg_rdata      (reg_rdata),
    .pipe_lrn_evt_valid_p5(evt_valid),
    .pipe_lrn_evt_p5      (evt),
    .reg_lrn_static       (lrn_static),
    .reg_lrn_static_n     (lrn_static_n),
    .reg_lrn_core         (lrn_core),
    .lrn_reg_learn_l      (learn_l),
    .lrn_reg_learn_e      (learn_e),
    .lrn_reg_learn_e4     (learn_e4),
    .lrn_l2_verdict_valid (verdict_valid),
    .lrn_l2_verdict       (verdict)
  );

  nb_learn u_learn (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_lrn_evt_valid_p5(evt_valid),
    .pipe_lrn_evt_p5      (evt),
    .reg_lrn_static       (lrn_static),
    .reg_lrn_static_n     (lrn_static_n),
    .reg_lrn_core         (lrn_core),
    .lrn_reg_learn_l      (learn_l),
    .lrn_reg_learn_e      (learn_e),
    .lrn_reg_learn_e4     (learn_e4),
    .lrn_l2_verdict_valid (verdict_valid),
    .lrn_l2_verdict       (verdict)
  );

  always #5 clk = !clk;

  int unsigned seed = 1;
  int          reads = 0;
  int          writes = 0;
  int          clears = 0;
  int          clear_races = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (seed %0d)", reason, seed);
    $fatal(1, "tb_learn_regs failed");
  endtask

  // Model of the registers and counters
  bit [31:0] model_stat    [       5] [4];
  int        model_l       [NB_CORES] [4];
  int        model_e       [NB_CORES] [5];
  int        model_samples [NB_CORES];
  bit [31:0] model_ctrl;
  int        pulses_pending[       $];
  bit [31:0] model_pulses;
  int        cycle = 0;

  // Counters as the learning rules give them; the verdict itself is checked by tb_verdict
  task automatic model_event(nb_lrn_evt_t e);
    int c = int'(e.core);
    int k = int'(e.cls);
    if (e.read_hit) model_stat[k][0]++;
    if (e.alloc) model_stat[int'(e.alloc_cls)][1]++;
    if (e.bypass) model_stat[k][2]++;
    if (e.dead_hint) model_stat[k][3]++;
    if (e.read_hit && e.sample && k <= 3 && model_l[c][k] < 255) model_l[c][k]++;
    if (e.evict && e.sample) begin
      if (model_e[c][k] < 255) model_e[c][k]++;
      model_samples[c] = (model_samples[c] + 1) % 128;
      if (model_samples[c] == 0) begin
        for (int j = 0; j < 4; j++) model_l[c][j] /= 2;
        for (int j = 0; j < 5; j++) model_e[c][j] /= 2;
        pulses_pending.push_back(cycle + 3);
      end
    end
  endtask

  // Expected word for an address, and whether it is mapped
  function automatic bit model_read(logic [11:0] addr, output bit [31:0] value);
    int c = int'(addr[7:4]);
    value = '0;
    if (addr[1:0] != 2'd0) return 0;
    if (addr == 12'h100) begin
      value = model_ctrl;
      return 1;
    end
    if (addr == 12'h10C) begin
      value = model_pulses;
      return 1;
    end
    if (addr == 12'h104 || addr == 12'h108 || addr == 12'h110) begin
      // The vector is compared with the sideband in the read task
      return 1;
    end
    if (addr >= 12'h140 && addr <= 12'h18C) begin
      value = model_stat[int'(addr[7:4])-4][int'(addr[3:2])];
      return 1;
    end
    if (addr[11:8] == 4'h6 && addr[3:2] != 2'd3) begin
      case (addr[3:2])
        2'd0: for (int k = 0; k < 4; k++) value[8*k+:8] = 8'(model_l[c][k]);
        2'd1: for (int k = 0; k < 4; k++) value[8*k+:8] = 8'(model_e[c][k]);
        default: value = {17'd0, 7'(model_samples[c]), 8'(model_e[c][4])};
      endcase
      return 1;
    end
    return 0;
  endfunction

  function automatic nb_lrn_evt_t random_event();
    nb_lrn_evt_t e = '0;
    int          kind = $urandom_range(5);
    e.core      = nb_core_t'($urandom_range(3));
    e.cls       = nb_class_e'($urandom_range(4));
    e.sample    = ($urandom_range(1) == 0);
    e.read_hit  = (kind == 0);
    e.evict     = (kind >= 1 && kind <= 3);
    e.dead_hint = e.evict && !e.sample && ($urandom_range(1) == 0);
    e.bypass    = e.evict && ($urandom_range(2) == 0);
    e.alloc     = (kind == 4) || (e.evict && !e.bypass && ($urandom_range(1) == 0));
    e.alloc_cls = nb_class_e'($urandom_range(4));
    return e;
  endfunction

  // One cycle: drive this cycle's APB phase and event at the falling edge
  task automatic cycle_drive(bit busy);
    nb_lrn_evt_t e = random_event();
    evt_valid = busy && ($urandom_range(3) != 0);
    evt       = e;
    cycle++;
    if (evt_valid) model_event(e);
    while (pulses_pending.size() != 0 && pulses_pending[0] <= cycle) begin
      void'(pulses_pending.pop_front());
      model_pulses++;
    end
  endtask

  // An APB transfer with events running underneath. Read data is registered
  // in the setup phase, so it shows the model as it was before that cycle's
  // event.
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit busy);
    bit [31:0] want;
    bit        mapped;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    mapped  = model_read(addr, want);
    if (addr == 12'h104) want = verdict[31:0];
    if (addr == 12'h108) want = verdict[63:32];
    cycle_drive(busy);
    @(negedge clk);
    penable = 1'b1;
    if (reg_hit !== mapped)
      fail($sformatf("address %h mapped %b, model %b", addr, reg_hit, mapped));
    if (!write && mapped && reg_rdata !== want) begin
      fail($sformatf("read %h gave %h, model %h", addr, reg_rdata, want));
    end
    if (write && addr == 12'h100 && strb[0]) begin
      model_ctrl = {24'd0, (data[7:4] > 4'd8) ? 4'd8 : data[7:4], 3'd0, data[0]};
    end
    cycle_drive(busy);
    // A clear wins over the event of its own access cycle
    if (write && addr == 12'h110 && strb[0] && data[0]) begin
      if (evt_valid) clear_races++;
      foreach (model_stat[k, kind]) model_stat[k][kind] = '0;
      clears++;
    end
    if (write) writes++;
    else reads++;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    cycle_drive(busy);
  endtask

  function automatic logic [11:0] random_addr();
    case ($urandom_range(
        5
    ))
      0: return 12'h100 + 12'(4 * $urandom_range(4));
      1, 2: return 12'h140 + 12'(4 * $urandom_range(19));
      3: return 12'h600 + 12'(16 * $urandom_range(3)) + 12'(4 * $urandom_range(3));
      4: return 12'h114 + 12'(4 * $urandom_range(10));
      default: return (12'h100 + 12'($urandom_range(255))) | 12'h600 * 12'($urandom_range(1));
    endcase
  endfunction

  initial begin
    automatic int transfers = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("transfers=%d", transfers));
    void'($urandom(seed));
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    evt_valid  = 1'b0;
    evt        = '0;
    model_ctrl = 32'h0000_0030;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Reset values and the clamp
    apb(0, 12'h100, '0, '0, 0);
    apb(1, 12'h100, 32'hFFFF_FFF1, 4'h1, 0);
    apb(0, 12'h100, '0, '0, 0);
    if (lrn_static !== 1'b1 || lrn_static_n !== 4'd8) fail("STATIC_N not clamped to 8");
    apb(1, 12'h100, 32'h0000_0050, 4'hE, 0);
    apb(0, 12'h100, '0, '0, 0);
    apb(1, 12'h100, 32'h0000_0050, 4'h1, 0);
    if (lrn_static !== 1'b0 || lrn_static_n !== 4'd5) fail("NB_LEARN_CTRL write lost");

    // Random transfers under traffic
    for (int i = 0; i < transfers; i++) begin
      automatic int pick = $urandom_range(19);
      automatic bit busy = ($urandom_range(3) != 0);
      if (pick == 0) begin
        apb(1, 12'h110, 32'(($urandom_range(1))), 4'($urandom_range(15)), busy);
      end else if (pick == 1) begin
        apb(1, 12'h100, $urandom, 4'($urandom_range(15)), busy);
      end else if (pick == 2) begin
        apb(1, random_addr(), $urandom, 4'hF, busy);
      end else begin
        apb(0, random_addr(), '0, '0, busy);
      end
      repeat ($urandom_range(
          2
      )) begin
        @(negedge clk);
        cycle_drive(busy);
      end
    end

    if (clears < 50 || clear_races == 0)
      fail($sformatf("%0d clears, %0d raced", clears, clear_races));
    if (model_pulses < 10) fail($sformatf("only %0d verdict pulses", model_pulses));
    $display("tb_learn_regs: %0d reads, %0d writes, %0d clears (%0d with an event), %0d pulses",
             reads, writes, clears, clear_races, model_pulses);
    $display("TEST PASSED");
    $finish;
  end

endmodule
