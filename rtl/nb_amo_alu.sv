// Atomic ALU on one 32-byte beat
//
// Three register stages: we pick the 32- or 64-bit word out of the beat and
// widen both it and the operands, then add and compare at full width, then
// select the new value and put it back into the beat. The 64-bit add and the
// compares each get a stage of their own to meet 3.0 ns. A poisoned beat goes
// through unchanged, and its old value comes out with the poison.

module nb_amo_alu
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         in_valid,
    input nb_data_t     in_beat,
    input logic         in_poison,
    input nb_amo_args_t in_args,

    output logic            out_valid,
    output nb_data_t        out_beat,
    output logic            out_poison,
    output logic     [63:0] out_old
);

  // ---------------------------------------------------------------------------
  // Stage 1: word select and widening
  // ---------------------------------------------------------------------------

  logic [ 3:0][63:0] beat_dwords;
  logic [ 7:0][31:0] beat_words;
  logic [63:0]       old_word;

  assign beat_dwords = in_beat;
  assign beat_words = in_beat;
  assign old_word    = in_args.dword ? beat_dwords[in_args.offset[4:3]] :
                                       {32'd0, beat_words[in_args.offset[4:2]]};

  logic                s1_valid_q;
  nb_data_t            s1_beat_q;
  logic                s1_poison_q;
  nb_amo_args_t        s1_args_q;
  logic         [63:0] s1_old_unsigned_q;
  logic         [63:0] s1_old_signed_q;
  logic         [63:0] s1_operand_unsigned_q;
  logic         [63:0] s1_operand_signed_q;
  logic         [63:0] s1_compare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_beat_q <= in_beat;
      s1_poison_q <= in_poison;
      s1_args_q <= in_args;
      s1_old_unsigned_q <= old_word;
      s1_old_signed_q <= in_args.dword ? old_word : {{32{old_word[31]}}, old_word[31:0]};
      s1_operand_unsigned_q <= in_args.dword ? in_args.operand : {32'd0, in_args.operand[31:0]};
      s1_operand_signed_q <= in_args.dword ? in_args.operand :
                                             {{32{in_args.operand[31]}}, in_args.operand[31:0]};
      s1_compare_q <= in_args.dword ? in_args.compare : {32'd0, in_args.compare[31:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: add and compare
  // ---------------------------------------------------------------------------

  logic                s2_valid_q;
  nb_data_t            s2_beat_q;
  logic                s2_poison_q;
  nb_amo_args_t        s2_args_q;
  logic         [63:0] s2_old_q;
  logic         [63:0] s2_sum_q;
  logic                s2_less_signed_q;
  logic                s2_less_unsigned_q;
  logic                s2_equal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_beat_q          <= s1_beat_q;
      s2_poison_q        <= s1_poison_q;
      s2_args_q          <= s1_args_q;
      s2_old_q           <= s1_old_unsigned_q;
      s2_sum_q           <= s1_old_unsigned_q + s1_operand_unsigned_q;
      s2_less_signed_q   <= $signed(s1_old_signed_q) < $signed(s1_operand_signed_q);
      s2_less_unsigned_q <= s1_old_unsigned_q < s1_operand_unsigned_q;
      s2_equal_q         <= s1_old_unsigned_q == s1_compare_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: new value back into the beat
  // ---------------------------------------------------------------------------

  logic [63:0] operand;
  logic [63:0] new_value;

  assign operand = s2_args_q.dword ? s2_args_q.operand : {32'd0, s2_args_q.operand[31:0]};

  always_comb begin
    case (s2_args_q.op)
      NB_AMO_ADD:  new_value = s2_sum_q;
      NB_AMO_SWAP: new_value = operand;
      NB_AMO_CAS:  new_value = s2_equal_q ? operand : s2_old_q;
      NB_AMO_SMIN: new_value = s2_less_signed_q ? s2_old_q : operand;
      NB_AMO_SMAX: new_value = s2_less_signed_q ? operand : s2_old_q;
      NB_AMO_UMIN: new_value = s2_less_unsigned_q ? s2_old_q : operand;
      NB_AMO_UMAX: new_value = s2_less_unsigned_q ? operand : s2_old_q;
      default:     new_value = s2_old_q;
    endcase
  end

  logic     [3:0][63:0] new_dwords;
  logic     [7:0][31:0] new_words;
  nb_data_t             new_beat;

  always_comb begin
    new_dwords = s2_beat_q;
    new_words  = s2_beat_q;
    if (s2_args_q.dword) begin
      new_dwords[s2_args_q.offset[4:3]] = new_value;
      new_beat = new_dwords;
    end else begin
      new_words[s2_args_q.offset[4:2]] = new_value[31:0];
      new_beat = new_words;
    end
    if (s2_poison_q) begin
      new_beat = s2_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      out_beat   <= new_beat;
      out_poison <= s2_poison_q;
      out_old    <= s2_old_q;
    end
  end

endmodule
