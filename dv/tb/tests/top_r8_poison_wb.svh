// Poison from memory (RUSER), from a double-bit data error and from an AXI
// read error travels from L2 to the LLC and to memory per beat and is seen
// at every later read, while the clean beat stays usable.

// Carry a line whose beat 0 is poisoned through a store to beat 1, a dirty
// WriteBack, an LLC hit, a flush to memory and a read from memory
task automatic poison_journey(input nb_addr_t line_address, input int first_core,
                              input string what);
  logic [63:0] stored;
  longint start;
  int first;

  expect_poison(first_core, line_address, 1'b1, {what, ", first read"});
  expect_poison(first_core, line_address + 32, 1'b0, {what, ", first read of the clean beat"});
  stored = store_value(first_core, 1, line_address + 40);
  l2_store(first_core, line_address + 40, stored);
  start = cycle;
  l2_evict(first_core, line_address);
  wait_quiet();
  first = find_wb(first_core, line_of(line_address), start);
  tb_check(first >= 0 && wb_log[first].msg.poison && !wb_log[first+1].msg.poison, {
           what, ": WriteBack does not carry the poison of beat 0 only"});
  expect_poison(first_core + 1, line_address, 1'b1, {what, ", LLC hit"});
  load_expect(first_core + 1, line_address + 40, stored, {what, ", clean beat after the LLC"});
  l2_flush_all();
  wait_quiet();
  full_flush();
  tb_check(u_mem.mem_read_poison(line_address) && !u_mem.mem_read_poison(line_address + 32), {
           what, ": memory does not hold the poison of beat 0 only"});
  tb_check(memory_word(line_address + 40) == stored, {what, ": memory lost the stored word"});
  expect_poison(first_core + 2, line_address, 1'b1, {what, ", read from memory"});
  load_expect(first_core + 2, line_address + 40, stored, {what, ", clean beat from memory"});
endtask

task automatic top_r8_poison_wb();
  nb_addr_t memory_line;
  nb_addr_t error_line;
  nb_addr_t axi_line;
  logic [1:0][NB_DATA_W-1:0] data;
  logic [1:0] poison;
  logic [31:0] count;
  logic [31:0] irq;

  wait_init();
  // Poison is the expected answer here, so the scoreboard must accept it
  u_l2.l2_set_poison_allowed(1'b1);
  memory_line = llc_line(110, 1);
  error_line = llc_line(111, 1);
  axi_line = llc_line(112, 1);

  // Poison stored in memory
  u_mem.mem_read_line(line_of(memory_line), data, poison);
  u_mem.mem_write_line(line_of(memory_line), data, 2'b01);
  poison_journey(memory_line, 0, "RUSER poison");

  // Double-bit error in the data array
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  load_expect(4, error_line, memory_word(error_line), "line before error injection");
  l2_evict(4, error_line);
  wait_quiet();
  inject_data_ue(error_line);
  scoreboard_add_poison(error_line, 2'b01);
  poison_journey(error_line, 4, "data double-bit error");
  reg_read(NB_ERR_DATA_UE, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_UE %0d after one injected word", count));
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[IRQ_DATA_UE], "no DATA_UE interrupt status");

  // AXI read error poisons both beats
  u_mem.mem_inject_read_error(line_of(axi_line), 1'b1);
  scoreboard_add_poison(axi_line, 2'b11);
  expect_poison(8, axi_line, 1'b1, "AXI read error, beat 0");
  expect_poison(8, axi_line + 32, 1'b1, "AXI read error, beat 1");
  u_mem.mem_inject_read_error(line_of(axi_line), 1'b0);
  reg_read(NB_ERR_AXI_READ, count);
  tb_check(count == 2, $sformatf("NB_ERR_AXI_READ %0d after one failed burst", count));
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[IRQ_AXI_READ], "no AXI_READ interrupt status");

  // Core 8 keeps its poisoned copy of the AXI line, which is clean, so the
  // final flush drops it and memory keeps the good data
  report_error_events(3);
endtask

`NB_TOP_TEST(top_r8_poison_wb)
