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
  input logic                      maint_reg_cmd_done,
  input logic                      maint_reg_flush_done,
  input logic                      maint_reg_reclaim_done,
  input logic                      drain_start,
  input logic [NB_TRACKERS-1:0]    trk_maint_busy,
  input logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid,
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

  // Writes planned before the drain started: those of every tracker busy then,
  // which take their table entries while the tracker is still busy, and
  // every table entry already in use. A job that drains ends only when each
  // of them has its B.
  logic [NB_TRACKERS-1:0]    planned_trk_q;
  logic [NB_WPT_ENTRIES-1:0] planned_wpt_q;
  logic [NB_WPT_ENTRIES-1:0] wpt_valid_q;
  logic [NB_WPT_ENTRIES-1:0] wpt_taken;
  logic                      drain_job_done;

  assign wpt_taken      = mem_maint_wpt_valid & ~wpt_valid_q;
  assign drain_job_done = maint_reg_cmd_done || maint_reg_flush_done || maint_reg_reclaim_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      planned_trk_q <= '0;
      planned_wpt_q <= '0;
      wpt_valid_q   <= '0;
    end else begin
      wpt_valid_q <= mem_maint_wpt_valid;
      if (drain_start) begin
        planned_trk_q <= trk_maint_busy;
        planned_wpt_q <= mem_maint_wpt_valid;
      end else begin
        planned_trk_q <= planned_trk_q & trk_maint_busy;
        planned_wpt_q <= (planned_wpt_q | (wpt_taken & {NB_WPT_ENTRIES{planned_trk_q != '0}})) &
                         mem_maint_wpt_valid;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_job_done |-> planned_trk_q == '0 && planned_wpt_q == '0)
  else $error("%m: a job ended while a write planned before its drain had no B");

  // A drain that had table entries to wait for
  logic waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
    end else if (drain_start) begin
      waited_q <= 1'b0;
    end else if (planned_wpt_q != '0) begin
      waited_q <= 1'b1;
    end
  end

  cp_drain_waits_for_write :
  cover property (@(posedge clk) disable iff (!rst_n) drain_job_done && waited_q);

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
  .*,
  .job_q (3'(job_q)),
  .step_q(3'(step_q))
);
