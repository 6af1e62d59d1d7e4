// Reset synchronizer: asynchronous assertion, release after two clock edges

module nb_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_sync_n = stage_q[1];

endmodule
