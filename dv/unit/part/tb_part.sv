// Unit testbench of the reclaim decision and the occupancy recount of nb_part

module tb_part;

  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;

  // The bench walks only the first few sets, and keeps its traffic there too
  localparam int Sets = 8;
  localparam int Rounds = 200;

  int unsigned seed = 1;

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
  nb_part_t       p3_walk_part;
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
    .p3_walk_part     (p3_walk_part),
    .part_walk_full_p4(part_walk_full_p4)
  );

  // ---------------------------------------------------------------------------
  // Bench model of the rows and the pipe
  // ---------------------------------------------------------------------------

  typedef struct {
    bit       valid;
    bit       walk;
    int       set;
    int       way;
    bit       fill;
    nb_part_t part;
  } pass_t;

  nb_llc_entry_t image [Sets][NB_LLC_WAYS];
  pass_t         stage [2:4];
  bit            reclaim[NB_PARTS];
  int            errors = 0;
  int            decisions = 0;
  int            decisions_full = 0;
  int            ahead_walk = 0;
  int            ahead_traffic = 0;
  int            ahead_same_part = 0;
  bit            changed_ahead[NB_PARTS];
  int            walked_p4;
  int            walk_slot;
  int            walk_gap;
  int            walk_spacing;
  int            traffic_percent;

  function automatic void error(string what);
    errors++;
    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);
  endfunction

  function automatic int slot_of(int set, int way);
    return way * Sets + set;
  endfunction

  // Lines of p in slots the walk has passed, counted from the rows
  function automatic int walked_lines(nb_part_t p, int slot);
    int count = 0;
    for (int s = 0; s < slot; s++) begin
      if (image[s%Sets][s/Sets].valid && image[s%Sets][s/Sets].part == p) count++;
    end
    return count;
  endfunction

  function automatic int lines_of(nb_part_t p);
    int count = 0;
    for (int set = 0; set < Sets; set++)
    for (int way = 0; way < NB_LLC_WAYS; way++)
    if (image[set][way].valid && image[set][way].part == p) count++;
    return count;
  endfunction

  function automatic bit set_in_flight(int set);
    for (int k = 2; k <= 4; k++) if (stage[k].valid && stage[k].set == set) return 1'b1;
    return 1'b0;
  endfunction

  function automatic nb_llc_entry_t random_line(nb_part_t p);
    nb_llc_entry_t entry;
    entry       = '0;
    entry.valid = 1'b1;
    entry.part  = p;
    entry.tag   = NB_LLC_TAG_W'($urandom());
    return entry;
  endfunction

  // A traffic pass: a fill of partition p, or an invalidation
  function automatic pass_t traffic_pass();
    pass_t pass;
    pass.valid = 1'b1;
    pass.walk  = 1'b0;
    pass.fill  = ($urandom_range(99) < 70);
    pass.part  = nb_part_t'($urandom_range(3));
    pass.set   = $urandom_range(Sets - 1);
    pass.way   = $urandom_range(NB_LLC_WAYS - 1);
    return pass;
  endfunction

  // One cycle: drive the stages, check the walk decision in P4, then clock
  task automatic step(input pass_t next, input bit start, input bit commit);
    nb_llc_row_t old_row;
    nb_llc_row_t new_row;
    nb_llc_entry_t target;
    bit expect_full;

    p2_valid       = stage[2].valid;
    p2_part        = stage[2].part;
    p3_valid       = stage[3].valid;
    p3_part        = stage[3].part;
    p3_walk_part   = stage[3].valid && stage[3].walk ? image[stage[3].set][stage[3].way].part : '0;
    p4_valid       = stage[4].valid;
    p4_part        = stage[4].part;
    p4_walk        = stage[4].valid && stage[4].walk;
    p4_walk_way    = nb_llc_way_t'(stage[4].way);
    p4_set         = nb_llc_set_t'(stage[4].set);
    recount_start  = start;
    recount_commit = commit;
    p4_llc_old     = '0;
    p4_llc_new     = '0;

    if (stage[4].valid) begin
      for (int way = 0; way < NB_LLC_WAYS; way++) old_row[way] = image[stage[4].set][way];
      new_row = old_row;
      if (stage[4].walk) begin
        target = old_row[stage[4].way];
        #0.1;
        if (target.valid) begin
          expect_full = walked_lines(target.part, walk_slot_of_stage4()) >=
                        int'(reg_part_limit[target.part]);
          decisions++;
          if (expect_full) decisions_full++;
          if (changed_ahead[target.part]) ahead_same_part++;
          if (part_walk_full_p4 !== expect_full)
            error($sformatf("slot %0d partition %0d: full %b, expected %b (%0d walked, limit %0d)",
                            walk_slot_of_stage4(), target.part, part_walk_full_p4, expect_full,
                            walked_lines(target.part, walk_slot_of_stage4()),
                            reg_part_limit[target.part]));
          if (reclaim[target.part] &&
              (!reg_part_mask[target.part][stage[4].way] || part_walk_full_p4)) begin
            new_row[stage[4].way] = '0;
          end
        end
      end else if (stage[4].fill) begin
        new_row[stage[4].way] = random_line(stage[4].part);
      end else begin
        new_row[stage[4].way] = '0;
      end
      p4_llc_old = old_row;
      p4_llc_new = new_row;
    end

    // Partitions whose walked count this pass changes, for the next pass
    for (int p = 0; p < NB_PARTS; p++) changed_ahead[p] = 1'b0;
    if (stage[4].valid && stage[4].walk) begin
      walked_p4 = walk_slot_of_stage4() + 1;
      if (new_row[stage[4].way].valid) changed_ahead[new_row[stage[4].way].part] = 1'b1;
    end else if (stage[4].valid && walk_slot_of_stage4() < walked_p4 &&
                 old_row[stage[4].way] != new_row[stage[4].way]) begin
      if (old_row[stage[4].way].valid) changed_ahead[old_row[stage[4].way].part] = 1'b1;
      if (new_row[stage[4].way].valid) changed_ahead[new_row[stage[4].way].part] = 1'b1;
    end

    @(posedge clk);
    #0.2;
    if (stage[4].valid) begin
      for (int way = 0; way < NB_LLC_WAYS; way++) image[stage[4].set][way] = new_row[way];
    end
    if (stage[3].valid && stage[3].walk && stage[4].valid) begin
      if (stage[4].walk) ahead_walk++;
      else ahead_traffic++;
    end
    stage[4] = stage[3];
    stage[3] = stage[2];
    stage[2] = next;
  endtask

  function automatic int walk_slot_of_stage4();
    return slot_of(stage[4].set, stage[4].way);
  endfunction

  function automatic pass_t no_pass();
    pass_t pass;
    pass.valid = 1'b0;
    pass.walk  = 1'b0;
    pass.set   = -1;
    pass.way   = 0;
    pass.fill  = 1'b0;
    pass.part  = '0;
    return pass;
  endfunction

  // Traffic only, then drain the pipe
  task automatic run_traffic(int cycles);
    walked_p4 = 0;
    for (int i = 0; i < cycles; i++) begin
      pass_t pass;
      pass = traffic_pass();
      if (set_in_flight(pass.set)) pass = no_pass();
      step(pass, 1'b0, 1'b0);
    end
    for (int i = 0; i < 4; i++) step(no_pass(), 1'b0, 1'b0);
  endtask

  // A reclaim walk over every slot, with traffic beside it, then the commit
  task automatic run_walk();
    int spacing;
    step(no_pass(), 1'b1, 1'b0);
    walk_slot = 0;
    walked_p4 = 0;
    spacing   = 0;
    while (walk_slot < Sets * NB_LLC_WAYS) begin
      pass_t pass;
      pass = no_pass();
      if (spacing == 0 && !set_in_flight(walk_slot % Sets)) begin
        pass.valid = 1'b1;
        pass.walk  = 1'b1;
        pass.set   = walk_slot % Sets;
        pass.way   = walk_slot / Sets;
        walk_slot++;
        spacing = $urandom_range(walk_spacing - 1);
      end else begin
        if (spacing > 0) spacing--;
        if ($urandom_range(99) < traffic_percent) begin
          pass = traffic_pass();
          // Traffic keeps to the masks, as allocations do
          if (pass.fill && !reg_part_mask[pass.part][pass.way]) pass = no_pass();
          else if (set_in_flight(pass.set)) pass = no_pass();
        end
      end
      step(pass, 1'b0, 1'b0);
    end
    for (int i = 0; i < 4; i++) step(no_pass(), 1'b0, 1'b0);
    step(no_pass(), 1'b0, 1'b1);
    step(no_pass(), 1'b0, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------

  task automatic round(int number);
    int lines_before[NB_PARTS];
    int inside_before[NB_PARTS];
    int dropped;
    bit quiet;

    quiet           = (number % 2 == 0);
    walk_spacing    = 1 + number % 4;
    traffic_percent = quiet ? 0 : 40;

    // Fill with traffic under wide masks, so every count is exact
    for (int p = 0; p < NB_PARTS; p++) begin
      reg_part_mask[p]  = '1;
      reg_part_limit[p] = '1;
      reclaim[p]        = 1'b0;
    end
    run_traffic(300);
    for (int p = 0; p < NB_PARTS; p++) begin
      if (int'(part_reg_occ[p]) != lines_of(nb_part_t'(p)))
        error($sformatf("round %0d: occupancy of %0d is %0d before the walk, rows hold %0d",
                        number, p, part_reg_occ[p], lines_of(nb_part_t'(p))));
    end

    // Drop a few lines uncounted, as a tag double-bit error does
    dropped = $urandom_range(3);
    for (int i = 0; i < dropped; i++) image[$urandom_range(Sets-1)][$urandom_range(15)] = '0;

    // New masks and limits for partitions 0 to 2
    for (int p = 0; p < 3; p++) begin
      reclaim[p]        = 1'b1;
      reg_part_mask[p]  = nb_way_mask_t'($urandom()) | 16'h0001;
      reg_part_limit[p] = nb_part_count_t'($urandom_range(20));
      lines_before[p]   = lines_of(nb_part_t'(p));
      inside_before[p]  = 0;
      for (int set = 0; set < Sets; set++)
      for (int way = 0; way < NB_LLC_WAYS; way++)
      if (image[set][way].valid && image[set][way].part == nb_part_t'(p) && reg_part_mask[p][way])
        inside_before[p]++;
    end

    run_walk();

    for (int p = 0; p < NB_PARTS; p++) begin
      if (int'(part_reg_occ[p]) != lines_of(nb_part_t'(p)))
        error($sformatf("round %0d: occupancy of %0d is %0d after the walk, rows hold %0d",
                        number, p, part_reg_occ[p], lines_of(nb_part_t'(p))));
    end
    if (quiet) begin
      for (int p = 0; p < 3; p++) begin
        int expected;
        expected = inside_before[p] < int'(reg_part_limit[p]) ? inside_before[p] :
                                                                int'(reg_part_limit[p]);
        if (lines_of(nb_part_t'(p)) != expected)
          error($sformatf("round %0d: partition %0d keeps %0d lines, expected min(%0d, %0d)",
                          number, p, lines_of(nb_part_t'(p)), inside_before[p],
                          reg_part_limit[p]));
        for (int set = 0; set < Sets; set++)
        for (int way = 0; way < NB_LLC_WAYS; way++)
        if (image[set][way].valid && image[set][way].part == nb_part_t'(p) && !reg_part_mask[p][way])
          error($sformatf("round %0d: partition %0d line outside its mask in way %0d", number,
                          p, way));
      end
    end
    $display("round %2d: spacing %0d, traffic %0d%%, %0d dropped, partition 0 to 2 limits %0d %0d %0d",
             number, walk_spacing, traffic_percent, dropped, reg_part_limit[0],
             reg_part_limit[1], reg_part_limit[2]);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    for (int set = 0; set < Sets; set++)
    for (int way = 0; way < NB_LLC_WAYS; way++) image[set][way] = '0;
    for (int k = 2; k <= 4; k++) stage[k] = no_pass();
    for (int p = 0; p < NB_PARTS; p++) begin
      reg_part_mask[p]  = '1;
      reg_part_limit[p] = '1;
    end
    p2_valid       = 1'b0;
    p3_valid       = 1'b0;
    p4_valid       = 1'b0;
    recount_start  = 1'b0;
    recount_commit = 1'b0;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;

    for (int number = 0; number < Rounds; number++) round(number);

    $display("%0d walk decisions, %0d of them full, %0d right after a change of the same partition",
             decisions, decisions_full, ahead_same_part);
    $display("%0d walk passes right behind a walk pass, %0d behind traffic", ahead_walk,
             ahead_traffic);
    if (decisions_full == 0 || ahead_same_part == 0 || ahead_walk == 0 || ahead_traffic == 0)
      error("a case was never reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
