// Error reports of the I/O port and of reserved atomic operations and WB
// classes
//
// The register block has one event input for the I/O port, so each of our
// three sources keeps one pending event and we send the lowest pending one in
// a cycle the input is free. A second event of a source that arrives while its
// first still waits is dropped.

module nb_io_err
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          wr_err_valid,
    input nb_line_addr_t wr_err_line,
    input logic          rd_err_valid,
    input nb_line_addr_t rd_err_line,
    input logic          amo_err_valid,
    input nb_line_addr_t amo_err_line,

    input  logic        reg_err_busy,
    output logic        io_reg_err_valid,
    output nb_err_evt_t io_reg_err
);

  localparam int unsigned Sources = 3;

  logic          [Sources-1:0] pending_q;
  nb_line_addr_t               line_q     [Sources];
  logic          [Sources-1:0] arrive;
  nb_line_addr_t               arrive_line[Sources];
  logic          [Sources-1:0] send;

  assign arrive         = {amo_err_valid, rd_err_valid, wr_err_valid};
  assign arrive_line[0] = wr_err_line;
  assign arrive_line[1] = rd_err_line;
  assign arrive_line[2] = amo_err_line;

  always_comb begin
    send = '0;
    if (!reg_err_busy) begin
      for (int source = Sources - 1; source >= 0; source--) begin
        if (pending_q[source]) send = Sources'(1) << source;
      end
    end
  end

  always_comb begin
    io_reg_err_valid = |send;
    io_reg_err       = '0;
    io_reg_err.kind  = send[2] ? NB_ERR_PROTOCOL : NB_ERR_IO;
    io_reg_err.addr_valid = |send;
    for (int source = 0; source < Sources; source++) begin
      if (send[source]) io_reg_err.line = line_q[source];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      for (int source = 0; source < Sources; source++) line_q[source] <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (arrive[source] && (!pending_q[source] || send[source])) begin
          pending_q[source] <= 1'b1;
          line_q[source]    <= arrive_line[source];
        end else if (send[source]) begin
          pending_q[source] <= 1'b0;
        end
      end
    end
  end

endmodule
