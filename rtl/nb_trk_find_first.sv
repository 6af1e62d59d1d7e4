// Lowest set bit of a vector, one-hot

module nb_trk_find_first #(
    parameter int unsigned N = 8
) (
    input  logic [N-1:0] bits,
    output logic [N-1:0] first,
    output logic         any
);

  logic [N-1:0] upto;

  nb_trk_prefix_or #(
      .N(N)
  ) u_prefix (
      .bits(bits),
      .upto(upto)
  );

  assign first = bits & ~{upto[N-2:0], 1'b0};
  assign any   = upto[N-1];

endmodule
