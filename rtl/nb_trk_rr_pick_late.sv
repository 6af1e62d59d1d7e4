// Round-robin pick from one of two request sets, the set chosen late

// Both sets are picked in parallel from one pointer, and the late select
// only steers the result. The retirement pick uses it so that the P1 squash,
// which arrives from the tag pipeline near the middle of the cycle, does not
// have to pass through the pick itself.
module nb_trk_rr_pick_late #(
    parameter int unsigned N = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req_held,
    input  logic [N-1:0] req_all,
    input  logic         take_all,
    output logic [N-1:0] grant,
    output logic         any
);

  logic [N-1:0] after_q;
  logic [N-1:0] grant_held;
  logic [N-1:0] grant_all;
  logic         any_held;
  logic         any_all;
  logic [N-1:0] grant_upto;

  // Two picks
  nb_trk_rr_first #(
      .N(N)
  ) u_held (
      .req  (req_held),
      .after(after_q),
      .grant(grant_held),
      .any  (any_held)
  );

  nb_trk_rr_first #(
      .N(N)
  ) u_all (
      .req  (req_all),
      .after(after_q),
      .grant(grant_all),
      .any  (any_all)
  );

  assign grant = take_all ? grant_all : grant_held;
  assign any   = take_all ? any_all : any_held;

  // Pointer
  nb_trk_prefix_or #(
      .N(N)
  ) u_grant_upto (
      .bits(grant),
      .upto(grant_upto)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_q <= '1;
    end else if (any) begin
      after_q <= grant_upto << 1;
    end
  end

endmodule
