// A reclaim walk and a command share one engine: a walk triggered while a
// command runs starts after the command, and a command accepted while a walk
// runs starts after the walk and reads MAINT_BUSY from its acceptance

`include "feature_helpers.svh"

localparam int EngineOrderRegion = 35;
localparam int EngineOrderPart = 3;
localparam int EngineOrderMargin = 64;

// A dirty line of the partition in an LLC set, written back by core 2
task automatic engine_order_dirty_line(input int set, output nb_addr_t address,
                                       output logic [63:0] value, output int way);
  nb_llc_entry_t entry;
  address = llc_line(set, 5, EngineOrderRegion);
  value = store_value(2, 1, address);
  l2_store(2, address, value);
  evict_wait(2, address);
  wait_quiet();
  tb_check(llc_entry_of(address, entry, way) && entry.dirty && int'(entry.part) == EngineOrderPart,
           $sformatf("setup: line %h is not dirty in the LLC for partition %0d", address,
                     EngineOrderPart));
endtask

// The walk waits for a running command
task automatic engine_order_walk_behind_command(output longint waited);
  nb_addr_t reclaimed;
  nb_addr_t held;
  logic [63:0] reclaimed_value;
  logic [63:0] held_value;
  logic [31:0] status;
  longint accepted;
  longint trigger;
  longint last_busy;
  int way;
  int polls;
  int writes;

  engine_order_dirty_line(0, reclaimed, reclaimed_value, way);
  held = llc_line(20, 5, EngineOrderRegion);
  held_value = store_value(4, 1, held);
  l2_store(4, held, held_value);
  wait_quiet();
  l2_set_snoop_delay(4, 3000, 3000);

  maint_range(held, held);
  reg_write(NB_MAINT_CMD, 32'(MAINT_RANGE_CLEAN));
  accepted = cycle;
  while (count_snoops(4, line_of(held), accepted, cycle + 1) == 0) begin
    @(posedge clk);
    if (cycle - accepted > 2000) tb_fail("the range clean never snooped core 4");
  end

  // Narrow the partition's mask so that the walk must clean the line
  reg_write(NB_PART_BASE + 12'(16 * EngineOrderPart), 32'(16'hFFFF & ~(16'd1 << way)));
  trigger = cycle;
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_MAINT_BUSY] && status[STATUS_RECLAIM_BUSY] && !status[STATUS_RECLAIM_DONE],
           $sformatf("narrowing write during a range clean: NB_STATUS %h", status));

  // Until the command is done the line stays and is not written
  last_busy = trigger;
  polls = 0;
  do begin
    wait_cycles(8);
    reg_read(NB_STATUS, status);
    polls++;
    if (status[STATUS_MAINT_BUSY]) begin
      last_busy = cycle;
      tb_check(llc_way_of(reclaimed) == way && count_mem(1'b1, line_of(reclaimed), trigger) == 0,
               "the reclaim walk cleaned its line while the range clean still ran");
    end
    if (polls > 5000) tb_fail($sformatf("range clean never done: NB_STATUS %h", status));
  end while (!status[STATUS_MAINT_DONE]);
  waited = last_busy - trigger;
  l2_set_snoop_delay(4, 0, 0);
  tb_check(memory_word(held) == held_value, "the range clean did not write core 4's data");

  wait_status(STATUS_RECLAIM_DONE, 20000, "reclaim walk behind the range clean");
  writes = count_mem(1'b1, line_of(reclaimed), trigger);
  tb_check(writes == 1 && llc_way_of(reclaimed) < 0 && memory_word(reclaimed) == reclaimed_value,
           $sformatf("reclaim walk behind the range clean: %0d writes of its line, way %0d, memory %h",
                     writes, llc_way_of(reclaimed), memory_word(reclaimed)));
  foreach (mem_aw_log[i])
  if (mem_aw_log[i].line == line_of(reclaimed) && longint'(mem_aw_log[i].cycle) >= trigger)
    tb_check(longint'(mem_aw_log[i].cycle) > last_busy, $sformatf(
             "the reclaim write of %h at cycle %0d came before the range clean was done (busy at %0d)",
             reclaimed, mem_aw_log[i].cycle, last_busy));
  $display("walk behind a command: the command ran %0d cycles after the narrowing write", waited);
endtask

// The command waits for a running walk
task automatic engine_order_command_behind_walk(output longint waited);
  nb_addr_t reclaimed;
  nb_addr_t held;
  logic [63:0] reclaimed_value;
  logic [63:0] held_value;
  logic [31:0] mask;
  logic [31:0] status;
  longint accepted;
  longint reclaim_rise;
  longint maint_seen;
  int snoop_cycle;
  int way;
  int polls;

  engine_order_dirty_line(1, reclaimed, reclaimed_value, way);
  held = llc_line(21, 5, EngineOrderRegion);
  held_value = store_value(4, 2, held);
  l2_store(4, held, held_value);
  wait_quiet();

  reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_RECLAIM_DONE);
  reg_write(NB_IRQ_ENABLE, 32'(1) << IRQ_RECLAIM_DONE);
  maint_range(held, held);
  reg_read(NB_PART_BASE + 12'(16 * EngineOrderPart), mask);
  reg_write(NB_PART_BASE + 12'(16 * EngineOrderPart), mask & ~(32'd1 << way));
  reg_write(NB_MAINT_CMD, 32'(MAINT_RANGE_CLEAN));
  accepted = cycle;
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_RECLAIM_BUSY],
           $sformatf("window not reached: no walk ran at the command, NB_STATUS %h", status));
  tb_check(!status[STATUS_MAINT_REJECTED] && status[STATUS_MAINT_BUSY] &&
           !status[STATUS_MAINT_DONE], $sformatf(
           "a range clean accepted during a reclaim walk: NB_STATUS %h", status));

  reclaim_rise = -1;
  maint_seen = -1;
  polls = 0;
  fork
    begin
      while (!slice_irq) @(posedge clk);
      reclaim_rise = cycle;
    end
  join_none
  do begin
    wait_cycles(8);
    reg_read(NB_STATUS, status);
    polls++;
    if (status[STATUS_MAINT_DONE] && maint_seen < 0) maint_seen = cycle;
    if (polls > 20000) tb_fail($sformatf("command behind a walk never done: NB_STATUS %h", status));
  end while (!(status[STATUS_MAINT_DONE] && status[STATUS_RECLAIM_DONE]));
  wait fork;
  reg_write(NB_IRQ_ENABLE, 32'd0);

  snoop_cycle = -1;
  foreach (snp_log[i])
  if (snp_log[i].msg.line == line_of(held) && longint'(snp_log[i].cycle) >= accepted) begin
    snoop_cycle = int'(snp_log[i].cycle);
    break;
  end
  waited = reclaim_rise - accepted;
  $display("command behind a walk: accepted at %0d, reclaim interrupt at %0d, command's snoop at %0d, MAINT_DONE read at %0d",
           accepted, reclaim_rise, snoop_cycle, maint_seen);
  tb_check(snoop_cycle >= 0 && longint'(snoop_cycle) + EngineOrderMargin >= reclaim_rise, $sformatf(
           "the range clean snooped its line at cycle %0d, before the walk ended (interrupt at %0d)",
           snoop_cycle, reclaim_rise));
  tb_check(maint_seen > reclaim_rise, "MAINT_DONE read before the walk's interrupt");
  tb_check(memory_word(held) == held_value && memory_word(reclaimed) == reclaimed_value &&
           llc_way_of(reclaimed) < 0, "command behind a walk: a line was not cleaned");
endtask

task automatic top_maint_engine_order();
  longint walk_wait;
  longint command_wait;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_partition(2, nb_part_t'(EngineOrderPart));

  engine_order_walk_behind_command(walk_wait);
  engine_order_command_behind_walk(command_wait);

  u_l2.l2_set_partition(2, nb_part_t'(0));
  set_partition(EngineOrderPart, 16'hFFFF, 16'hFFFF);
  wait_quiet();
  tb_check(walk_wait >= 1000, $sformatf(
           "window not reached: the command ran only %0d cycles after the narrowing write", walk_wait));
  tb_check(command_wait >= 1000, $sformatf(
           "window not reached: the walk ended %0d cycles after the command was accepted",
           command_wait));
endtask

`NB_TOP_TEST(top_maint_engine_order)
