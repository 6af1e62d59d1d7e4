// Partition way masks, occupancy limits and live occupancy counts
//
// The mask and limit of a pass's partition are read in P2 and registered for
// P3. Every pass that changes which lines a partition holds reports one event
// from P4, registered and committed to the counts a cycle later. The limit
// test of a pass therefore sees the counts two passes late: P3 adds the event
// being committed and keeps three outcomes, and P4 picks one by the event of
// the pass just ahead, so two allocations never both take the last line.
// To keep adders out of P3, P2 registers the limit shifted by -2 to +2 and P3
// only compares.
// An LLC walk of the maintenance engine recounts every partition on the way,
// because a tag double-bit error drops a line without its decrement. A
// reclaim walk decides on that recount, never on the live count, and uses the
// same two-stage test to see the passes just ahead of it.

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
  input nb_llc_row_t p4_llc_new,

  // Recount by an LLC walk
  input logic        p4_walk,
  input logic        p4_walk_busy,
  input nb_llc_way_t p4_walk_way,
  input nb_llc_set_t p4_set,
  input logic        recount_start,
  input logic        recount_commit,
  input nb_maint_defer_list_t walk_defer,

  // Reclaim test of the line a walk pass visits
  input  nb_part_t p3_walk_part,
  output logic     part_walk_full_p4
);

  localparam int unsigned CountW = $bits(nb_part_count_t) + 1;

  typedef logic [CountW-1:0] wide_count_t;

  nb_part_count_t count_q[NB_PARTS];
  nb_occ_evt_t    event_q;


  // ---------------------------------------------------------------------------
  // P2: mask and limit of the pass's partition
  // ---------------------------------------------------------------------------

  // Limit shifted by k - 2 for k = 0 to 4, floored at zero
  localparam int unsigned Shifts = 5;

  nb_part_count_t limit_p2;
  wide_count_t    shifted_p2[Shifts];
  wide_count_t    shifted_q [Shifts];

  assign limit_p2 = reg_part_limit[p2_part];

  for (genvar k = 0; k < Shifts; k++) begin : g_shift
    if (k < 2) begin : g_down
      assign shifted_p2[k] = (limit_p2 >= nb_part_count_t'(2 - k)) ?
                             CountW'(limit_p2) - CountW'(2 - k) : '0;
    end else begin : g_up
      assign shifted_p2[k] = CountW'(limit_p2) + CountW'(k - 2);
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      part_mask_p3 <= reg_part_mask[p2_part];
      shifted_q    <= shifted_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // P3: compares for the count after the event being committed
  // ---------------------------------------------------------------------------

  // ge[k]: count >= limit + k - 2
  wide_count_t        count_p3;
  logic [Shifts-1:0]  ge;
  logic               commit_inc;
  logic               commit_dec;
  logic               at_less_one_q;
  logic               at_same_q;
  logic               at_plus_one_q;

  // A recount commit replaces the count at this edge, and the value it takes
  // already holds the committing event
  nb_part_count_t shadow_next[NB_PARTS];

  assign count_p3   = recount_commit ? CountW'(shadow_next[p3_part]) : CountW'(count_q[p3_part]);
  assign commit_inc = event_q.inc && (event_q.inc_part == p3_part);
  assign commit_dec = event_q.dec && (event_q.dec_part == p3_part);

  for (genvar k = 0; k < Shifts; k++) begin : g_ge
    assign ge[k] = count_p3 >= shifted_q[k];
  end

  // count + c + a >= limit is count >= limit - c - a, with c the committing
  // change and a the change of the pass ahead (-1, 0 or +1)
  always_ff @(posedge clk) begin
    if (p3_valid) begin
      if (recount_commit) begin
        at_less_one_q <= ge[3];
        at_same_q     <= ge[2];
        at_plus_one_q <= ge[1];
      end else if (commit_inc && !commit_dec) begin
        at_less_one_q <= ge[2];
        at_same_q     <= ge[1];
        at_plus_one_q <= ge[0];
      end else if (commit_dec && !commit_inc) begin
        at_less_one_q <= ge[4];
        at_same_q     <= ge[3];
        at_plus_one_q <= ge[2];
      end else begin
        at_less_one_q <= ge[3];
        at_same_q     <= ge[2];
        at_plus_one_q <= ge[1];
      end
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
  nb_llc_way_t  enter_way;
  nb_llc_way_t  leave_way;

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_diff
    logic replaced;
    assign replaced = (p4_llc_old[way].part != p4_llc_new[way].part) ||
                      (p4_llc_old[way].tag != p4_llc_new[way].tag);
    assign enters[way] = p4_llc_new[way].valid && (!p4_llc_old[way].valid || replaced);
    assign leaves[way] = p4_llc_old[way].valid && (!p4_llc_new[way].valid || replaced);
  end

  always_comb begin
    event_p4  = '0;
    enter_way = '0;
    leave_way = '0;
    for (int way = NB_LLC_WAYS - 1; way >= 0; way--) begin
      if (enters[way]) begin
        event_p4.inc      = 1'b1;
        event_p4.inc_part = p4_llc_new[way].part;
        enter_way         = nb_llc_way_t'(way);
      end
      if (leaves[way]) begin
        event_p4.dec      = 1'b1;
        event_p4.dec_part = p4_llc_old[way].part;
        leave_way         = nb_llc_way_t'(way);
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
  // Recount
  // ---------------------------------------------------------------------------

  // The walk visits slots {way, set} in increasing order. Its own pass adds
  // the line it leaves in its way. Any other change counts only in a slot
  // the walk has passed, since the walk will see the others. A pass on the
  // same set as a walk pass is never in the pipe with it, so comparing in P4
  // is exact. A busy way the walk leaves to revisit adds nothing, and changes
  // in it are ignored until the revisit, which counts like a first visit.
  localparam int unsigned SlotW = NB_LLC_WAY_W + NB_LLC_SET_W;

  logic [SlotW:0] walk_next_q;
  nb_occ_evt_t    shadow_event_p4;
  nb_occ_evt_t    shadow_event_q;
  nb_part_count_t shadow_q[NB_PARTS];

  logic enter_deferred;
  logic leave_deferred;
  logic walk_ahead;

  always_comb begin
    enter_deferred = 1'b0;
    leave_deferred = 1'b0;
    for (int entry = 0; entry < NB_MAINT_DEFER; entry++) begin
      if (walk_defer[entry].valid && (walk_defer[entry].set == p4_set)) begin
        if (walk_defer[entry].way == enter_way) enter_deferred = 1'b1;
        if (walk_defer[entry].way == leave_way) leave_deferred = 1'b1;
      end
    end
  end

  always_comb begin
    shadow_event_p4 = '0;
    if (p4_valid && p4_walk) begin
      shadow_event_p4.inc      = p4_llc_new[p4_walk_way].valid && !p4_walk_busy;
      shadow_event_p4.inc_part = p4_llc_new[p4_walk_way].part;
    end else begin
      shadow_event_p4 = event_p4;
      if (({1'b0, enter_way, p4_set} >= walk_next_q) || enter_deferred) begin
        shadow_event_p4.inc = 1'b0;
      end
      if (({1'b0, leave_way, p4_set} >= walk_next_q) || leave_deferred) begin
        shadow_event_p4.dec = 1'b0;
      end
    end
  end

  // A revisit lies behind the sweep and leaves the walk position alone
  assign walk_ahead = {1'b0, p4_walk_way, p4_set} >= walk_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_next_q    <= '0;
      shadow_event_q <= '0;
    end else if (recount_start) begin
      walk_next_q    <= '0;
      shadow_event_q <= '0;
    end else begin
      if (p4_valid && p4_walk && walk_ahead) walk_next_q <= {1'b0, p4_walk_way, p4_set} + 1'b1;
      shadow_event_q <= shadow_event_p4;
    end
  end

  // ---------------------------------------------------------------------------
  // Reclaim test
  // ---------------------------------------------------------------------------

  // A walk pass keeps a line of a reclaimed partition only while the
  // partition's lines in the slots already walked stay below its limit. The
  // walk's own eviction of the slot just ahead is still in flight when the
  // next walk pass is in P3, so the test is split across P3 and P4 like the
  // allocation test above.
  typedef logic signed [CountW:0] room_t;

  room_t             walk_room;
  logic [Shifts-1:0] walk_le;
  logic              walk_commit_inc;
  logic              walk_commit_dec;
  logic              walk_full_less_one_q;
  logic              walk_full_same_q;
  logic              walk_full_plus_one_q;
  nb_part_t          walk_part_p4_q;

  assign walk_room = $signed({2'b00, reg_part_limit[p3_walk_part]}) -
                     $signed({2'b00, shadow_q[p3_walk_part]});

  // walk_le[k]: limit - walked lines <= k - 2
  for (genvar k = 0; k < Shifts; k++) begin : g_walk_le
    assign walk_le[k] = walk_room <= room_t'(k - 2);
  end

  assign walk_commit_inc = shadow_event_q.inc && (shadow_event_q.inc_part == p3_walk_part);
  assign walk_commit_dec = shadow_event_q.dec && (shadow_event_q.dec_part == p3_walk_part);

  // Full when walked + c + a >= limit, with c the committing shadow change and
  // a the change of the pass ahead
  always_ff @(posedge clk) begin
    if (p3_valid) begin
      walk_part_p4_q <= p3_walk_part;
      if (walk_commit_inc && !walk_commit_dec) begin
        walk_full_less_one_q <= walk_le[2];
        walk_full_same_q     <= walk_le[3];
        walk_full_plus_one_q <= walk_le[4];
      end else if (walk_commit_dec && !walk_commit_inc) begin
        walk_full_less_one_q <= walk_le[0];
        walk_full_same_q     <= walk_le[1];
        walk_full_plus_one_q <= walk_le[2];
      end else begin
        walk_full_less_one_q <= walk_le[1];
        walk_full_same_q     <= walk_le[2];
        walk_full_plus_one_q <= walk_le[3];
      end
    end
  end

  logic walk_ahead_inc;
  logic walk_ahead_dec;

  assign walk_ahead_inc = shadow_event_q.inc && (shadow_event_q.inc_part == walk_part_p4_q);
  assign walk_ahead_dec = shadow_event_q.dec && (shadow_event_q.dec_part == walk_part_p4_q);

  always_comb begin
    if (walk_ahead_inc && !walk_ahead_dec) begin
      part_walk_full_p4 = walk_full_plus_one_q;
    end else if (walk_ahead_dec && !walk_ahead_inc) begin
      part_walk_full_p4 = walk_full_less_one_q;
    end else begin
      part_walk_full_p4 = walk_full_same_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  for (genvar part = 0; part < NB_PARTS; part++) begin : g_count
    logic           grow;
    logic           shrink;
    logic           shadow_grow;
    logic           shadow_shrink;
    assign grow   = event_q.inc && (event_q.inc_part == nb_part_t'(part));
    assign shrink = event_q.dec && (event_q.dec_part == nb_part_t'(part));
    assign shadow_grow   = shadow_event_q.inc && (shadow_event_q.inc_part == nb_part_t'(part));
    assign shadow_shrink = shadow_event_q.dec && (shadow_event_q.dec_part == nb_part_t'(part));
    assign shadow_next[part] = shadow_q[part] + nb_part_count_t'(shadow_grow) -
                               nb_part_count_t'(shadow_shrink);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[part]         <= '0;
        shadow_q[part]        <= '0;
      end else begin
        if (recount_commit) begin
          count_q[part] <= shadow_next[part];
        end else if (grow != shrink) begin
          count_q[part] <= grow ? count_q[part] + 1'b1 : count_q[part] - 1'b1;
        end
        shadow_q[part]        <= recount_start ? '0 : shadow_next[part];
      end
    end

    assign part_reg_occ[part] = count_q[part];
  end

endmodule
