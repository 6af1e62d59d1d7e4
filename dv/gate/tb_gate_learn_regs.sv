// Routed netlist of nb_learn_regs against its RTL, from X through reset

`timescale 1ns / 1ps

module tb_gate_learn_regs;
  import nb_pkg::*;
  import nb_tag_pkg::*;

  localparam int unsigned Cycles = 2000;

  logic                     clk;
  logic                     rst_n;
  logic                     apb_slice_psel;
  logic                     apb_slice_penable;
  logic                     apb_slice_pwrite;
  logic [NB_APB_ADDR_W-1:0] apb_slice_paddr;
  logic [             31:0] apb_slice_pwdata;
  logic [              3:0] apb_slice_pstrb;
  logic                     pipe_lrn_evt_valid_p5;
  nb_lrn_evt_t              pipe_lrn_evt_p5;
  logic [             31:0] lrn_reg_learn_l;
  logic [             31:0] lrn_reg_learn_e;
  logic [             31:0] lrn_reg_learn_e4;
  logic                     lrn_l2_verdict_valid;
  logic [NB_VERDICT_W-1:0]  lrn_l2_verdict;

  // Outputs of both models, in the same order
  localparam int unsigned OutW = 1 + 32 + 1 + 4 + NB_CORE_W;

  logic                     rtl_hit;
  logic [             31:0] rtl_rdata;
  logic                     rtl_static;
  logic [              3:0] rtl_static_n;
  nb_core_t                 rtl_core;
  logic                     gate_hit;
  logic [             31:0] gate_rdata;
  logic                     gate_static;
  logic [              3:0] gate_static_n;
  logic [NB_CORE_W-1:0]     gate_core;
  logic [OutW-1:0]          rtl_out;
  logic [OutW-1:0]          gate_out;

  assign rtl_out  = {rtl_hit, rtl_rdata, rtl_static, rtl_static_n, rtl_core};
  assign gate_out = {gate_hit, gate_rdata, gate_static, gate_static_n, gate_core};

  nb_learn_regs u_rtl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rst_live             (rst_n),
    .apb_slice_psel       (apb_slice_psel),
    .apb_slice_penable    (apb_slice_penable),
    .apb_slice_pwrite     (apb_slice_pwrite),
    .apb_slice_paddr      (apb_slice_paddr),
    .apb_slice_pwdata     (apb_slice_pwdata),
    .apb_slice_pstrb      (apb_slice_pstrb),
    .learn_reg_hit        (rtl_hit),
    .learn_reg_rdata      (rtl_rdata),
    .pipe_lrn_evt_valid_p5(pipe_lrn_evt_valid_p5),
    .pipe_lrn_evt_p5      (pipe_lrn_evt_p5),
    .reg_lrn_static       (rtl_static),
    .reg_lrn_static_n     (rtl_static_n),
    .reg_lrn_core         (rtl_core),
    .lrn_reg_learn_l      (lrn_reg_learn_l),
    .lrn_reg_learn_e      (lrn_reg_learn_e),
    .lrn_reg_learn_e4     (lrn_reg_learn_e4),
    .lrn_l2_verdict_valid (lrn_l2_verdict_valid),
    .lrn_l2_verdict       (lrn_l2_verdict)
  );

  nb_learn_regs_gate u_gate (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rst_live             (rst_n),
    .apb_slice_psel       (apb_slice_psel),
    .apb_slice_penable    (apb_slice_penable),
    .apb_slice_pwrite     (apb_slice_pwrite),
    .apb_slice_paddr      (apb_slice_paddr),
    .apb_slice_pwdata     (apb_slice_pwdata),
    .apb_slice_pstrb      (apb_slice_pstrb),
    .learn_reg_hit        (gate_hit),
    .learn_reg_rdata      (gate_rdata),
    .pipe_lrn_evt_valid_p5(pipe_lrn_evt_valid_p5),
    .pipe_lrn_evt_p5      (pipe_lrn_evt_p5),
    .reg_lrn_static       (gate_static),
    .reg_lrn_static_n     (gate_static_n),
    .reg_lrn_core         (gate_core),
    .lrn_reg_learn_l      (lrn_reg_learn_l),
    .lrn_reg_learn_e      (lrn_reg_learn_e),
    .lrn_reg_learn_e4     (lrn_reg_learn_e4),
    .lrn_l2_verdict_valid (lrn_l2_verdict_valid),
    .lrn_l2_verdict       (lrn_l2_verdict)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus
  // Inputs change on the falling edge, because the netlist has a clock tree
  // of zero-delay buffers, and an input that changed on the rising edge could
  // reach a flop before its clock does.
  int unsigned seed;
  int unsigned state;
  int unsigned errors;
  int unsigned unknown_cycles;
  int unsigned reads_seen;
  int unsigned apb_phase;

  task automatic drive_idle();
    apb_slice_psel        = 1'b0;
    apb_slice_penable     = 1'b0;
    apb_slice_pwrite      = 1'b0;
    apb_slice_paddr       = '0;
    apb_slice_pwdata      = '0;
    apb_slice_pstrb       = '0;
    pipe_lrn_evt_valid_p5 = 1'b0;
    pipe_lrn_evt_p5       = '0;
    lrn_reg_learn_l       = '0;
    lrn_reg_learn_e       = '0;
    lrn_reg_learn_e4      = '0;
    lrn_l2_verdict_valid  = 1'b0;
    lrn_l2_verdict        = '0;
  endtask

  // Addresses of the learning block and of the per-core counters
  function automatic logic [NB_APB_ADDR_W-1:0] random_addr();
    logic [NB_APB_ADDR_W-1:0] addr;
    case ($urandom % 4)
      0: addr = 12'h100 + 12'(4 * ($urandom % 5));
      1: addr = 12'h140 + 12'(4 * ($urandom % 20));
      2: addr = 12'h600 + 12'(16 * ($urandom % NB_CORES)) + 12'(4 * ($urandom % 4));
      default: addr = 12'($urandom);
    endcase
    return addr;
  endfunction

  task automatic drive_random();
    // APB setup, access, idle
    case (apb_phase)
      0: begin
        apb_slice_psel    = ($urandom % 2) == 0;
        apb_slice_penable = 1'b0;
        apb_slice_pwrite  = ($urandom % 4) == 0;
        apb_slice_paddr   = random_addr();
        apb_slice_pwdata  = ($urandom % 2) ? $urandom : $urandom % 256;
        apb_slice_pstrb   = 4'($urandom);
        apb_phase         = apb_slice_psel ? 1 : 0;
      end
      default: begin
        apb_slice_penable = 1'b1;
        apb_phase         = 0;
      end
    endcase

    pipe_lrn_evt_valid_p5 = ($urandom % 2) == 0;
    pipe_lrn_evt_p5       = nb_lrn_evt_t'($urandom);
    lrn_reg_learn_l       = $urandom;
    lrn_reg_learn_e       = $urandom;
    lrn_reg_learn_e4      = $urandom;
    lrn_l2_verdict_valid  = ($urandom % 3) == 0;
    lrn_l2_verdict        = {$urandom, $urandom};
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = seed;
    void'($urandom(state));
    errors         = 0;
    unknown_cycles = 0;
    reads_seen     = 0;
    apb_phase      = 0;

    // Inputs and reset start unknown, like the netlist's flops
    rst_n = 1'bx;
    repeat (2) @(negedge clk);

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every output known, and equal to the RTL, from the first cycle out of
    // reset on
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(gate_out)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $display("ERROR cycle %0d: netlist output unknown %b", cycle, gate_out);
        end
      end
      if (gate_out !== rtl_out) begin
        errors++;
        if (errors <= 5) begin
          $display("ERROR cycle %0d: netlist %h, RTL %h", cycle, gate_out, rtl_out);
        end
      end
      if (rtl_hit && rtl_rdata != '0) begin
        reads_seen++;
      end
      if (cycle < 8) begin
        drive_idle();
      end else begin
        drive_random();
      end
    end

    $display("cycles %0d, seed %0d, reads with data %0d, unknown cycles %0d, mismatches %0d",
             Cycles, seed, reads_seen, unknown_cycles, errors);
    if (errors == 0 && unknown_cycles == 0 && reads_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
