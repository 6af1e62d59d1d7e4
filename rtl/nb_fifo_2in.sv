// In-order FIFO that takes up to two entries per cycle, index 0 first

module nb_fifo_2in #(
    parameter type         entry_t = logic,
    parameter int unsigned DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic   push_valid[2],
    input entry_t push_entry[2],

    input  logic   pop,
    output logic   head_valid,
    output entry_t head
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  entry_t entry_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [1:0] push_count;

  assign push_count = 2'(push_valid[0]) + 2'(push_valid[1]);

  // Storage
  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      entry_q[wr_ptr_q] <= push_entry[0];
    end else if (push_valid[1]) begin
      entry_q[wr_ptr_q] <= push_entry[1];
    end
    if (push_valid[0] && push_valid[1]) begin
      entry_q[wr_ptr_q+PTR_W'(1)] <= push_entry[1];
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_count != 2'd0) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(push_count);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      if (pop || push_count != 2'd0) begin
        count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop);
      end
    end
  end

  assign head_valid = count_q != '0;
  assign head = entry_q[rd_ptr_q];

endmodule
