// First request at or after a round-robin pointer, else the first of all

module nb_trk_rr_first #(
    parameter int unsigned N = 8
) (
    input  logic [N-1:0] req,
    input  logic [N-1:0] after,
    output logic [N-1:0] grant,
    output logic         any
);

  logic [N-1:0] first_after;
  logic [N-1:0] first_all;
  logic         any_after;

  nb_trk_find_first #(
      .N(N)
  ) u_after (
      .bits (req & after),
      .first(first_after),
      .any  (any_after)
  );

  nb_trk_find_first #(
      .N(N)
  ) u_all (
      .bits (req),
      .first(first_all),
      .any  (any)
  );

  assign grant = any_after ? first_after : first_all;

endmodule
