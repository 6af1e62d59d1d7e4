// Range clean and clean-invalidate, set/way clean-invalidate and command
// rejection through NB_MAINT_CMD

task automatic maint_command(input logic [2:0] op, input string what);
  logic [31:0] status;
  logic [31:0] irq;
  reg_write(NB_IRQ_STATUS, 32'(1) << 8);
  reg_write(NB_MAINT_CMD, 32'(op));
  reg_read(NB_STATUS, status);
  if (status[STATUS_MAINT_REJECTED]) tb_fail({what, ": command rejected"});
  wait_status(STATUS_MAINT_DONE, 5000, what);
  tb_check(u_mem.mem_writes_outstanding() == 0, {what, ": MAINT_DONE before every B"});
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_BUSY], {what, ": MAINT_BUSY after MAINT_DONE"});
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[8], {what, ": no MAINT_DONE interrupt status"});
endtask

task automatic maint_range(input nb_addr_t first, input nb_addr_t last) ;
  reg_write(12'h404, first[31:0]);
  reg_write(12'h408, {16'd0, first[47:32]});
  reg_write(12'h40C, last[31:0]);
  reg_write(12'h410, {16'd0, last[47:32]});
endtask

task automatic top_maint_smoke();
  nb_addr_t llc_dirty;
  nb_addr_t l2_dirty;
  nb_addr_t shared;
  nb_addr_t setway_line;
  logic [63:0] stored_llc;
  logic [63:0] stored_l2;
  logic [63:0] stored_setway;
  logic [31:0] status;
  nb_mesi_e state;
  int way;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // Rejections: reserved opcode, set index out of range
  reg_write(NB_MAINT_CMD, 32'd6);
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_MAINT_REJECTED] && !status[STATUS_MAINT_BUSY],
           $sformatf("reserved opcode not rejected: NB_STATUS %h", status));
  reg_write(NB_MAINT_SETWAY, 32'(LLC_SETS));
  reg_write(NB_MAINT_CMD, 32'd4);
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_MAINT_REJECTED] && !status[STATUS_MAINT_BUSY],
           $sformatf("set index %0d not rejected: NB_STATUS %h", LLC_SETS, status));

  // A dirty line in the LLC and one dirty in core 1's L2, next to each other
  llc_dirty = llc_line(30, 2);
  l2_dirty = llc_dirty + 64;
  shared = llc_dirty + 128;
  stored_llc = store_value(0, 1, llc_dirty);
  stored_l2 = store_value(1, 2, l2_dirty);
  l2_store(0, llc_dirty, stored_llc);
  evict_wait(0, llc_dirty);
  l2_store(1, l2_dirty, stored_l2);
  load_expect(2, shared, memory_word(shared), "shared line");
  load_expect(3, shared, memory_word(shared), "shared line, second holder");
  wait_quiet();

  // Range clean: both values reach memory, the holders keep their lines
  maint_range(llc_dirty, shared);
  maint_command(3'd1, "range clean");
  tb_check(u_mem.mem_read_word(llc_dirty) == stored_llc, "range clean missed the LLC line");
  tb_check(u_mem.mem_read_word(l2_dirty) == stored_l2, "range clean missed the L2 line");
  tb_check(llc_way_of(llc_dirty) >= 0, "range clean dropped the clean LLC copy");
  tb_check(u_l2.l2_holds(2, shared, state) && u_l2.l2_holds(3, shared, state),
           "range clean removed a sharer");

  // Range clean-invalidate: nothing of the range stays in the LLC, SF or L2s
  stored_l2 = store_value(1, 3, l2_dirty);
  l2_store(1, l2_dirty, stored_l2);
  wait_quiet();
  maint_command(3'd2, "range clean-invalidate");
  tb_check(u_mem.mem_read_word(l2_dirty) == stored_l2, "clean-invalidate lost the L2 data");
  for (int i = 0; i < 3; i++) begin
    tb_check(llc_way_of(llc_dirty + 64 * i) < 0, $sformatf("line %0d still in the LLC", i));
    tb_check(sf_way_of(llc_dirty + 64 * i) < 0, $sformatf("line %0d still in the SF", i));
  end
  tb_check(!u_l2.l2_holds(1, l2_dirty, state) && !u_l2.l2_holds(2, shared, state),
           "an L2 still holds a line of the range");

  // Set/way clean-invalidate of a dirty LLC line
  setway_line = llc_line(33, 5);
  stored_setway = store_value(4, 4, setway_line);
  l2_store(4, setway_line, stored_setway);
  evict_wait(4, setway_line);
  wait_quiet();
  way = llc_way_of(setway_line);
  tb_check(way >= 0, "set/way line did not allocate");
  reg_write(NB_MAINT_SETWAY, (32'(way) << 16) | 32'(llc_set_of(setway_line)));
  maint_command(3'd4, "set/way clean-invalidate");
  tb_check(llc_way_of(setway_line) < 0, "set/way clean-invalidate left the line");
  tb_check(u_mem.mem_read_word(setway_line) == stored_setway, "set/way lost the dirty data");

  load_expect(5, llc_dirty, stored_llc, "range line after maintenance");
  load_expect(5, l2_dirty, stored_l2, "L2 line after maintenance");
  load_expect(5, setway_line, stored_setway, "set/way line after maintenance");
  wait_quiet();
endtask

`NB_TOP_TEST(top_maint_smoke)
