// Round-robin pick among N requests; the pointer moves past each winner

module nb_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] ptr_q;
  logic               found;

  // First request at or after the pointer
  always_comb begin
    grant = '0;
    grant_index = '0;
    found = 1'b0;
    for (int unsigned step = 0; step < N; step++) begin
      logic [INDEX_W:0] candidate;
      candidate = {1'b0, ptr_q} + (INDEX_W + 1)'(step);
      if (candidate >= (INDEX_W + 1)'(N)) begin
        candidate = candidate - (INDEX_W + 1)'(N);
      end
      if (!found && req[candidate[INDEX_W-1:0]]) begin
        found = 1'b1;
        grant[candidate[INDEX_W-1:0]] = 1'b1;
        grant_index = candidate[INDEX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (found) begin
      ptr_q <= (grant_index == INDEX_W'(N - 1)) ? '0 : grant_index + INDEX_W'(1);
    end
  end

endmodule
