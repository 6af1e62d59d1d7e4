// Two-beat FIFO that takes one bank's fill beats without ever stalling them

module nb_lb_fill_fifo
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      push,
    input nb_lb_wr_t push_beat,

    input  logic      pop,
    output logic      head_valid,
    output nb_lb_wr_t head,

    output logic empty_q
);

  nb_lb_wr_t       entry_q    [2];
  logic            rd_ptr_q;
  logic            wr_ptr_q;
  logic      [1:0] count_q;
  logic      [1:0] count_next;

  assign count_next = count_q + 2'(push) - 2'(pop);

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[wr_ptr_q] <= push_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= 1'b0;
      wr_ptr_q <= 1'b0;
      count_q  <= '0;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      count_q <= count_next;
      empty_q <= count_next == '0;
    end
  end

  assign head_valid = count_q != '0;
  assign head = entry_q[rd_ptr_q];

endmodule
