// Sixteen cores in four partitions load, store and evict over a few sets
// while masks and limits change under them. The partition monitor checks
// every cycle that no partition exceeds its ways or its limit. Then a stash
// to a line that a core holds in M must invalidate that core and hit on the
// next core read.

task automatic top_uc4_partitions_stash();
  int sets[$];
  nb_addr_t stash_line;
  logic [7:0] payload[$];
  nb_llc_entry_t entry;
  nb_sf_entry_t sf_entry;
  int way;
  longint start;
  exchange_t exchange;
  logic [63:0] value;
  logic poison;

  wait_init();
  part_history_reset();
  for (int set = 0; set < 24; set++) sets.push_back(set);
  part_monitor_start(sets);

  // Four partitions of four cores each
  part_write(0, 16'h00FF, 16'd64);
  part_write(1, 16'hFF00, 16'd96);
  part_write(2, 16'h0F0F, 16'd40);
  part_write(3, 16'hFFFF, 16'd24);
  part_wait_reclaim();
  for (int core = 0; core < NB_CORES; core++) u_l2.l2_set_partition(core, nb_part_t'(core / 4));
  l2_set_capacity(6);
  l2_set_backpressure(10, 10, 10);
  u_mem.mem_set_read_latency(20, 80);
  u_mem.mem_set_write_latency(10, 60);
  u_mem.mem_set_reorder(1'b1);

  // Traffic, with mask and limit changes in the middle of it
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      l2_random_traffic(worker, 160, llc_line(0, worker, 12), 24, 50, seed * 16 + worker);
    join_none
  end
  fork
    begin
      wait_cycles(3000);
      part_write(0, 16'h000F, 16'd32);
      part_write(2, 16'h0F0F, 16'd8);
      wait_cycles(1500);
      part_write(1, 16'hF0F0, 16'd96);
      part_write(3, 16'hFFFF, 16'd4);
    end
  join
  wait fork;
  l2_wait_idle();
  part_wait_reclaim();
  wait_quiet();
  $display("partition monitor: %0d cycles, %0d allocations, %0d replaced their own line, %0d at the limit",
           part_monitor_cycles, part_allocations, part_replacements_own, part_allocations_at_limit);
  tb_check(part_allocations > 100, "window not reached: too few LLC allocations under partitions");
  tb_check(part_allocations_at_limit > 0, "window not reached: no allocation met a partition limit");
  part_check_registers("after traffic and reclaim");

  // Stash a whole line that core 3 holds in M, with room in partition 3
  part_write(3, 16'hFFFF, 16'd200);
  stash_line = llc_line(5, 40, 12);
  l2_store(3, stash_line, store_value(3, 1, stash_line));
  wait_quiet();
  payload_fill(payload, 64, 8'h21, 8'd3);
  start = cycle;
  io_write_checked(stash_line, payload, 1'b1, 4'd3, 8'd7, "stash to a Modified line");
  tb_check(count_snoops(3, line_of(stash_line), start, cycle + 1) == 1,
           "the old holder was not snooped by the stash");
  tb_check(llc_entry_of(stash_line, entry, way), "stashed line is not in the LLC");
  tb_check(entry.dirty && entry.cls == NB_CLASS_C4 && entry.rrpv == 2'd0 && entry.part == 4'd3,
           $sformatf("stashed line entry dirty %0d class %0d RRPV %0d partition %0d", entry.dirty,
                     entry.cls, entry.rrpv, entry.part));
  tb_check(part_now(3).mask[way], "stash allocated outside its partition's mask");
  tb_check(!sf_entry_of(stash_line, sf_entry), "the SF still has an entry after the stash");

  // The next core read hits and is granted M (no other holder, dirty copy)
  start = cycle;
  l2_load(9, stash_line, value, poison);
  tb_check(value == payload_word(payload, 0) && !poison, $sformatf(
           "read after stash returned %h", value));
  exchange = last_exchange(9, stash_line, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4, "read after the stash did not hit");
  tb_check(dat_log[exchange.dat].msg.state == NB_MESI_M, $sformatf(
           "read after the stash granted %s, expected M", dat_log[exchange.dat].msg.state.name()));
  load_expect(3, stash_line + 8, payload_word(payload, 8), "old holder reads the stashed line");
  wait_quiet();
  part_check_registers("after the stash");
  part_monitor_on = 1'b0;
endtask

`NB_TOP_TEST(top_uc4_partitions_stash)
