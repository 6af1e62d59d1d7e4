// Assertions for nb_mem_fifo

module nb_mem_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  // No overflow, no underflow
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("%m: push into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("%m: pop from an empty FIFO");

endmodule

bind nb_mem_fifo nb_mem_fifo_chk u_chk (.*);
