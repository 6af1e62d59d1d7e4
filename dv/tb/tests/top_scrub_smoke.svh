// The patrol scrubber corrects a single-bit error in place and turns a
// double-bit error into poison, so each is counted once

task automatic scrub_inject_ce(input nb_addr_t address);
  data_row_t row;
  int way;
  int bank;
  int row_index;
  way = llc_way_of(address);
  if (way < 0) tb_fail($sformatf("line %h not in the LLC for data error injection", address));
  bank = int'(address[7:6]);
  row_index = (((llc_set_of(address) >> 2) * NB_LLC_WAYS) + way) * 2 + int'(address[5]);
  row = data_row_read(bank, row_index);
  row[64*int'(address[4:3])+9] ^= 1'b1;
  data_row_write(bank, row_index, row);
endtask

task automatic top_scrub_smoke();
  nb_addr_t corrected;
  nb_addr_t broken;
  logic [31:0] value;
  logic [63:0] stored;
  int waited;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);

  // Interval clamp
  reg_write(12'h308, 32'h0005_0000);
  reg_read(12'h308, value);
  tb_check(value == 32'h0010_0000, $sformatf("NB_SCRUB_CTRL %h after writing interval 5", value));

  corrected = llc_line(2, 7);
  broken = llc_line(3, 7);
  stored = store_value(6, 1, corrected);
  l2_store(6, corrected, stored);
  evict_wait(6, corrected);
  load_expect(7, broken, memory_word(broken), "line before the error");
  evict_wait(7, broken);
  wait_quiet();
  scrub_inject_ce(corrected);
  inject_data_ue(broken);
  scoreboard_add_poison(broken, 2'b01);

  // Scrub until both errors are counted, then once more round every way
  reg_write(12'h308, 32'h0010_0001);
  waited = 0;
  do begin
    wait_cycles(500);
    waited += 500;
    reg_read(NB_ERR_DATA_UE, value);
    if (waited > 200000) tb_fail("the scrubber never found the double-bit error");
  end while (value == 0);
  // A register read now and then keeps the port watchdog quiet
  for (int round = 0; round < (16 * LLC_SETS * NB_LLC_WAYS + 2000) / 1000; round++) begin
    wait_cycles(1000);
    reg_read(NB_STATUS, value);
  end
  reg_write(12'h308, 32'h0010_0000);
  reg_read(12'h200, value);
  tb_check(value == 1, $sformatf("NB_ERR_DATA_CE %0d after one injected bit and two rounds", value));
  reg_read(NB_ERR_DATA_UE, value);
  tb_check(value == 1, $sformatf("NB_ERR_DATA_UE %0d after one injected word and two rounds", value));

  load_expect(8, corrected, stored, "corrected line");
  expect_poison(8, broken, 1'b1, "scrubbed double-bit error");
  reg_read(NB_ERR_DATA_UE, value);
  tb_check(value == 1, $sformatf("NB_ERR_DATA_UE %0d after reading the poisoned line", value));
  report_error_events(2);
endtask

`NB_TOP_TEST(top_scrub_smoke)
