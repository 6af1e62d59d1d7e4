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
  input logic                      maint_reg_flush_done,
  input logic                      maint_reg_reclaim_done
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

endmodule

bind nb_maint nb_maint_chk #(.DeferW(DeferW)) u_chk (.*);
