// Unit testbench of the occupancy limit test of nb_part across a recount

module tb_part_limit;

  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;

  localparam nb_part_t Part = nb_part_t'(1);
  localparam int Limit = 4;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DUT
  nb_way_mask_t   reg_part_mask [NB_PARTS];
  nb_part_count_t reg_part_limit[NB_PARTS];
  nb_part_count_t part_reg_occ  [NB_PARTS];
  nb_way_mask_t   part_mask_p3;
  logic           part_at_limit_p4;
  logic           p2_valid;
  logic           p3_valid;
  logic           p4_valid;
  nb_part_t       p2_part;
  nb_part_t       p3_part;
  nb_part_t       p4_part;
  nb_llc_row_t    p4_llc_old;
  nb_llc_row_t    p4_llc_new;
  logic           p4_walk;
  nb_llc_way_t    p4_walk_way;
  nb_llc_set_t    p4_set;
  logic           recount_start;
  logic           recount_commit;
  logic           part_walk_full_p4;

  nb_part u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_part_mask    (reg_part_mask),
    .reg_part_limit   (reg_part_limit),
    .part_reg_occ     (part_reg_occ),
    .p2_valid         (p2_valid),
    .p2_part          (p2_part),
    .part_mask_p3     (part_mask_p3),
    .p3_valid         (p3_valid),
    .p3_part          (p3_part),
    .p4_valid         (p4_valid),
    .p4_part          (p4_part),
    .part_at_limit_p4 (part_at_limit_p4),
    .p4_llc_old       (p4_llc_old),
    .p4_llc_new       (p4_llc_new),
    .p4_walk          (p4_walk),
    .p4_walk_busy     (1'b0),
    .p4_walk_way      (p4_walk_way),
    .p4_set           (p4_set),
    .recount_start    (recount_start),
    .recount_commit   (recount_commit),
    .walk_defer       ('0),
    .p3_walk_part     ('0),
    .part_walk_full_p4(part_walk_full_p4)
  );

  // ---------------------------------------------------------------------------
  // Bench model: rows, pipe and the occupancy the specification defines
  // ---------------------------------------------------------------------------

  typedef struct {
    bit       valid;
    bit       walk;
    bit       check;
    int       set;
    int       way;
    nb_part_t part;
    string    name;
  } pass_t;

  localparam int Sets = 8;

  nb_llc_entry_t image [Sets][NB_LLC_WAYS];
  pass_t         stage [2:4];
  int            occupancy[NB_PARTS];
  int            errors = 0;
  int            checks = 0;
  int            commit_overlaps = 0;

  function automatic void error(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
  endfunction

  function automatic int lines_of(nb_part_t p);
    int count = 0;
    for (int set = 0; set < Sets; set++)
    for (int way = 0; way < NB_LLC_WAYS; way++)
    if (image[set][way].valid && image[set][way].part == p) count++;
    return count;
  endfunction

  function automatic pass_t no_pass();
    pass_t pass;
    pass.valid = 1'b0;
    pass.walk  = 1'b0;
    pass.check = 1'b0;
    pass.set   = 0;
    pass.way   = 0;
    pass.part  = '0;
    pass.name  = "";
    return pass;
  endfunction

  // A fill of p into an invalid way, checked against the limit in P4
  function automatic pass_t fill_pass(int set, int way, nb_part_t p, string name);
    pass_t pass;
    pass       = no_pass();
    pass.valid = 1'b1;
    pass.check = 1'b1;
    pass.set   = set;
    pass.way   = way;
    pass.part  = p;
    pass.name  = name;
    return pass;
  endfunction

  function automatic pass_t walk_pass(int set, int way);
    pass_t pass;
    pass       = no_pass();
    pass.valid = 1'b1;
    pass.walk  = 1'b1;
    pass.set   = set;
    pass.way   = way;
    return pass;
  endfunction

  // One cycle. A fill in P4 must see the occupancy after every pass and
  // every recount commit of earlier cycles, because that is the point where
  // it takes effect.
  task automatic step(input pass_t next, input bit start, input bit commit);
    nb_llc_row_t old_row;
    nb_llc_row_t new_row;
    bit          expected;
    bit          overlap;

    p2_valid       = stage[2].valid;
    p2_part        = stage[2].part;
    p3_valid       = stage[3].valid;
    p3_part        = stage[3].part;
    p4_valid       = stage[4].valid;
    p4_part        = stage[4].part;
    p4_walk        = stage[4].valid && stage[4].walk;
    p4_walk_way    = nb_llc_way_t'(stage[4].way);
    p4_set         = nb_llc_set_t'(stage[4].set);
    recount_start  = start;
    recount_commit = commit;
    p4_llc_old     = '0;
    p4_llc_new     = '0;
    overlap        = commit && stage[3].valid && stage[3].check;

    if (stage[4].valid) begin
      for (int way = 0; way < NB_LLC_WAYS; way++) old_row[way] = image[stage[4].set][way];
      new_row = old_row;
      if (!stage[4].walk) begin
        new_row[stage[4].way]       = '0;
        new_row[stage[4].way].valid = 1'b1;
        new_row[stage[4].way].part  = stage[4].part;
        new_row[stage[4].way].tag   = NB_LLC_TAG_W'(unsigned'(stage[4].set * 16 + stage[4].way + 1));
      end
      p4_llc_old = old_row;
      p4_llc_new = new_row;
    end

    #0.1;
    if (stage[4].valid && stage[4].check) begin
      expected = occupancy[stage[4].part] >= int'(reg_part_limit[stage[4].part]);
      checks++;
      if (part_at_limit_p4 !== expected)
        error($sformatf("%s: at limit %b, expected %b (occupancy %0d, limit %0d)",
                        stage[4].name, part_at_limit_p4, expected, occupancy[stage[4].part],
                        reg_part_limit[stage[4].part]));
    end

    @(posedge clk);
    #0.2;
    if (overlap) commit_overlaps++;
    if (stage[4].valid) begin
      for (int way = 0; way < NB_LLC_WAYS; way++) begin
        if (old_row[way].valid && !(new_row[way].valid && new_row[way].part == old_row[way].part &&
                                    new_row[way].tag == old_row[way].tag)) begin
          occupancy[old_row[way].part]--;
        end
        if (new_row[way].valid && !(old_row[way].valid && new_row[way].part == old_row[way].part &&
                                    new_row[way].tag == old_row[way].tag)) begin
          occupancy[new_row[way].part]++;
        end
        image[stage[4].set][way] = new_row[way];
      end
    end
    if (commit) begin
      for (int p = 0; p < NB_PARTS; p++) occupancy[p] = lines_of(nb_part_t'(p));
    end
    stage[4] = stage[3];
    stage[3] = stage[2];
    stage[2] = next;
  endtask

  task automatic drain();
    for (int i = 0; i < 4; i++) step(no_pass(), 1'b0, 1'b0);
  endtask

  // Partition 1 holds Limit lines, one is dropped uncounted as a tag
  // double-bit error does, and a walk over every slot recounts. The fill
  // under test sits delay cycles behind the commit in P3 (0 is the cycle of
  // the commit itself).
  task automatic scenario(input int delay, input string name);
    for (int set = 0; set < Sets; set++)
    for (int way = 0; way < NB_LLC_WAYS; way++) image[set][way] = '0;

    // Fill to the limit, then drop one line
    for (int set = 0; set < Limit; set++) step(fill_pass(set, 0, Part, "setup fill"), 1'b0, 1'b0);
    drain();
    if (int'(part_reg_occ[Part]) != Limit)
      error($sformatf("%s: occupancy %0d after %0d fills", name, part_reg_occ[Part], Limit));
    image[Limit-1][0] = '0;

    // Recount walk over every slot of the bench's sets
    step(no_pass(), 1'b1, 1'b0);
    for (int way = 0; way < NB_LLC_WAYS; way++)
    for (int set = 0; set < Sets; set++) step(walk_pass(set, way), 1'b0, 1'b0);
    drain();

    // Fill of partition 1 into an invalid way of set 6, around the commit
    step(fill_pass(6, 1, Part, name), 1'b0, 1'b0);
    step(no_pass(), 1'b0, delay == 1);
    step(no_pass(), 1'b0, delay == 0);
    drain();
    if (int'(part_reg_occ[Part]) != lines_of(Part))
      error($sformatf("%s: occupancy %0d at the end, rows hold %0d", name, part_reg_occ[Part],
                      lines_of(Part)));

    // Back to empty, counted, for the next scenario
    for (int set = 0; set < Sets; set++)
    for (int way = 0; way < NB_LLC_WAYS; way++) image[set][way] = '0;
    step(no_pass(), 1'b1, 1'b0);
    drain();
    step(no_pass(), 1'b0, 1'b1);
    drain();
    for (int p = 0; p < NB_PARTS; p++) occupancy[p] = 0;
  endtask

  initial begin
    for (int k = 2; k <= 4; k++) stage[k] = no_pass();
    for (int p = 0; p < NB_PARTS; p++) begin
      reg_part_mask[p]  = '1;
      reg_part_limit[p] = '1;
      occupancy[p]      = 0;
    end
    reg_part_limit[Part] = nb_part_count_t'(Limit);
    p2_valid       = 1'b0;
    p3_valid       = 1'b0;
    p4_valid       = 1'b0;
    recount_start  = 1'b0;
    recount_commit = 1'b0;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;

    scenario(1, "fill in P2 at the commit");
    scenario(0, "fill in P3 at the commit");

    $display("%0d limit checks, %0d with the fill in P3 at a recount commit", checks,
             commit_overlaps);
    if (commit_overlaps == 0) error("no fill was in P3 at a recount commit");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
