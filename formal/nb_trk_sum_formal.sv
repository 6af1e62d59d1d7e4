// Sum of the stage bounds along every flow of the decision table
//
// One tracker's life is walked as a list of steps, each taking between one
// cycle and its bound. A step's bound is a stage bound of trk_stage, the
// retirement hold of trk_line (checked there to its depth only), or a limit
// of the fair environment of trk_bound, each in the same words as there. The proof checks
// that every flow ends within LIFE_MAX. Which stages a tracker's life
// enters is checked against the same flows by trk_life.

module nb_trk_sum_formal
  import nb_pkg::*;
#(
  parameter int unsigned RESP_MAX      = 4,
  parameter int unsigned GRANT_MAX     = 24,
  parameter int unsigned LIFE_MAX      = 160,
  // Stage bounds as trk_stage states them
  parameter int unsigned SLOT_MSHR_MAX = NB_MSHRS * RESP_MAX - 1,
  parameter int unsigned SLOT_ALL_MAX  = NB_TRACKERS * RESP_MAX - 1,
  parameter int unsigned RETIRE_MAX    = NB_MSHRS - 1,
  parameter int unsigned SNP_MAX       = 2 * NB_TRACKERS * RESP_MAX,
  // Retirement hold as trk_line states it, fewer than NB_TRACKERS cycles
  parameter int unsigned HOLD_MAX      = NB_TRACKERS - 1
) (
  input logic       clk,
  input logic [4:0] any_flow,
  input logic       any_done
);

  localparam int unsigned AgeW = 9;
  localparam int unsigned Steps = 24;

  // Steps of a life. Each takes at least one cycle and at most its bound.
  typedef enum logic [4:0] {
    StepEnd,
    StepPipe,       // P0 to the plan at P4, 4 cycles
    StepSnpSend,    // plan to the last SNP sent, trk_stage SNP_MAX
    StepReady,      // a valid held by a low ready, RESP_MAX
    StepOwed,       // an answer or completion owed, RESP_MAX
    StepClear,      // completion to the flag cleared, 1 cycle
    StepSlotMshr,   // wait in an MSHR request slot, trk_stage SLOT_MSHR_MAX
    StepSlotAll,    // wait in a slot over all trackers, trk_stage SLOT_ALL_MAX
    StepAsk,        // work done to the pass request, 1 cycle
    StepGrant,      // pass request to P1, GRANT_MAX - 1
    StepToP4,       // P1 to P4, 3 cycles
    StepHold,       // retirement held by P1 lookups, trk_line HOLD_MAX
    StepPick,       // retirement pick, trk_stage RETIRE_MAX
    StepRetire      // the retiring cycle
  } step_e;

  localparam int unsigned Bounds[14] = '{
    1,                // StepEnd, never walked
    4,                // StepPipe
    SNP_MAX,          // StepSnpSend
    RESP_MAX,         // StepReady
    RESP_MAX,         // StepOwed
    1,                // StepClear
    SLOT_MSHR_MAX,    // StepSlotMshr
    SLOT_ALL_MAX,     // StepSlotAll
    1,                // StepAsk
    GRANT_MAX - 1,    // StepGrant
    3,                // StepToP4
    HOLD_MAX,         // StepHold
    RETIRE_MAX,       // StepPick
    1                 // StepRetire
  };

  function automatic int unsigned bound(step_e step);
    return Bounds[step];
  endfunction

  // Stages of the table in doc/formal.rst, as lists of steps
  typedef step_e stage_t[8];

  localparam stage_t Snoops   = '{StepSnpSend, StepReady, StepOwed, StepClear,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t MemRead  = '{StepSlotMshr, StepReady, StepOwed, StepClear,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t Modify   = '{StepOwed, StepOwed, StepEnd, StepEnd,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t DatAck   = '{StepSlotMshr, StepReady, StepOwed, StepClear, StepOwed,
                                  StepEnd, StepEnd, StepEnd};
  localparam stage_t Rsp      = '{StepSlotAll, StepReady, StepClear,
                                  StepEnd, StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t RspAck   = '{StepSlotAll, StepReady, StepClear, StepOwed,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t MemWrite = '{StepSlotAll, StepReady, StepOwed, StepClear,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t Owed     = '{StepOwed, StepEnd, StepEnd, StepEnd,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t HitAck   = '{StepOwed, StepOwed, StepEnd, StepEnd,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t Later    = '{StepAsk, StepGrant, StepToP4, StepClear,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t Pinned   = '{StepToP4, StepSlotMshr, StepReady, StepOwed, StepClear,
                                  StepClear, StepEnd, StepEnd};
  localparam stage_t Retire   = '{StepHold, StepPick, StepHold, StepRetire,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t First    = '{StepPipe, StepEnd, StepEnd, StepEnd,
                                  StepEnd, StepEnd, StepEnd, StepEnd};
  localparam stage_t Nothing  = '{StepEnd, StepEnd, StepEnd, StepEnd,
                                  StepEnd, StepEnd, StepEnd, StepEnd};

  // Flows of the decision table, each the longest order of its stages, from
  // the table that the life proof and its checker read too
  typedef stage_t flow_t[10];
  typedef flow_t flow_table_t[nb_trk_flow_pkg::NB_FLOWS];

  localparam int unsigned Flows = nb_trk_flow_pkg::NB_FLOWS;

  function automatic stage_t steps_of(nb_trk_flow_pkg::nb_stage_e stage);
    case (stage)
      nb_trk_flow_pkg::NB_STAGE_FIRST:     return First;
      nb_trk_flow_pkg::NB_STAGE_SNOOPS:    return Snoops;
      nb_trk_flow_pkg::NB_STAGE_MEM_READ:  return MemRead;
      nb_trk_flow_pkg::NB_STAGE_MODIFY:    return Modify;
      nb_trk_flow_pkg::NB_STAGE_DAT_ACK:   return DatAck;
      nb_trk_flow_pkg::NB_STAGE_RSP:       return Rsp;
      nb_trk_flow_pkg::NB_STAGE_RSP_ACK:   return RspAck;
      nb_trk_flow_pkg::NB_STAGE_MEM_WRITE: return MemWrite;
      nb_trk_flow_pkg::NB_STAGE_OWED:      return Owed;
      nb_trk_flow_pkg::NB_STAGE_HIT_ACK:   return HitAck;
      nb_trk_flow_pkg::NB_STAGE_LATER:     return Later;
      nb_trk_flow_pkg::NB_STAGE_PINNED:    return Pinned;
      nb_trk_flow_pkg::NB_STAGE_RETIRE:    return Retire;
      default:                             return Nothing;
    endcase
  endfunction

  function automatic flow_table_t flow_steps();
    flow_table_t table_steps;
    for (int f = 0; f < Flows; f++) begin
      for (int s = 0; s < 10; s++) table_steps[f][s] = steps_of(nb_trk_flow_pkg::NB_FLOW_TABLE[f][s]);
    end
    return table_steps;
  endfunction

  localparam flow_table_t FlowTable = flow_steps();

  // ---------------------------------------------------------------------
  // Walk

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  logic [4:0]      flow_q;
  logic [3:0]      stage_q;
  logic [2:0]      step_q;
  logic [AgeW-1:0] step_age_q;
  logic [AgeW-1:0] life_q;
  logic            done_q;
  step_e           step;

  assign step = FlowTable[flow_q][stage_q][step_q];

  // Next step in the flow, skipping the unused ones
  logic [3:0] next_stage;
  logic [2:0] next_step;
  logic       last;

  always_comb begin
    next_stage = stage_q;
    next_step  = step_q;
    last       = 1'b1;
    if (step_q != 3'd7 && FlowTable[flow_q][stage_q][step_q+1] != StepEnd) begin
      next_step = step_q + 1'b1;
      last      = 1'b0;
    end else begin
      for (int s = 9; s > 0; s--) begin
        if (s > stage_q && FlowTable[flow_q][s][0] != StepEnd) begin
          next_stage = 4'(s);
          next_step  = '0;
          last       = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      flow_q     <= any_flow;
      stage_q    <= '0;
      step_q     <= '0;
      step_age_q <= '0;
      life_q     <= '0;
      done_q     <= 1'b0;
    end else if (!done_q) begin
      life_q <= life_q + 1'b1;
      if (any_done) begin
        step_age_q <= '0;
        stage_q    <= next_stage;
        step_q     <= next_step;
        done_q     <= last;
      end else begin
        step_age_q <= step_age_q + 1'b1;
      end
    end
  end

  // Every step ends within its bound: the stage lemmas and the fair
  // environment
  always_comb begin
    assume (32'(any_flow) < Flows);
    if (started && !done_q) assume (32'(step_age_q) < bound(step));
  end

  // Bounds of the steps before the current one, and of the whole flow
  function automatic int unsigned bounds_before(int flow, int stage, int index);
    int unsigned sum;
    sum = 0;
    for (int s = 0; s < 10; s++) begin
      for (int k = 0; k < 8; k++) begin
        if ((s < stage || (s == stage && k < index)) && FlowTable[flow][s][k] != StepEnd) begin
          sum += bound(FlowTable[flow][s][k]);
        end
      end
    end
    return sum;
  endfunction

  // The life so far is within the bounds of the steps taken, which makes the
  // bound inductive
  always_ff @(posedge clk) begin
    if (started) begin
      walk_valid : assert (flow_q < Flows && stage_q < 10 &&
                           (done_q || (step != StepEnd && step <= StepRetire)));
      walk_age : assert (done_q || 32'(step_age_q) < bound(step));
      walk_sum : assert (32'(life_q) <= bounds_before(flow_q, stage_q, step_q) + 32'(step_age_q) ||
                         done_q);
      done_sum : assert (!done_q || 32'(life_q) <= bounds_before(flow_q, 10, 0));
      life_bound : assert (32'(life_q) < LIFE_MAX);
    end
  end

endmodule
