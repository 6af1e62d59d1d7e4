// Assertions for nb_ram_1r1w

module nb_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 32
) (
    input logic                     clk,
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr
);

  // The wrapper has no reset, so the check starts at the second edge. Until
  // the first edge the enables come from flops that simulation starts at
  // random values, which a level-sensitive reset clears at once in silicon.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) armed_q <= 1'b1;

  // The register-file macros promise nothing for a read of the row written in
  // the same cycle. We hold every instance to that, also one that stays in
  // flops at its present size, so that any of them can move to a macro.
  a_read_write_row :
  assert property (@(posedge clk) !armed_q || !(re && we && (raddr == waddr)))
  else $error("%m: row %0d read and written in the same cycle", raddr);

endmodule

bind nb_ram_1r1w nb_ram_1r1w_chk #(.DEPTH(DEPTH)) u_row_chk (.*);
