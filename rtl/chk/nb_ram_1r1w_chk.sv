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

  // The register-file macros promise nothing for a read of the row written in
  // the same cycle. We hold every instance to that, also one that stays in
  // flops at its present size, so that any of them can move to a macro.
  a_read_write_row :
  assert property (@(posedge clk) !(re && we && (raddr == waddr)))
  else $error("%m: row %0d read and written in the same cycle", raddr);

endmodule

bind nb_ram_1r1w nb_ram_1r1w_chk #(.DEPTH(DEPTH)) u_row_chk (.*);
