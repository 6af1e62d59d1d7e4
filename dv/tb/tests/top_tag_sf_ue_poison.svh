// A double-bit error in an LLC tag way and in an SF way: the way is
// invalidated, the row gets a damaged mark, later reads in the set that take
// their data from memory come back poisoned, the error is counted and
// interrupts, and after the marks are cleared reads are clean again. A tag
// error in a dirty way loses the newer data, so memory keeps the old value
// through the final flush. The poison checks are this test's own, so the
// scoreboard lets poison through.

task automatic clear_damage();
  logic [31:0] status;
  int polls;
  reg_write(NB_DAMAGE_CTRL, 32'h1);
  polls = 0;
  do begin
    reg_read(NB_DAMAGE_STATUS, status);
    polls++;
    if (polls > 2000) tb_fail("damaged-mark clear never finished");
  end while (status[2]);
  tb_check(status[1:0] == 2'b00, "damage status not zero after the clear");
  reg_read(12'h244, status);
  tb_check(status == 32'd0, $sformatf("NB_DAMAGE_COUNT reads %h after the clear", status));
endtask

// One injected error counts once. The count is read again later, with the
// slice idle, so that a count that keeps rising is told apart in the report.
task automatic check_error_count(input logic [NB_APB_ADDR_W-1:0] address, input string name);
  logic [31:0] first;
  logic [31:0] second;
  reg_read(address, first);
  wait_cycles(100);
  reg_read(address, second);
  if (first != 1 || second != 1)
    tb_fail(
        $sformatf(
        "%s reads %0d, then %0d 100 idle cycles later, after one damaged way", name, first, second
        ));
endtask

task automatic top_tag_sf_ue_poison();
  nb_addr_t lines[$];
  logic [63:0] value;
  logic poison;
  logic [31:0] register_value;
  int set;
  int sf_set;
  bit was_dirty;
  logic [63:0] old_value;
  logic [63:0] stored;
  llc_row_t row;
  nb_llc_entry_t entry;

  wait_init();
  // Poison is the expected answer here, so the scoreboard must accept it
  u_l2.l2_set_poison_allowed(1'b1);
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  reg_write(NB_IRQ_ENABLE, 32'h7);
  scoreboard_allow_poison(1'b1);

  // LLC tag: line 0 sits clean in the LLC, its way is damaged, and the read
  // of line 1 finds the error. The test does not rely on whether the read
  // that finds the error is itself poisoned.
  set = 140;
  for (int tag = 0; tag < 4; tag++) lines.push_back(llc_line(set, tag, 6));
  load_expect(0, lines[0], memory_word(lines[0]), "line before tag error");
  l2_evict(0, lines[0]);
  wait_quiet();
  inject_tag_ue_lost(lines[0], was_dirty);
  tb_check(!was_dirty, "setup: the clean line is dirty in the LLC");
  l2_load(1, lines[1], value, poison);
  wait_quiet();
  check_error_count(NB_ERR_TAG_UE, "NB_ERR_TAG_UE");
  reg_read(NB_DAMAGE_STATUS, register_value);
  tb_check(register_value[0], "LLC damaged mark not reported");
  reg_read(12'h244, register_value);
  tb_check(register_value == 32'h0000_0001, $sformatf(
           "NB_DAMAGE_COUNT reads %h after one damaged LLC row", register_value));
  reg_read(NB_IRQ_STATUS, register_value);
  tb_check(register_value[IRQ_TAG_UE], "no TAG_UE interrupt status");
  tb_check(slice_irq, "interrupt not raised for an enabled TAG_UE");
  expect_poison(2, lines[0], 1'b1, "line whose tag way was lost");
  expect_poison(3, lines[2], 1'b1, "other miss in the damaged set");
  clear_damage();
  expect_poison(4, lines[3], 1'b0, "miss after the marks were cleared");

  // SF: core 5 and 6 share line 0 of an SF set, its SF way is damaged, and a
  // read of line 1 finds the error
  lines.delete();
  sf_set = 2 * 150 + 1;
  for (int tag = 0; tag < 4; tag++) lines.push_back(sf_line(sf_set, tag, 6));
  l2_load(5, lines[0], value, poison);
  l2_load(6, lines[0], value, poison);
  wait_quiet();
  inject_sf_ue(lines[0]);
  l2_load(7, lines[1], value, poison);
  wait_quiet();
  check_error_count(NB_ERR_SF_UE, "NB_ERR_SF_UE");
  reg_read(NB_DAMAGE_STATUS, register_value);
  tb_check(register_value[1], "SF damaged mark not reported");
  reg_read(12'h244, register_value);
  tb_check(register_value == 32'h0001_0000, $sformatf(
           "NB_DAMAGE_COUNT reads %h after one damaged SF row", register_value));
  reg_read(NB_IRQ_STATUS, register_value);
  tb_check(register_value[IRQ_SF_UE], "no SF_UE interrupt status");
  expect_poison(8, lines[2], 1'b1, "line with no SF entry in the damaged SF set");
  clear_damage();
  expect_poison(9, lines[3], 1'b0, "miss after the marks were cleared");

  // LLC tag, dirty way: core 10's store reaches the LLC by a dirty
  // WriteBack and nowhere else, then the way's tag takes a double-bit error
  lines.delete();
  set = 160;
  for (int tag = 0; tag < 2; tag++) lines.push_back(llc_line(set, tag, 6));
  old_value = memory_word(lines[0]);
  stored = store_value(10, 1, lines[0]);
  l2_store(10, lines[0], stored);
  evict_wait(10, lines[0]);
  wait_quiet();
  tb_check(llc_way_of(lines[0]) >= 0, "setup: the dirty WriteBack did not allocate");
  row = llc_row_read(int'(lines[0][7:6]), llc_set_of(lines[0]) >> 2);
  entry = nb_llc_entry_t'(row[llc_way_of(lines[0])*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
  tb_check(entry.dirty, "setup: the written-back line is clean in the LLC");
  inject_tag_ue_lost(lines[0], was_dirty);
  tb_check(was_dirty, "the scoreboard did not see the dirty LLC copy");
  l2_load(11, lines[1], value, poison);
  wait_quiet();
  reg_read(NB_ERR_TAG_UE, register_value);
  tb_check(register_value == 2, $sformatf("NB_ERR_TAG_UE %0d after a second damaged way",
                                          register_value));
  expect_poison(12, lines[0], 1'b1, "line whose dirty tag way was lost");
  tb_check(memory_word(lines[0]) == old_value, "memory holds data from a way lost to a tag error");

  reg_write(NB_IRQ_STATUS, 32'h7);
  reg_write(NB_IRQ_ENABLE, 32'h0);
  report_error_events(3);
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_tag_sf_ue_poison)
