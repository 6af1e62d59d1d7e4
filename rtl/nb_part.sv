// Partition way masks, occupancy limits and live occupancy counts
//
// The mask and limit of a pass's partition are read in P2 and registered for
// P3. Every pass that changes which lines a partition holds reports one event
// from P4, registered and committed to the counts a cycle later. The limit
// test of a pass therefore sees the counts two passes late: P3 adds the event
// being committed and keeps three outcomes, and P4 picks one by the event of
// the pass just ahead, so two allocations never both take the last line.

module nb_part
  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Registers
  input  nb_way_mask_t   reg_part_mask [NB_PARTS],
  input  nb_part_count_t reg_part_limit[NB_PARTS],
  output nb_part_count_t part_reg_occ  [NB_PARTS],
  output nb_part_mask_t  part_over_limit,

  // Stages
  input  logic         p2_valid,
  input  nb_part_t     p2_part,
  output nb_way_mask_t part_mask_p3,
  input  logic         p3_valid,
  input  nb_part_t     p3_part,
  input  logic         p4_valid,
  input  nb_part_t     p4_part,
  output logic         part_at_limit_p4,

  // Row images of the pass in P4
  input nb_llc_row_t p4_llc_old,
  input nb_llc_row_t p4_llc_new
);

  localparam int unsigned CountW = $bits(nb_part_count_t) + 1;

  typedef logic [CountW-1:0] wide_count_t;

  nb_part_count_t count_q[NB_PARTS];
  nb_occ_evt_t    event_q;

  function automatic wide_count_t adjust(wide_count_t value, nb_occ_evt_t change, nb_part_t part);
    wide_count_t result;
    result = value;
    if (change.inc && (change.inc_part == part)) result = result + 1'b1;
    if (change.dec && (change.dec_part == part)) result = result - 1'b1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // P2: mask and limit of the pass's partition
  // ---------------------------------------------------------------------------

  nb_part_count_t limit_p3_q;

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      part_mask_p3 <= reg_part_mask[p2_part];
      limit_p3_q   <= reg_part_limit[p2_part];
    end
  end

  // ---------------------------------------------------------------------------
  // P3: count after the event being committed, compared three ways
  // ---------------------------------------------------------------------------

  wide_count_t after_commit;
  wide_count_t limit_wide;
  logic        at_less_one_q;
  logic        at_same_q;
  logic        at_plus_one_q;

  assign after_commit = adjust(CountW'(count_q[p3_part]), event_q, p3_part);
  assign limit_wide   = CountW'(limit_p3_q);

  always_ff @(posedge clk) begin
    if (p3_valid) begin
      at_less_one_q <= after_commit > limit_wide;
      at_same_q     <= after_commit >= limit_wide;
      at_plus_one_q <= (after_commit + 1'b1) >= limit_wide;
    end
  end

  // ---------------------------------------------------------------------------
  // P4: the pass just ahead decides which outcome holds
  // ---------------------------------------------------------------------------

  logic ahead_inc;
  logic ahead_dec;

  assign ahead_inc = event_q.inc && (event_q.inc_part == p4_part);
  assign ahead_dec = event_q.dec && (event_q.dec_part == p4_part);

  always_comb begin
    if (ahead_inc && !ahead_dec) begin
      part_at_limit_p4 = at_plus_one_q;
    end else if (ahead_dec && !ahead_inc) begin
      part_at_limit_p4 = at_less_one_q;
    end else begin
      part_at_limit_p4 = at_same_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy event of the pass in P4
  // ---------------------------------------------------------------------------

  nb_llc_ways_t enters;
  nb_llc_ways_t leaves;
  nb_occ_evt_t  event_p4;

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_diff
    logic replaced;
    assign replaced = (p4_llc_old[way].part != p4_llc_new[way].part) ||
                      (p4_llc_old[way].tag != p4_llc_new[way].tag);
    assign enters[way] = p4_llc_new[way].valid && (!p4_llc_old[way].valid || replaced);
    assign leaves[way] = p4_llc_old[way].valid && (!p4_llc_new[way].valid || replaced);
  end

  always_comb begin
    event_p4 = '0;
    for (int way = NB_LLC_WAYS - 1; way >= 0; way--) begin
      if (enters[way]) begin
        event_p4.inc      = 1'b1;
        event_p4.inc_part = p4_llc_new[way].part;
      end
      if (leaves[way]) begin
        event_p4.dec      = 1'b1;
        event_p4.dec_part = p4_llc_old[way].part;
      end
    end
    if (!p4_valid) event_p4 = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  for (genvar part = 0; part < NB_PARTS; part++) begin : g_count
    logic grow;
    logic shrink;
    assign grow   = event_q.inc && (event_q.inc_part == nb_part_t'(part));
    assign shrink = event_q.dec && (event_q.dec_part == nb_part_t'(part));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[part]         <= '0;
        part_over_limit[part] <= 1'b0;
      end else begin
        if (grow != shrink) begin
          count_q[part] <= grow ? count_q[part] + 1'b1 : count_q[part] - 1'b1;
        end
        part_over_limit[part] <= count_q[part] > reg_part_limit[part];
      end
    end

    assign part_reg_occ[part] = count_q[part];
  end

endmodule
