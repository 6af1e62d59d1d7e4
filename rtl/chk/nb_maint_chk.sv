// Assertions for nb_maint

module nb_maint_chk
  import nb_pkg::*;
  import nb_maint_pkg::*;
#(
  parameter int unsigned DeferW = 3,
  parameter int unsigned SfSetW = 10,
  parameter int unsigned SlotW = 13
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      defer_push,
  input logic                      defer_pop,
  input logic [NB_MAINT_DEFER-1:0] defer_valid_q,
  input logic [DeferW:0]           defer_count_q,
  input logic                      maint_pipe_recount_commit,
  input logic                      maint_reg_flush_done,
  input logic                      maint_reg_reclaim_done,
  input logic                      maint_reg_reclaim_busy,
  input logic [2:0]                job_q,
  input logic [2:0]                step_q,
  input logic                      advance,
  input logic                      issued_revisit_q,
  input logic                      range_end,
  input logic [NB_LINE_ADDR_W:0]   cursor_q,
  input logic                      llc_walk,
  input logic                      sf_phase_q,
  input logic [SlotW:0]            slot_q,
  input logic [SfSetW:0]           sf_set_q
);

  // Encodings of nb_maint's job and step states
  localparam logic [2:0] JobRange = 3'd1;
  localparam logic [2:0] JobFlush = 3'd3;
  localparam logic [2:0] JobDamage = 3'd5;
  localparam logic [2:0] StepIssue = 3'd0;

  logic sweep_step;

  assign sweep_step = advance && (step_q == StepIssue) && !issued_revisit_q;

  // Deferred queue
  assert property (@(posedge clk) disable iff (!rst_n)
                   defer_push && !defer_pop |-> defer_count_q < (DeferW + 1)'(NB_MAINT_DEFER))
  else $error("%m: a deferred way was pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) defer_pop |-> defer_count_q != '0)
  else $error("%m: a revisit left an empty queue");

  assert property (@(posedge clk) disable iff (!rst_n)
                   $countones(defer_valid_q) == int'(defer_count_q))
  else $error("%m: queue valid bits disagree with its count");

  // A walk ends only with nothing left to revisit
  assert property (@(posedge clk) disable iff (!rst_n)
                   maint_pipe_recount_commit || maint_reg_flush_done || maint_reg_reclaim_done |->
                   defer_count_q == '0)
  else $error("%m: a walk ended with deferred ways");

  // Walk counters never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
                   sweep_step && (job_q == JobRange) |=> cursor_q > $past(cursor_q))
  else $error("%m: the range cursor wrapped");

  assert property (@(posedge clk) disable iff (!rst_n) sweep_step && llc_walk |-> !slot_q[SlotW])
  else $error("%m: an LLC walk pass issued past the last way");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sweep_step && (((job_q == JobFlush) && sf_phase_q) || (job_q == JobDamage)) |->
                   !sf_set_q[SfSetW])
  else $error("%m: an SF walk pass issued past the last SF set");

  // A range whose cursor passed its end stops issuing at once
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_q == JobRange) && (step_q == StepIssue) && range_end |=>
                   step_q != StepIssue)
  else $error("%m: a range job past its end still issues");

  // Reclaim done only with no walk pending, also none asked for in its cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   maint_reg_reclaim_done |=> !maint_reg_reclaim_busy)
  else $error("%m: reclaim done while another walk is pending");

endmodule

bind nb_maint nb_maint_chk #(
  .DeferW(DeferW),
  .SfSetW(SfSetW),
  .SlotW (SlotW)
) u_chk (
  .*
);
