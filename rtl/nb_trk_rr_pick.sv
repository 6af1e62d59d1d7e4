// Round-robin pick of one request, starting after the last one taken

module nb_trk_rr_pick #(
    parameter int unsigned N = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant,
    output logic         any
);

  logic [N-1:0] after_q;
  logic [N-1:0] first_after;
  logic [N-1:0] first_all;
  logic         any_after;
  logic [N-1:0] grant_upto;

  nb_trk_find_first #(
      .N(N)
  ) u_after (
      .bits (req & after_q),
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

  nb_trk_prefix_or #(
      .N(N)
  ) u_grant_upto (
      .bits(grant),
      .upto(grant_upto)
  );

  // Requests above the one taken go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_q <= '1;
    end else if (advance && any) begin
      after_q <= grant_upto << 1;
    end
  end

endmodule
