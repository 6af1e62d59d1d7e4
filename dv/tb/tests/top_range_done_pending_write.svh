// Range clean and range clean-invalidate of dirty lines while the memory port
// takes one write at a time (WRITE_CAP = 1) and holds every B for 400 cycles,
// so the command's writes queue in the slice. MAINT_DONE and its interrupt may
// only rise once every write of the range has its B. In the cycle the
// interrupt rises the AXI logs must show no write of a range line without its
// B, and memory must hold every new value.

localparam int RangeDoneLines = 8;

// Writes of range lines between two cycles, and how many of them had their B
// before the second one. A B belongs to the first AW of its ID before it.
function automatic void range_write_census(input bit in_range[nb_line_addr_t], input longint since,
                                          input longint bound, output int issued,
                                          output int answered, output longint first_b);
  issued   = 0;
  answered = 0;
  first_b  = -1;
  foreach (mem_aw_log[i]) begin
    longint aw_cycle;
    aw_cycle = longint'(mem_aw_log[i].cycle);
    if (aw_cycle < since || aw_cycle >= bound || !in_range.exists(mem_aw_log[i].line)) continue;
    issued++;
    foreach (mem_b_log[j]) begin
      longint b_cycle;
      b_cycle = longint'(mem_b_log[j].cycle);
      if (b_cycle <= aw_cycle || mem_b_log[j].id != mem_aw_log[i].id) continue;
      if (b_cycle < bound) begin
        answered++;
        if (first_b < 0 || b_cycle < first_b) first_b = b_cycle;
      end
      break;
    end
  end
endfunction

// Lines 0 to 3 go dirty into the LLC by a dirty WriteBack, lines 4 to 7
// stay in M in an L2
task automatic range_done_dirty(input nb_addr_t lines[$], input int number,
                                output logic [63:0] values[$]);
  values.delete();
  foreach (lines[index]) begin
    int core;
    core = index;
    values.push_back(store_value(core, number, lines[index]));
    l2_store(core, lines[index], values[index]);
    if (index < RangeDoneLines / 2) evict_wait(core, lines[index]);
  end
  wait_quiet();
endtask

task automatic range_done_command(input logic [2:0] op, input nb_addr_t lines[$],
                                  input logic [63:0] values[$], input string what,
                                  output int queued, output string fault);
  bit in_range[nb_line_addr_t];
  logic [63:0] at_done[$];
  logic [31:0] status;
  logic [31:0] irq;
  longint start;
  longint done_cycle;
  longint first_b;
  int issued;
  int answered;
  int issued_before_b;
  int unused_answered;
  longint unused_first;
  int stale;

  foreach (lines[index]) in_range[line_of(lines[index])] = 1'b1;
  reg_write(NB_IRQ_STATUS, 32'(1) << 8);
  maint_range(lines[0], lines[$]);
  start = cycle;
  reg_write(NB_MAINT_CMD, 32'(op));
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_REJECTED], {what, ": command rejected"});
  tb_check(status[STATUS_MAINT_BUSY], $sformatf("%s: MAINT_BUSY clear after the command, NB_STATUS %h",
                                                what, status));

  // Memory as the slice's interrupt rises
  while (!slice_irq) begin
    @(posedge clk);
    if (cycle - start > 100000) tb_fail({what, ": no MAINT_DONE interrupt within 100000 cycles"});
  end
  done_cycle = cycle;
  foreach (lines[index]) at_done.push_back(memory_word(lines[index]));

  range_write_census(in_range, start, done_cycle, issued, answered, first_b);
  range_write_census(in_range, start, first_b < 0 ? done_cycle : first_b, issued_before_b,
                     unused_answered, unused_first);
  queued = RangeDoneLines - issued_before_b;
  stale  = 0;
  foreach (lines[index]) begin
    if (at_done[index] != values[index]) begin
      stale++;
      $display("%s: line %h holds %h in memory when MAINT_DONE rises, expected %h", what,
               lines[index], at_done[index], values[index]);
    end
  end
  $display("%s: from cycle %0d to %0d, %0d range writes with AW, %0d with B, %0d still queued at the first B, %0d lines stale",
           what, start, done_cycle, issued, answered, queued, stale);

  fault = "";
  if (issued != answered || answered != RangeDoneLines || stale != 0)
    fault = $sformatf(
        "%s: MAINT_DONE rose with %0d of %0d range writes answered by B (%0d without AW) and %0d lines stale in memory",
        what, answered, RangeDoneLines, RangeDoneLines - issued, stale);

  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_MAINT_DONE] && !status[STATUS_MAINT_BUSY], $sformatf(
           "%s: NB_STATUS %h with the MAINT_DONE interrupt raised", what, status));
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[8], {what, ": no MAINT_DONE interrupt status bit"});
  wait_quiet();
endtask

task automatic top_range_done_pending_write();
  localparam logic [NB_APB_ADDR_W-1:0] MemCaps = 12'h300;
  nb_addr_t lines[$];
  logic [63:0] values[$];
  int queued_clean;
  int queued_invalidate;
  string fault_clean;
  string fault_invalidate;
  nb_mesi_e state;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  for (int index = 0; index < RangeDoneLines; index++) lines.push_back(llc_line(70 + index, 5, 27));
  range_done_dirty(lines, 1, values);
  for (int index = 0; index < RangeDoneLines / 2; index++)
    tb_check(llc_way_of(lines[index]) >= 0, $sformatf("setup: line %h did not allocate",
                                                      lines[index]));

  // One write at a time, each held 400 cycles before its B
  reg_write(MemCaps, 32'h0000_0130);
  u_mem.mem_set_write_latency(400, 400);
  reg_write(NB_IRQ_ENABLE, 32'(1) << 8);

  range_done_command(3'd1, lines, values, "range clean", queued_clean, fault_clean);
  range_done_dirty(lines, 2, values);
  range_done_command(3'd2, lines, values, "range clean-invalidate", queued_invalidate,
                     fault_invalidate);
  foreach (lines[index]) begin
    tb_check(llc_way_of(lines[index]) < 0 && sf_way_of(lines[index]) < 0, $sformatf(
             "line %h still in the LLC or SF after the range clean-invalidate", lines[index]));
    tb_check(!u_l2.l2_holds(index, lines[index], state), $sformatf(
             "core %0d still holds %h after the range clean-invalidate", index, lines[index]));
  end

  reg_write(MemCaps, 32'h0000_3030);
  u_mem.mem_set_write_latency(8, 8);
  reg_write(NB_IRQ_ENABLE, 32'd0);
  wait_quiet();

  tb_check(queued_clean > 0 && queued_invalidate > 0, $sformatf(
           "window not reached: %0d and %0d range writes were queued behind the first B",
           queued_clean, queued_invalidate));
  tb_check(fault_clean == "", fault_clean);
  tb_check(fault_invalidate == "", fault_invalidate);
endtask

`NB_TOP_TEST(top_range_done_pending_write)
