// Stashes into partition 5, whose mask is ways 0 and 1 and whose limit is
// one line. The first stash allocates. The second, in the same set, must
// replace the first, which is dirty and goes to memory. The third, in
// another set, has no line of its own to replace and goes to memory.

task automatic top_io_stash_at_limit();
  nb_addr_t first_line;
  nb_addr_t second_line;
  nb_addr_t third_line;
  logic [7:0] payload[$];
  nb_llc_entry_t entry;
  int way;
  logic [31:0] occupancy;
  longint start;

  wait_init();
  part_history_reset();
  part_write(5, 16'h0003, 16'd1);
  part_wait_reclaim();
  first_line = llc_line(130, 1, 16);
  second_line = llc_line(130, 2, 16);
  third_line = llc_line(131, 1, 16);

  payload_fill(payload, 64, 8'h10, 8'd1);
  io_write_checked(first_line, payload, 1'b1, 4'd5, 8'd4, "first stash");
  tb_check(llc_entry_of(first_line, entry, way) && way <= 1 && entry.part == 4'd5,
           "first stash not allocated in partition 5's ways");
  reg_read(part_occupancy_reg(5), occupancy);
  tb_check(occupancy == 1, $sformatf("occupancy %0d after the first stash", occupancy));

  payload_fill(payload, 64, 8'h40, 8'd1);
  start = cycle;
  io_write_checked(second_line, payload, 1'b1, 4'd5, 8'd4, "second stash");
  wait_quiet();
  tb_check(llc_entry_of(second_line, entry, way) && way <= 1 && entry.part == 4'd5,
           "second stash did not replace partition 5's own line");
  tb_check(llc_way_of(first_line) < 0, "the first stashed line is still in the LLC");
  tb_check(count_mem(1'b1, line_of(first_line), start) == 1,
           "the replaced dirty stash was not written to memory");
  tb_check(memory_word(first_line) == 64'h1716_1514_1312_1110, $sformatf(
           "memory holds %h for the replaced stash", memory_word(first_line)));

  payload_fill(payload, 64, 8'h70, 8'd1);
  start = cycle;
  io_write_checked(third_line, payload, 1'b1, 4'd5, 8'd4, "third stash");
  wait_quiet();
  tb_check(llc_way_of(third_line) < 0, "a stash over the limit allocated with no own line to replace");
  tb_check(count_mem(1'b1, line_of(third_line), start) == 1, "the bypassed stash did not go to memory");
  tb_check(memory_word(third_line) == 64'h7776_7574_7372_7170, $sformatf(
           "memory holds %h for the bypassed stash", memory_word(third_line)));
  reg_read(part_occupancy_reg(5), occupancy);
  tb_check(occupancy == 1, $sformatf("occupancy %0d at the end, limit 1", occupancy));
  load_expect(3, second_line, 64'h4746_4544_4342_4140, "read of the stash that stayed");
  load_expect(3, third_line, 64'h7776_7574_7372_7170, "read of the bypassed stash");
endtask

`NB_TOP_TEST(top_io_stash_at_limit)
