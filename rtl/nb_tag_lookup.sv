// P3 of the tag pipeline: tag compares, presence decode and both victim choices
//
// The rows arrive corrected, with uncorrectable ways already cleared to
// invalid. The SF victim's line shares the pass's LLC set, so its LLC copy is
// found by one more compare against the same LLC row.

module nb_tag_lookup
  import nb_pkg::*;
  import nb_tag_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input  nb_line_addr_t line,
  input  nb_core_t      core,
  input  nb_llc_row_t   llc_row,
  input  nb_sf_row_t    sf_row,
  input  nb_llc_ways_t  llc_busy,
  input  nb_sf_ways_t   sf_busy,
  input  nb_part_t      part,
  input  nb_llc_ways_t  alloc_mask,
  input  nb_sf_way_t    sf_pointer,
  output nb_tag_look_t  look
);

  logic         [NB_LLC_TAG_W-1:0] llc_tag;
  logic         [ NB_SF_TAG_W-1:0] sf_tag;
  nb_llc_ways_t                    llc_match;
  nb_sf_ways_t                     sf_match;
  nb_llc_way_t                     llc_way;
  nb_sf_way_t                      sf_way;
  nb_sf_entry_t                    sf_entry;

  assign llc_tag = nb_llc_tag_of(line);
  assign sf_tag  = nb_sf_tag_of(line);

  // Tag compares
  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_llc_cmp
    assign llc_match[way] = llc_row[way].valid && (llc_row[way].tag == llc_tag);
  end

  for (genvar way = 0; way < NB_SF_WAYS; way++) begin : g_sf_cmp
    assign sf_match[way] = sf_row[way].valid && (sf_row[way].tag == sf_tag);
  end

  always_comb begin
    llc_way = '0;
    sf_way  = '0;
    for (int way = NB_LLC_WAYS - 1; way >= 0; way--) begin
      if (llc_match[way]) llc_way = nb_llc_way_t'(way);
    end
    for (int way = NB_SF_WAYS - 1; way >= 0; way--) begin
      if (sf_match[way]) sf_way = nb_sf_way_t'(way);
    end
  end

  assign sf_entry = sf_row[sf_way];

  // Presence decode
  nb_core_mask_t presence;
  nb_core_mask_t others;

  assign presence = (|sf_match) ? sf_entry.presence : '0;
  assign others   = presence & ~(nb_core_mask_t'(1) << core);

  // LLC victims among allowed ways that no live tracker owns. Whether the
  // partition is at its limit is known only in P4, so both choices are made:
  // any allowed way, and only the partition's own valid lines.
  nb_llc_ways_t llc_valid;
  nb_llc_ways_t llc_own;
  nb_llc_ways_t llc_cand;
  nb_llc_ways_t own_cand;
  nb_rrpv_row_t llc_rrpv;
  logic         llc_vic_found;
  logic         llc_vic_invalid;
  nb_llc_way_t  llc_vic_way;
  nb_rrpv_row_t llc_aged;
  logic         own_found;
  logic         own_invalid;
  nb_llc_way_t  own_way;
  nb_rrpv_row_t own_aged;

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_llc_fields
    assign llc_valid[way] = llc_row[way].valid;
    assign llc_rrpv[way]  = llc_row[way].rrpv;
    assign llc_own[way]   = llc_row[way].valid && (llc_row[way].part == part);
  end

  assign llc_cand = alloc_mask & ~llc_busy;
  assign own_cand = llc_cand & llc_own;

  nb_srrip u_srrip (
    .way_valid     (llc_valid),
    .way_rrpv      (llc_rrpv),
    .candidate     (llc_cand),
    .take_invalid  (1'b1),
    .victim_found  (llc_vic_found),
    .victim_invalid(llc_vic_invalid),
    .victim_way    (llc_vic_way),
    .aged_rrpv     (llc_aged)
  );

  nb_srrip u_srrip_own (
    .way_valid     (llc_valid),
    .way_rrpv      (llc_rrpv),
    .candidate     (own_cand),
    .take_invalid  (1'b0),
    .victim_found  (own_found),
    .victim_invalid(own_invalid),
    .victim_way    (own_way),
    .aged_rrpv     (own_aged)
  );

  // SF victim
  nb_sf_ways_t sf_valid;
  nb_sf_ways_t sf_nru;
  logic        sf_vic_found;
  logic        sf_vic_invalid;
  nb_sf_way_t  sf_vic_way;

  for (genvar way = 0; way < NB_SF_WAYS; way++) begin : g_sf_fields
    assign sf_valid[way] = sf_row[way].valid;
    assign sf_nru[way]   = sf_row[way].nru;
  end

  nb_sf_victim u_sf_victim (
    .way_valid     (sf_valid),
    .way_nru       (sf_nru),
    .way_busy      (sf_busy),
    .pointer       (sf_pointer),
    .victim_found  (sf_vic_found),
    .victim_invalid(sf_vic_invalid),
    .victim_way    (sf_vic_way)
  );

  // LLC copy of the SF victim's line. Its LLC tag is the SF tag above the
  // lowest SF-only bit, which the victim shares with this line.
  logic         [NB_LLC_TAG_W-1:0] vic_llc_tag;
  nb_llc_ways_t                    vic_llc_match;
  nb_llc_way_t                     vic_llc_way;

  assign vic_llc_tag = {sf_row[sf_vic_way].tag, line[NB_LLC_TAG_LSB]};

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_vic_cmp
    assign vic_llc_match[way] = llc_row[way].valid && (llc_row[way].tag == vic_llc_tag);
  end

  always_comb begin
    vic_llc_way = '0;
    for (int way = NB_LLC_WAYS - 1; way >= 0; way--) begin
      if (vic_llc_match[way]) vic_llc_way = nb_llc_way_t'(way);
    end
  end

  // Result
  always_comb begin
    look                 = '0;
    look.llc_hit         = |llc_match;
    look.llc_way         = llc_way;
    look.sf_hit          = |sf_match;
    look.sf_way          = sf_way;
    look.presence        = presence;
    look.in_presence     = presence[core];
    look.others          = others;
    look.owner           = (|sf_match) && sf_entry.excl && (others != '0);
    look.llc_vic_found   = llc_vic_found;
    look.llc_vic_invalid = llc_vic_invalid;
    look.llc_vic_way     = llc_vic_way;
    look.llc_vic_entry   = llc_row[llc_vic_way];
    look.llc_vic_wait    = !llc_vic_found && ((alloc_mask & llc_busy) != '0);
    look.llc_aged_rrpv   = llc_aged;
    look.llc_own_found   = own_found;
    look.llc_own_way     = own_way;
    look.llc_own_entry   = llc_row[own_way];
    look.llc_own_wait    = !own_found && ((alloc_mask & llc_busy) != '0);
    look.llc_own_aged_rrpv = own_aged;
    look.sf_vic_found    = sf_vic_found;
    look.sf_vic_invalid  = sf_vic_invalid;
    look.sf_vic_way      = sf_vic_way;
    look.sf_vic_llc_hit  = sf_vic_found && !sf_vic_invalid && (|vic_llc_match);
    look.sf_vic_llc_way  = vic_llc_way;
    look.sample          = nb_is_sample_set(nb_llc_set_of(line, LLC_SETS));
  end

endmodule
