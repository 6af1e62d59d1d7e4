// Learning control, verdict and per-class statistics registers
//
// This block serves the APB addresses 0x100 to 0x1FF and the per-core
// counters at 0x600 to 0x6FF for nb_regs. Its read data is selected while the
// APB transfer is in its setup phase and registered, so the wide mux does not
// add to the access-phase path through nb_regs.

module nb_learn_regs
  import nb_pkg::*;
  import nb_tag_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic rst_live,

  // APB
  input  logic                     apb_slice_psel,
  input  logic                     apb_slice_penable,
  input  logic                     apb_slice_pwrite,
  input  logic [NB_APB_ADDR_W-1:0] apb_slice_paddr,
  input  logic [             31:0] apb_slice_pwdata,
  input  logic [              3:0] apb_slice_pstrb,
  output logic                     learn_reg_hit,
  output logic [             31:0] learn_reg_rdata,

  // Events from P5
  input logic        pipe_lrn_evt_valid_p5,
  input nb_lrn_evt_t pipe_lrn_evt_p5,

  // Learning unit
  output logic                        reg_lrn_static,
  output logic     [             3:0] reg_lrn_static_n,
  output nb_core_t                    reg_lrn_core,
  input  logic     [            31:0] lrn_reg_learn_l,
  input  logic     [            31:0] lrn_reg_learn_e,
  input  logic     [            31:0] lrn_reg_learn_e4,
  input  logic                        lrn_l2_verdict_valid,
  input  logic     [NB_VERDICT_W-1:0] lrn_l2_verdict
);

  localparam logic [NB_APB_ADDR_W-1:0] AddrLearnCtrl = 12'h100;
  localparam logic [NB_APB_ADDR_W-1:0] AddrVerdictLo = 12'h104;
  localparam logic [NB_APB_ADDR_W-1:0] AddrVerdictHi = 12'h108;
  localparam logic [NB_APB_ADDR_W-1:0] AddrVerdictCount = 12'h10C;
  localparam logic [NB_APB_ADDR_W-1:0] AddrStatsCtrl = 12'h110;
  localparam logic [NB_APB_ADDR_W-1:0] AddrStatsFirst = 12'h140;
  localparam logic [NB_APB_ADDR_W-1:0] AddrStatsLast = 12'h18C;
  localparam logic [3:0] BlockLearn = 4'h1;
  localparam logic [3:0] BlockCounters = 4'h6;
  localparam logic [3:0] StaticNMax = 4'd8;
  localparam logic [31:0] LearnCtrlReset = 32'h0000_0030;

  // Statistic kinds at 0x140 + 0x10 k + 4 kind
  localparam int unsigned StatHits = 0;
  localparam int unsigned StatAllocs = 1;
  localparam int unsigned StatBypasses = 2;
  localparam int unsigned StatDeadHints = 3;
  localparam int unsigned StatKinds = 4;

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------

  // Gated by the copy of the synchronized reset, as in nb_regs, so an access
  // in the first cycle after the end of reset takes effect
  logic access;
  logic write_access;
  logic select_phase;

  assign access       = apb_slice_psel && apb_slice_penable && rst_live;
  assign write_access = access && apb_slice_pwrite;
  assign select_phase = apb_slice_psel && !access;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic       static_q;
  logic [3:0] static_n_q;
  logic       stats_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      static_q   <= LearnCtrlReset[0];
      static_n_q <= LearnCtrlReset[7:4];
    end else if (write_access && (apb_slice_paddr == AddrLearnCtrl) && apb_slice_pstrb[0]) begin
      static_q   <= apb_slice_pwdata[0];
      static_n_q <= (apb_slice_pwdata[7:4] > StaticNMax) ? StaticNMax : apb_slice_pwdata[7:4];
    end
  end

  assign stats_clear = write_access && (apb_slice_paddr == AddrStatsCtrl) &&
                       apb_slice_pstrb[0] && apb_slice_pwdata[0];

  assign reg_lrn_static = static_q;
  assign reg_lrn_static_n = static_n_q;

  // ---------------------------------------------------------------------------
  // Verdict count
  // ---------------------------------------------------------------------------

  logic [31:0] verdict_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_count_q <= '0;
    end else if (lrn_l2_verdict_valid) begin
      verdict_count_q <= verdict_count_q + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-class statistics
  // ---------------------------------------------------------------------------

  // A clear in the same cycle as an event wins, because the event's operation
  // took effect before the APB access completed.
  logic [StatKinds-1:0] stat_inc[NB_CLASSES];
  logic [         31:0] stat_q  [NB_CLASSES] [StatKinds];

  always_comb begin
    for (int k = 0; k < NB_CLASSES; k++) begin
      stat_inc[k] = '0;
      if (pipe_lrn_evt_valid_p5) begin
        stat_inc[k][StatHits] = pipe_lrn_evt_p5.read_hit && (pipe_lrn_evt_p5.cls == nb_class_e'(k));
        stat_inc[k][StatAllocs] = pipe_lrn_evt_p5.alloc &&
                                  (pipe_lrn_evt_p5.alloc_cls == nb_class_e'(k));
        stat_inc[k][StatBypasses] = pipe_lrn_evt_p5.bypass &&
                                    (pipe_lrn_evt_p5.cls == nb_class_e'(k));
        stat_inc[k][StatDeadHints] = pipe_lrn_evt_p5.dead_hint &&
                                     (pipe_lrn_evt_p5.cls == nb_class_e'(k));
      end
    end
  end

  for (genvar k = 0; k < NB_CLASSES; k++) begin : g_class
    for (genvar kind = 0; kind < StatKinds; kind++) begin : g_kind
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_q[k][kind] <= '0;
        end else if (stats_clear) begin
          stat_q[k][kind] <= '0;
        end else if (stat_inc[k][kind]) begin
          stat_q[k][kind] <= stat_q[k][kind] + 32'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data, registered from the setup phase
  // ---------------------------------------------------------------------------

  logic [NB_APB_ADDR_W-1:0] addr;
  logic                     select_hit;
  logic [             31:0] select_data;
  logic [              2:0] stat_class;
  logic [              1:0] stat_kind;

  assign addr         = apb_slice_paddr;
  assign reg_lrn_core = addr[7:4];
  assign stat_class   = 3'(addr[7:4] - 4'h4);
  assign stat_kind    = addr[3:2];

  always_comb begin
    select_hit  = 1'b0;
    select_data = '0;
    if (addr[1:0] == 2'd0) begin
      if (addr[11:8] == BlockLearn) begin
        select_hit = 1'b1;
        case (addr)
          AddrLearnCtrl:    select_data = {24'd0, static_n_q, 3'd0, static_q};
          AddrVerdictLo:    select_data = lrn_l2_verdict[31:0];
          AddrVerdictHi:    select_data = lrn_l2_verdict[63:32];
          AddrVerdictCount: select_data = verdict_count_q;
          AddrStatsCtrl:    select_data = '0;
          default: begin
            if ((addr >= AddrStatsFirst) && (addr <= AddrStatsLast)) begin
              select_data = stat_q[stat_class][stat_kind];
            end else begin
              select_hit = 1'b0;
            end
          end
        endcase
      end else if (addr[11:8] == BlockCounters) begin
        select_hit = 1'b1;
        case (addr[3:2])
          2'd0:    select_data = lrn_reg_learn_l;
          2'd1:    select_data = lrn_reg_learn_e;
          2'd2:    select_data = lrn_reg_learn_e4;
          default: select_hit = 1'b0;
        endcase
      end
    end
  end

  logic        read_hit_q;
  logic [31:0] read_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hit_q  <= 1'b0;
      read_data_q <= '0;
    end else if (select_phase) begin
      read_hit_q  <= select_hit;
      read_data_q <= select_data;
    end
  end

  assign learn_reg_hit   = read_hit_q;
  assign learn_reg_rdata = read_data_q;

endmodule
