// Error reports of the I/O port and of reserved atomic operations and WB
// classes
//
// Each of our three sources (AW, AR and the P4 plan) has a report line of its
// own to the register block, which counts every line in every cycle. We only
// register each event once, so nothing waits here and nothing can be dropped.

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

    output logic        io_reg_err_valid[NB_IO_ERR_SOURCES],
    output nb_err_evt_t io_reg_err      [NB_IO_ERR_SOURCES]
);

  logic          arrive     [NB_IO_ERR_SOURCES];
  nb_line_addr_t arrive_line[NB_IO_ERR_SOURCES];
  nb_err_kind_e  arrive_kind[NB_IO_ERR_SOURCES];

  assign arrive[0]      = wr_err_valid;
  assign arrive_line[0] = wr_err_line;
  assign arrive_kind[0] = NB_ERR_IO;
  assign arrive[1]      = rd_err_valid;
  assign arrive_line[1] = rd_err_line;
  assign arrive_kind[1] = NB_ERR_IO;
  assign arrive[2]      = amo_err_valid;
  assign arrive_line[2] = amo_err_line;
  assign arrive_kind[2] = NB_ERR_PROTOCOL;

  for (genvar source = 0; source < NB_IO_ERR_SOURCES; source++) begin : g_source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        io_reg_err_valid[source] <= 1'b0;
        io_reg_err[source]       <= '0;
      end else begin
        io_reg_err_valid[source] <= arrive[source];
        if (arrive[source]) begin
          io_reg_err[source].kind       <= arrive_kind[source];
          io_reg_err[source].addr_valid <= 1'b1;
          io_reg_err[source].line       <= arrive_line[source];
          io_reg_err[source].bank       <= '0;
          io_reg_err[source].row        <= '0;
          io_reg_err[source].way        <= '0;
        end
      end
    end
  end

endmodule
