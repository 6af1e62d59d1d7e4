// A limit drop starts a reclaim walk over many dirty lines of partition 4.
// While that walk runs, the mask of partition 4 shrinks and partition 1's
// limit drops too, with traffic in the same sets. A second walk must follow,
// and when RECLAIM_DONE is set both partitions obey their final values.

task automatic top_reclaim_mask_change();
  int sets[$];
  logic [31:0] status;
  bit busy_at_second_write;

  wait_init();
  part_history_reset();
  for (int set = 0; set < 32; set++) sets.push_back(50 + set);
  part_monitor_start(sets);
  u_l2.l2_set_partition(4, 4'd4);
  u_l2.l2_set_partition(5, 4'd4);
  u_l2.l2_set_partition(6, 4'd1);
  for (int core = 0; core < 4; core++) u_l2.l2_set_partition(core, 4'd0);
  part_write(0, 16'hF000, 16'hFFFF);
  part_wait_reclaim();

  // Partitions 4 and 1 fill dirty lines
  fork
    r9_fill(4, 50, 32, 3, 1);
    begin
      for (int tag = 0; tag < 3; tag++) begin
        for (int set = 50; set < 82; set++) begin
          nb_addr_t address;
          address = llc_line(set, 120 + tag, 13);
          l2_store(5, address, store_value(5, 1, address));
          evict_wait(5, address);
        end
      end
    end
    // Partition 1's lines are its own, apart from partition 4's
    r9_fill(6, 50, 32, 2, 1, 160);
  join
  wait_quiet();
  $display("before the walks: partition 4 holds %0d lines, partition 1 holds %0d", part_count[4],
           part_count[1]);

  fork
    for (int core = 0; core < 4; core++) begin
      fork
        automatic int worker = core;
        l2_random_traffic(worker, 100, llc_line(50, 220 + worker, 13), 32, 60, seed * 4 + worker);
      join_none
    end
    begin
      part_write(4, 16'h0FFF, 16'd40);
      wait_cycles(20);
      reg_read(NB_STATUS, status);
      busy_at_second_write = status[STATUS_RECLAIM_BUSY] && !status[STATUS_RECLAIM_DONE];
      part_write(4, 16'h0033, 16'd40);
      part_write(1, 16'hFFFF, 16'd10);
      part_wait_reclaim();
    end
  join
  wait fork;
  wait_quiet();
  tb_check(busy_at_second_write, "window not reached: the first walk was over before the mask write");
  tb_check(part_count[4] <= 40 && part_count[1] <= 10, $sformatf(
           "after the walks partition 4 holds %0d lines (limit 40), partition 1 holds %0d (limit 10)",
           part_count[4], part_count[1]));
  foreach (sets[i]) begin
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      nb_llc_entry_t entry;
      entry = llc_entry_at(sets[i], way);
      if (entry.valid && entry.part == 4'd4 && !part_now(4).mask[way])
        tb_fail($sformatf("partition 4 line in way %0d of set %0d after the walks", way, sets[i]));
    end
  end
  r9_check_memory(4, 50, 32, 3, 1, "partition 4 after the walks");
  r9_check_memory(6, 50, 32, 2, 1, "partition 1 after the walks", 160);
  part_check_registers("after the walks");
  part_monitor_on = 1'b0;
endtask

`NB_TOP_TEST(top_reclaim_mask_change)
