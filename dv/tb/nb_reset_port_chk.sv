// No port of the slice moves a transfer while it is in reset or walking its rows

module nb_reset_port_chk #(
    parameter int unsigned WALK_LIMIT = 144
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic req_valid,
    input logic req_ready,
    input logic wb_valid,
    input logic wb_ready,
    input logic snprsp_valid,
    input logic snprsp_ready,
    input logic ack_valid,
    input logic ack_ready,
    input logic snp_valid,
    input logic snp_ready,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic dat_valid,
    input logic dat_ready,
    input logic credit_valid,
    input logic verdict_valid,

    input logic mem_awvalid,
    input logic mem_awready,
    input logic mem_wvalid,
    input logic mem_wready,
    input logic mem_bvalid,
    input logic mem_bready,
    input logic mem_arvalid,
    input logic mem_arready,
    input logic mem_rvalid,
    input logic mem_rready,

    input logic io_awvalid,
    input logic io_awready,
    input logic io_wvalid,
    input logic io_wready,
    input logic io_bvalid,
    input logic io_bready,
    input logic io_arvalid,
    input logic io_arready,
    input logic io_rvalid,
    input logic io_rready,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready
);

  // Our own copy of the slice's reset synchronizer: the logic leaves reset on
  // the second rising edge that samples rst_n high.
  logic [1:0] high_edges;
  logic       in_reset;
  logic       walking;
  int         walk_cycles;
  int         violations = 0;
  string      first_violation = "";

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges <= 2'd0;
    else if (high_edges != 2'd2) high_edges <= high_edges + 2'd1;
  end

  assign in_reset = !rst_n || high_edges != 2'd2;
  assign walking  = !in_reset && !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_cycles <= 0;
    else if (walking) walk_cycles <= walk_cycles + 1;
    else if (in_reset) walk_cycles <= 0;
  end

  function automatic void note(input string what);
    violations++;
    if (violations == 1) first_violation = what;
    $display("[%0t] nb_reset_port_chk: ERROR: %s", $time, what);
  endfunction

  // The simulator starts every flop at a random value. A reset net that the
  // slice derives inside and that starts low never falls, so the flops on it
  // are cleared only at the first rising edge. The checks start after it.
  bit power_on_edge_seen = 1'b0;
  always @(posedge clk) power_on_edge_seen <= 1'b1;

  logic blocked;
  assign blocked = power_on_edge_seen && (in_reset || walking);

  // Transfers into the slice
  req_blocked :
  assert property (@(posedge clk) blocked |-> !(req_valid && req_ready))
  else note("REQ transfer in reset or during the walk");
  wb_blocked :
  assert property (@(posedge clk) blocked |-> !(wb_valid && wb_ready))
  else note("WB transfer in reset or during the walk");
  snprsp_blocked :
  assert property (@(posedge clk) blocked |-> !(snprsp_valid && snprsp_ready))
  else note("SNPRSP transfer in reset or during the walk");
  ack_blocked :
  assert property (@(posedge clk) blocked |-> !(ack_valid && ack_ready))
  else note("ACK transfer in reset or during the walk");
  io_aw_blocked :
  assert property (@(posedge clk) blocked |-> !(io_awvalid && io_awready))
  else note("I/O AW transfer in reset or during the walk");
  io_w_blocked :
  assert property (@(posedge clk) blocked |-> !(io_wvalid && io_wready))
  else note("I/O W transfer in reset or during the walk");
  io_ar_blocked :
  assert property (@(posedge clk) blocked |-> !(io_arvalid && io_arready))
  else note("I/O AR transfer in reset or during the walk");

  // Transfers out of the slice
  snp_blocked :
  assert property (@(posedge clk) blocked |-> !(snp_valid && snp_ready))
  else note("SNP transfer in reset or during the walk");
  rsp_blocked :
  assert property (@(posedge clk) blocked |-> !(rsp_valid && rsp_ready))
  else note("RSP transfer in reset or during the walk");
  dat_blocked :
  assert property (@(posedge clk) blocked |-> !(dat_valid && dat_ready))
  else note("DAT transfer in reset or during the walk");
  sideband_blocked :
  assert property (@(posedge clk) blocked |-> !credit_valid && !verdict_valid)
  else note("credit or verdict pulse in reset or during the walk");
  io_b_blocked :
  assert property (@(posedge clk) blocked |-> !(io_bvalid && io_bready))
  else note("I/O B transfer in reset or during the walk");
  io_r_blocked :
  assert property (@(posedge clk) blocked |-> !(io_rvalid && io_rready))
  else note("I/O R transfer in reset or during the walk");

  // Memory port, both directions
  mem_aw_blocked :
  assert property (@(posedge clk) blocked |-> !(mem_awvalid && mem_awready))
  else note("memory AW transfer in reset or during the walk");
  mem_w_blocked :
  assert property (@(posedge clk) blocked |-> !(mem_wvalid && mem_wready))
  else note("memory W transfer in reset or during the walk");
  mem_ar_blocked :
  assert property (@(posedge clk) blocked |-> !(mem_arvalid && mem_arready))
  else note("memory AR transfer in reset or during the walk");
  mem_b_blocked :
  assert property (@(posedge clk) blocked |-> !(mem_bvalid && mem_bready))
  else note("memory B transfer in reset or during the walk");
  mem_r_blocked :
  assert property (@(posedge clk) blocked |-> !(mem_rvalid && mem_rready))
  else note("memory R transfer in reset or during the walk");

  // APB answers from the end of reset, never during it
  apb_blocked :
  assert property (@(posedge clk) power_on_edge_seen && in_reset |->
      !(apb_psel && apb_penable && apb_pready))
  else note("APB access completed in reset");

  // The walk ends in time
  walk_bounded :
  assert property (@(posedge clk) walking |-> walk_cycles <= int'(WALK_LIMIT))
  else note($sformatf("initialization walk longer than %0d cycles", WALK_LIMIT));

endmodule
