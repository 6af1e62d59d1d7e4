// Testbench watchdog on trackers that head their chains for too long

module nb_head_watchdog
  import nb_pkg::*;
  import nb_trk_pkg::*;
#(
    parameter int unsigned DEFAULT_LIMIT = 4096
) (
    input logic        clk,
    input logic        rst_n,
    input nb_trk_vec_t busy,
    input nb_trk_vec_t blocked,
    input nb_trk_vec_t retire
);

  // The limit rests on how fast this testbench's L2, memory and I/O models
  // answer, not on the slice. A test whose models are slower raises it with
  // +head_limit=N.
  int unsigned limit = DEFAULT_LIMIT;
  int unsigned age                   [NB_TRACKERS];
  int unsigned longest;
  int          longest_trk;

  initial begin
    void'($value$plusargs("head_limit=%d", limit));
    foreach (age[t]) age[t] = 0;
    longest     = 0;
    longest_trk = -1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (age[t]) age[t] <= 0;
    end else begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        if (busy[t] && !blocked[t] && !retire[t]) begin
          if (age[t] < limit) age[t] <= age[t] + 1;
          if (age[t] + 1 > longest) begin
            longest     = age[t] + 1;
            longest_trk = t;
          end
        end else begin
          age[t] <= 0;
        end
      end
    end
  end

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_head
    a_head_watchdog :
    assert property (@(posedge clk) disable iff (!rst_n) age[t] < limit)
    else
      $error("%m: trk %0d has headed its chain for %0d cycles (+head_limit=%0d)", t, age[t], limit);
  end

  final
    $display(
        "head watchdog: longest wait at the head of a chain %0d cycles (trk %0d), limit %0d",
        longest,
        longest_trk,
        limit
    );

endmodule

bind nb_trackers nb_head_watchdog u_head_watchdog (.*);
