// A tag double-bit error invalidates a way of partition 7 without a
// decrement, so its occupancy stays one high. A reclaim walk of partition 7
// then recounts it and keeps all seven lines. A walk to a limit of five keeps
// the first five in walk order, and a full flush recounts every partition to
// zero.

task automatic top_r12_tag_ue_occupancy();
  logic [31:0] occupancy;
  logic [63:0] value;
  logic poison;
  nb_addr_t lines[$];
  int walk_order[$];
  int slot_line[int];
  int slot;
  int kept;
  bit was_dirty;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);
  u_l2.l2_set_partition(2, 4'd7);
  for (int i = 0; i < 8; i++) begin
    lines.push_back(llc_line(180 + i, 1, 26));
    load_expect(2, lines[i], memory_word(lines[i]), "partition 7 line");
    evict_wait(2, lines[i]);
  end
  wait_quiet();
  reg_read(part_occupancy_reg(7), occupancy);
  tb_check(occupancy == 8, $sformatf("occupancy %0d after eight allocations", occupancy));

  // The damaged way is found by a read in its set and dropped uncounted
  inject_tag_ue_lost(lines[3], was_dirty);
  l2_load(4, llc_line(183, 2, 26), value, poison);
  wait_quiet();
  tb_check(llc_way_of(lines[3]) < 0, "the damaged way is still valid");
  reg_read(part_occupancy_reg(7), occupancy);
  tb_check(occupancy == 8, $sformatf(
           "occupancy %0d after a tag double-bit error, expected 8 (no decrement)", occupancy));

  // A limit drop to 7 starts a walk that recounts: seven lines, no reclaim
  set_partition(7, 16'hFFFF, 16'd7);
  wait_reclaim();
  wait_quiet();
  reg_read(part_occupancy_reg(7), occupancy);
  tb_check(occupancy == 7, $sformatf("occupancy %0d after the reclaim walk, expected 7", occupancy));
  for (int i = 0; i < 8; i++)
    if (i != 3) tb_check(llc_way_of(lines[i]) >= 0, $sformatf(
                         "line %0d was reclaimed although the recount is within the limit", i));

  // Down to five: the walk keeps the first five lines in walk order, which
  // visits way 0 of every set, then way 1, and so on
  foreach (lines[i]) begin
    if (i == 3) continue;
    slot = llc_way_of(lines[i]) * LLC_SETS + int'(llc_set_of(lines[i]));
    walk_order.push_back(slot);
    slot_line[slot] = i;
  end
  walk_order.sort();
  set_partition(7, 16'hFFFF, 16'd5);
  wait_reclaim();
  wait_quiet();
  reg_read(part_occupancy_reg(7), occupancy);
  tb_check(occupancy == 5, $sformatf("occupancy %0d after the walk to limit 5, expected 5",
                                     occupancy));
  foreach (walk_order[k]) begin
    int i;
    i = slot_line[walk_order[k]];
    if (k < 5) tb_check(llc_way_of(lines[i]) >= 0, $sformatf(
                        "line %0d, number %0d in walk order, was reclaimed under limit 5", i, k));
    else tb_check(llc_way_of(lines[i]) < 0, $sformatf(
                  "line %0d, number %0d in walk order, was kept under limit 5", i, k));
  end

  // A second error, then a full flush recounts to zero
  kept = slot_line[walk_order[0]];
  inject_tag_ue_lost(lines[kept], was_dirty);
  l2_load(4, llc_line(180 + kept, 2, 26), value, poison);
  wait_quiet();
  full_flush();
  for (int p = 0; p < NB_PARTS; p++) begin
    reg_read(part_occupancy_reg(p), occupancy);
    tb_check(occupancy == 0, $sformatf("partition %0d occupancy %0d after a full flush", p,
                                       occupancy));
  end
endtask

`NB_TOP_TEST(top_r12_tag_ue_occupancy)
