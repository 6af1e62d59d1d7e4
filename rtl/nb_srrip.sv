// SRRIP victim choice and aging over one LLC row
//
// The victim is the lowest-numbered invalid candidate when invalid ways may be
// taken, else the lowest-numbered valid candidate with the largest RRPV m.
// In the second case every valid candidate ages by 3 - m in the same write,
// so the victim always leaves at RRPV 3 and no iteration is needed.

module nb_srrip
  import nb_pkg::*;
(
  input  logic        [NB_LLC_WAYS-1:0]                way_valid,
  input  logic        [NB_LLC_WAYS-1:0][NB_RRPV_W-1:0] way_rrpv,
  input  logic        [NB_LLC_WAYS-1:0]                candidate,
  input  logic                                         take_invalid,
  output logic                                         victim_found,
  output logic                                         victim_invalid,
  output nb_llc_way_t                                  victim_way,
  output logic        [NB_LLC_WAYS-1:0][NB_RRPV_W-1:0] aged_rrpv
);

  localparam logic [NB_RRPV_W-1:0] RrpvMax = '1;

  logic        [NB_LLC_WAYS-1:0] invalid_cand;
  logic        [NB_LLC_WAYS-1:0] valid_cand;
  logic        [NB_LLC_WAYS-1:0] at_max;
  logic        [  NB_RRPV_W-1:0] max_rrpv;
  logic        [  NB_RRPV_W-1:0] raise;
  nb_llc_way_t                   invalid_way;
  nb_llc_way_t                   max_way;

  assign invalid_cand = candidate & ~way_valid & {NB_LLC_WAYS{take_invalid}};
  assign valid_cand   = candidate & way_valid;

  // Largest RRPV among valid candidates
  always_comb begin
    max_rrpv = '0;
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      if (valid_cand[way] && (way_rrpv[way] > max_rrpv)) begin
        max_rrpv = way_rrpv[way];
      end
    end
  end

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_at_max
    assign at_max[way] = valid_cand[way] && (way_rrpv[way] == max_rrpv);
  end

  // Lowest-numbered picks
  always_comb begin
    invalid_way = '0;
    max_way     = '0;
    for (int way = NB_LLC_WAYS - 1; way >= 0; way--) begin
      if (invalid_cand[way]) begin
        invalid_way = nb_llc_way_t'(way);
      end
      if (at_max[way]) begin
        max_way = nb_llc_way_t'(way);
      end
    end
  end

  assign victim_invalid = |invalid_cand;
  assign victim_found   = victim_invalid || (|valid_cand);
  assign victim_way     = victim_invalid ? invalid_way : max_way;

  // Aging
  assign raise          = RrpvMax - max_rrpv;

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_age
    assign aged_rrpv[way] = (valid_cand[way] && !victim_invalid) ? way_rrpv[way] + raise :
                                                                   way_rrpv[way];
  end

endmodule
