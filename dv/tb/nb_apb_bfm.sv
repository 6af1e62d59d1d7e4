// APB master for the slice's register port

module nb_apb_bfm
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                     apb_slice_psel,
    output logic                     apb_slice_penable,
    output logic                     apb_slice_pwrite,
    output logic [NB_APB_ADDR_W-1:0] apb_slice_paddr,
    output logic [             31:0] apb_slice_pwdata,
    output logic [              3:0] apb_slice_pstrb,
    input  logic [             31:0] slice_apb_prdata,
    input  logic                     slice_apb_pready,
    input  logic                     slice_apb_pslverr
);

  int timeout_cycles = 2000;
  // A register test turns this off to probe misaligned addresses
  bit check_alignment = 1'b1;
  int errors = 0;
  string first_error = "";
  bit busy = 1'b0;
  longint transfers = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    $display("[%0t] nb_apb_bfm: ERROR: %s", $time, msg);
  endfunction

  initial begin
    apb_slice_psel = 1'b0;
    apb_slice_penable = 1'b0;
    apb_slice_pwrite = 1'b0;
    apb_slice_paddr = '0;
    apb_slice_pwdata = '0;
    apb_slice_pstrb = '0;
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input logic write, input logic [NB_APB_ADDR_W-1:0] address,
                          input logic [31:0] wdata, input logic [3:0] strobe,
                          output logic [31:0] rdata, output logic slverr);
    int waited;
    while (busy) @(posedge clk);
    busy = 1'b1;
    if (check_alignment && address[1:0] != 2'b00) fail($sformatf("unaligned register address %h", address));
    @(posedge clk);
    apb_slice_psel <= 1'b1;
    apb_slice_penable <= 1'b0;
    apb_slice_pwrite <= write;
    apb_slice_paddr <= address;
    apb_slice_pwdata <= write ? wdata : 32'd0;
    apb_slice_pstrb <= write ? strobe : 4'd0;
    @(posedge clk);
    apb_slice_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > timeout_cycles) begin
        fail($sformatf("no PREADY for %0d cycles at address %h", waited, address));
        break;
      end
    end while (!(slice_apb_pready && rst_n));
    rdata  = slice_apb_prdata;
    slverr = slice_apb_pslverr;
    apb_slice_psel <= 1'b0;
    apb_slice_penable <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  task automatic apb_write(input logic [NB_APB_ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic slverr;
    transfer(1'b1, address, data, 4'hF, unused_data, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of %h to %h", data, address));
  endtask

  task automatic apb_write_resp(input logic [NB_APB_ADDR_W-1:0] address, input logic [31:0] data,
                                output logic slverr);
    logic [31:0] unused_data;
    transfer(1'b1, address, data, 4'hF, unused_data, slverr);
  endtask

  // Any access, with its own strobes, returning PSLVERR to the caller
  task automatic apb_access(input logic write, input logic [NB_APB_ADDR_W-1:0] address,
                            input logic [31:0] wdata, input logic [3:0] strobe,
                            output logic [31:0] rdata, output logic slverr);
    transfer(write, address, wdata, strobe, rdata, slverr);
  endtask

  task automatic apb_read(input logic [NB_APB_ADDR_W-1:0] address, output logic [31:0] data,
                          output logic slverr);
    transfer(1'b0, address, 32'd0, 4'd0, data, slverr);
  endtask

  // Protocol
  logic access_done;
  assign access_done = apb_slice_psel && apb_slice_penable && slice_apb_pready;

  enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_slice_penable |-> apb_slice_psel)
  else fail("PENABLE without PSEL");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_slice_psel && !apb_slice_penable |=> apb_slice_psel && apb_slice_penable)
  else fail("setup phase not followed by access phase");

  access_first_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(apb_slice_psel) |-> !apb_slice_penable)
  else fail("transfer began without a setup phase");

  access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_slice_psel && !access_done |=> apb_slice_psel && $stable(
      {apb_slice_pwrite, apb_slice_paddr, apb_slice_pwdata, apb_slice_pstrb}
  ))
  else fail("address, control or data changed during a transfer");

  access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_slice_psel && apb_slice_penable && !slice_apb_pready |=> apb_slice_penable)
  else fail("PENABLE dropped before PREADY");

endmodule
