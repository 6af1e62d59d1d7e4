// Partition 2 fills ways 0 to 3 of a few sets with dirty lines. Its mask then
// moves to ways 4 to 7, and later its limit drops below its occupancy, while
// partition 0 keeps allocating in the same sets. After each reclaim walk
// every line of partition 2 lies inside its mask, its occupancy is within its
// limit, and the data of every reclaimed line is in memory.

task automatic r9_fill(input int core, input int first_set, input int sets, input int tags,
                       input int number, input int tag_base = 100);
  for (int tag = 0; tag < tags; tag++) begin
    for (int set = first_set; set < first_set + sets; set++) begin
      nb_addr_t address;
      address = llc_line(set, tag_base + tag, 13);
      l2_store(core, address, store_value(core, number, address));
      evict_wait(core, address);
    end
  end
endtask

task automatic r9_check_memory(input int core, input int first_set, input int sets,
                               input int tags, input int number, input string what,
                               input int tag_base = 100);
  for (int tag = 0; tag < tags; tag++) begin
    for (int set = first_set; set < first_set + sets; set++) begin
      nb_addr_t address;
      nb_llc_entry_t entry;
      int way;
      address = llc_line(set, tag_base + tag, 13);
      if (!llc_entry_of(address, entry, way) && memory_word(address) != store_value(
              core, number, address
          ))
        tb_fail($sformatf("%s: reclaimed line %h holds %h in memory, expected %h", what, address,
                          memory_word(address), store_value(core, number, address)));
    end
  end
endtask

task automatic top_r9_partition_change();
  int sets[$];
  int lines_in_old_ways;
  longint walk_start;
  longint walk_allocations;
  logic [31:0] status;

  wait_init();
  walk_allocations = 0;
  part_history_reset();
  for (int set = 40; set < 48; set++) sets.push_back(set);
  part_monitor_start(sets);
  part_write(2, 16'h000F, 16'hFFFF);
  part_write(0, 16'hFFF0, 16'hFFFF);
  part_wait_reclaim();
  u_l2.l2_set_partition(4, 4'd2);
  for (int core = 0; core < 4; core++) u_l2.l2_set_partition(core, 4'd0);

  // Partition 2 fills ways 0 to 3 of eight sets with dirty lines
  r9_fill(4, 40, 8, 4, 1);
  wait_quiet();
  tb_check(part_count[2] == 32, $sformatf("partition 2 holds %0d lines after the fill, expected 32",
                                          part_count[2]));

  // Mask moved to ways 4 to 7 while partition 0 allocates in the same sets
  fork
    for (int core = 0; core < 4; core++) begin
      fork
        automatic int worker = core;
        // Start just ahead of the mask write, so that first touches meet the walk
        wait_cycles(480);
        l2_random_traffic(worker, 120, llc_line(40, 200 + worker, 13), 8, 60, seed * 8 + worker);
      join_none
    end
    begin
      wait_cycles(500);
      part_write(2, 16'h00F0, 16'hFFFF);
      walk_start = part_allocations;
      reg_read(NB_STATUS, status);
      tb_check(status[STATUS_RECLAIM_BUSY] || status[STATUS_RECLAIM_DONE],
               "mask shrink did not start a reclaim walk");

      // Allocations up to the last status read that still shows the walk
      while (status[STATUS_RECLAIM_BUSY]) begin
        walk_allocations = part_allocations - walk_start;
        wait_cycles(8);
        reg_read(NB_STATUS, status);
      end
      part_wait_reclaim();
    end
  join
  wait fork;
  $display("allocations while the reclaim walk ran: %0d", walk_allocations);
  tb_check(walk_allocations > 0,
           "window not reached: partition 0 allocated nothing while the reclaim walk ran");
  wait_quiet();
  lines_in_old_ways = 0;
  foreach (sets[i]) begin
    for (int way = 0; way < 4; way++) begin
      nb_llc_entry_t entry;
      entry = llc_entry_at(sets[i], way);
      if (entry.valid && entry.part == 4'd2) lines_in_old_ways++;
    end
  end
  tb_check(lines_in_old_ways == 0, $sformatf(
           "%0d lines of partition 2 left in ways 0 to 3 after the walk", lines_in_old_ways));
  r9_check_memory(4, 40, 8, 4, 1, "after the mask move");
  part_check_registers("after the mask move");

  // Refill ways 4 to 7, then lower the limit below the occupancy
  r9_fill(4, 40, 8, 4, 2);
  wait_quiet();
  // Dead write-backs may bypass and partition 0 keeps some of ways 4 to 7, so
  // the refill need not reach 32 lines. The drop only has to start above 6.
  tb_check(part_count[2] > 6, $sformatf(
           "partition 2 holds only %0d lines before the limit drop", part_count[2]));
  part_write(2, 16'h00F0, 16'd6);
  part_wait_reclaim();
  wait_quiet();
  tb_check(part_count[2] <= 6, $sformatf("partition 2 holds %0d lines after the walk, limit 6",
                                         part_count[2]));
  r9_check_memory(4, 40, 8, 4, 2, "after the limit drop");
  part_check_registers("after the limit drop");

  // Allocations from now on replace partition 2's own lines
  r9_fill(4, 40, 8, 2, 3);
  wait_quiet();
  tb_check(part_count[2] <= 6, $sformatf("partition 2 grew to %0d lines over its limit of 6",
                                         part_count[2]));
  part_check_registers("after allocations at the limit");
  part_monitor_on = 1'b0;
endtask

`NB_TOP_TEST(top_r9_partition_change)
