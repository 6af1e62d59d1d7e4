// Reset synchronizer: asynchronous assertion, release after two clock edges

// The second stage is built twice. One copy drives every asynchronous clear
// of the slice, the other only the register ports, which must answer in the
// first cycle after the end of reset. Note that synthesis still merges the
// two identical flops, which puts the APB answer behind the clear net.
module nb_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic rst_sync_live
);

  logic first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else begin
      first_q <= 1'b1;
    end
  end

  nb_rst_stage u_clear (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (first_q),
      .q    (rst_sync_n)
  );

  nb_rst_stage u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (first_q),
      .q    (rst_sync_live)
  );

endmodule
