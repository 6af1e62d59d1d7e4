// Hazard CAM over the lines of all trackers
//
// The P1 port answers a lookup in the same cycle with the tail of the line's
// chain (the match without a successor) and whether that tail can forward.
// The P4 port returns every tracker of the line that a tracker created at P4
// joins. The tracker file picks the head and the last passed member from that
// match itself, because the line comes late and an encode here would not fit
// in front of the crossing.

module nb_trk_cam
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input nb_trk_vec_t in_cam,
    input nb_trk_vec_t succ_valid,
    input nb_trk_vec_t fwd_ok,
    input nb_line_addr_t line[NB_TRACKERS],

    input  logic          p1_valid,
    input  nb_line_addr_t p1_line,
    input  nb_trk_t       p1_id,
    output logic          p1_hit,
    output nb_trk_t       p1_tail,
    output logic          p1_fwd,
    output nb_trk_vec_t   p1_match,

    input  logic          p4_valid,
    input  nb_line_addr_t p4_line,
    input  nb_trk_t       p4_id,
    output nb_trk_vec_t   p4_match
);

  nb_trk_vec_t p1_equal;
  nb_trk_vec_t p4_equal;
  nb_trk_vec_t p1_tail_vec;

  for (genvar t = 0; t < NB_TRACKERS; t++) begin : g_cmp
    assign p1_equal[t] = line[t] == p1_line;
    assign p4_equal[t] = line[t] == p4_line;
  end

  // The looking tracker never matches itself
  assign p1_match    = p1_equal & in_cam & ~nb_trk_decode(1'b1, p1_id) & {NB_TRACKERS{p1_valid}};
  assign p4_match    = p4_equal & in_cam & ~nb_trk_decode(1'b1, p4_id) & {NB_TRACKERS{p4_valid}};

  assign p1_tail_vec = p1_match & ~succ_valid;
  assign p1_hit      = |p1_match;
  assign p1_tail     = nb_trk_encode(p1_tail_vec);
  assign p1_fwd      = |(p1_tail_vec & fwd_ok);

endmodule
