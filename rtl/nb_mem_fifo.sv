// Small flop FIFO with a registered count, used by the memory port and egress

module nb_mem_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    input  logic                       pop,
    output logic [          WIDTH-1:0] head,
    output logic                       empty,
    output logic                       full,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(DEPTH - 1);

  logic [WIDTH-1:0] slot_q[DEPTH];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  assign head  = slot_q[read_ptr_q];
  assign empty = (count_q == '0);
  assign full  = (count_q == CountW'(DEPTH));
  assign count = count_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      slot_q[write_ptr_q] <= push_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
