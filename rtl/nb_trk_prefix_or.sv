// Log-depth prefix OR: bit i is the OR of input bits 0 to i

module nb_trk_prefix_or #(
    parameter int unsigned N = 8
) (
    input  logic [N-1:0] bits,
    output logic [N-1:0] upto
);

  localparam int unsigned Levels = $clog2(N);

  // Each level ORs in the vector shifted by twice the previous distance
  always_comb begin
    upto = bits;
    for (int l = 0; l < Levels; l++) upto = upto | (upto << (1 << l));
  end

endmodule
