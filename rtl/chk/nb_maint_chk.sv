// Assertions for nb_maint

module nb_maint_chk
  import nb_pkg::*;
  import nb_maint_pkg::*;
#(
  parameter int unsigned DeferW = 3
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
  input logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid
);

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

endmodule

bind nb_maint nb_maint_chk #(.DeferW(DeferW)) u_chk (.*);
