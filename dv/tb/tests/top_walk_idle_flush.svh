// Length of a full flush with no traffic, once on an empty slice and once
// with 512 dirty lines spread over every set. The time runs from the command
// write to the first status read that shows FLUSH_DONE, so it is a few APB
// polls long. Memory must hold every written line afterwards.

task automatic walk_timed_flush(input string what, output longint cycles);
  longint start;
  start = cycle;
  full_flush();
  cycles = cycle - start;
  $display("idle flush, %s: %0d cycles at %0d sets", what, cycles, LLC_SETS);
endtask

task automatic top_walk_idle_flush();
  longint empty_cycles;
  longint filled_cycles;
  int llc_valid;
  int llc_dirty;
  int sf_valid;

  wait_init();
  walk_timed_flush("empty slice", empty_cycles);

  // Two dirty lines in every set
  for (int tag = 0; tag < 2; tag++) begin
    for (int set = 0; set < LLC_SETS; set++) begin
      nb_addr_t address;
      address = llc_line(set, 300 + tag, 14);
      l2_store(set % 8, address, store_value(set % 8, 1, address));
      evict_wait(set % 8, address);
    end
  end
  wait_quiet();
  array_census(llc_valid, llc_dirty, sf_valid);
  tb_check(llc_dirty == 2 * LLC_SETS, $sformatf("%0d dirty LLC lines after the fill, expected %0d",
                                                llc_dirty, 2 * LLC_SETS));
  walk_timed_flush("512 dirty lines", filled_cycles);

  array_census(llc_valid, llc_dirty, sf_valid);
  tb_check(llc_valid == 0 && sf_valid == 0, $sformatf(
           "%0d LLC lines and %0d SF entries left after the flush", llc_valid, sf_valid));
  for (int tag = 0; tag < 2; tag++) begin
    for (int set = 0; set < LLC_SETS; set++) begin
      nb_addr_t address;
      address = llc_line(set, 300 + tag, 14);
      if (memory_word(address) != store_value(set % 8, 1, address))
        tb_fail($sformatf("line %h holds %h in memory after the flush, expected %h", address,
                          memory_word(address), store_value(set % 8, 1, address)));
    end
  end
endtask

`NB_TOP_TEST(top_walk_idle_flush)
