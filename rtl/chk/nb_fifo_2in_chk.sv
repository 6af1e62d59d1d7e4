// Assertions for nb_fifo_2in

module nb_fifo_2in_chk #(
    parameter int unsigned DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid[2],
    input logic                       pop,
    input logic [$clog2(DEPTH+1)-1:0] count_q
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 2;

  logic [COUNT_W-1:0] count_next;

  assign count_next = COUNT_W'(count_q) + COUNT_W'(push_valid[0]) + COUNT_W'(push_valid[1]) - COUNT_W'(pop);

  initial begin
    assert ((DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "%m: DEPTH %0d is not a power of two", DEPTH);
  end

  // Credits keep every producer within the depth
  assert property (@(posedge clk) disable iff (!rst_n) count_next <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);

endmodule

bind nb_fifo_2in nb_fifo_2in_chk #(.DEPTH(DEPTH)) u_chk (.*);
