// SF way choice for a new entry
//
// Busy ways are never taken. The lowest invalid way wins; otherwise the
// first way from the bank's rotating pointer upward (wrapping) whose NRU bit
// is clear, or failing that the first remaining way from the pointer.

module nb_sf_victim
  import nb_pkg::*;
(
  input  logic       [NB_SF_WAYS-1:0] way_valid,
  input  logic       [NB_SF_WAYS-1:0] way_nru,
  input  logic       [NB_SF_WAYS-1:0] way_busy,
  input  nb_sf_way_t                  pointer,
  output logic                        victim_found,
  output logic                        victim_invalid,
  output nb_sf_way_t                  victim_way
);

  logic       [NB_SF_WAYS-1:0] free_ways;
  logic       [NB_SF_WAYS-1:0] valid_ways;
  logic       [NB_SF_WAYS-1:0] old_ways;
  logic       [NB_SF_WAYS-1:0] search;
  logic       [NB_SF_WAYS-1:0] from_pointer;
  logic       [NB_SF_WAYS-1:0] upper;
  nb_sf_way_t                  free_way;
  nb_sf_way_t                  search_way;

  assign free_ways  = ~way_valid & ~way_busy;
  assign valid_ways = way_valid & ~way_busy;
  assign old_ways   = valid_ways & ~way_nru;
  assign search     = (|old_ways) ? old_ways : valid_ways;

  for (genvar way = 0; way < NB_SF_WAYS; way++) begin : g_from
    assign from_pointer[way] = (nb_sf_way_t'(way) >= pointer);
  end

  assign upper = search & from_pointer;

  always_comb begin
    free_way   = '0;
    search_way = '0;
    for (int way = NB_SF_WAYS - 1; way >= 0; way--) begin
      if (free_ways[way]) begin
        free_way = nb_sf_way_t'(way);
      end
      if ((|upper) ? upper[way] : search[way]) begin
        search_way = nb_sf_way_t'(way);
      end
    end
  end

  assign victim_invalid = |free_ways;
  assign victim_found   = victim_invalid || (|valid_ways);
  assign victim_way     = victim_invalid ? free_way : search_way;

endmodule
