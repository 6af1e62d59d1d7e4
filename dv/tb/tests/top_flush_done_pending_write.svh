// Core 0 holds eight lines in M when a full flush starts and writes them back
// while the SF walk runs its last sets. Each WriteBack takes effect under the
// flush rule and goes to memory. With WRITE_CAP at 1 and slow B responses the
// writes wait in the write-pending table behind each other. FLUSH_DONE may
// only rise once every one of them has its B, so memory must hold all eight
// values in the cycle the flush interrupt rises.
//
// The eviction start is timed from a hierarchical probe of the SF walk
// position in nb_maint. The checks use the ports and the memory model.

task automatic top_flush_done_pending_write();
  localparam int Lines = 8;
  localparam logic [NB_APB_ADDR_W-1:0] MemCaps = 12'h300;
  nb_addr_t lines[$];
  logic [63:0] values[$];
  logic [63:0] at_done[$];
  longint flush_start;
  longint done_cycle;
  longint evict_start;
  int acked_in_flush;
  int missing;
  logic [31:0] status;

  wait_init();
  if (!BACKDOOR) tb_fail("the walk probe needs the slice's RTL (define NB_SLICE_BACKDOOR)");

  // Lines in the last SF sets, held in M by core 0
  for (int index = 0; index < Lines; index++) begin
    lines.push_back(sf_line(500 + index, 3, 29));
    values.push_back(store_value(0, 1 + index, lines[index]));
    l2_store(0, lines[index], values[index]);
  end
  wait_quiet();

  // One write at a time, each held 400 cycles before its B
  reg_write(MemCaps, 32'h0000_0130);
  u_mem.mem_set_write_latency(400, 400);

  reg_write(NB_IRQ_ENABLE, 32'(1) << IRQ_FLUSH_DONE);
  reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_FLUSH_DONE);
  reg_write(NB_MAINT_CMD, 32'(MAINT_FULL_FLUSH));
  flush_start = cycle;
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_FLUSH_BUSY], "full flush not running after the command");

  done_cycle  = -1;
  evict_start = -1;
  fork
    begin
      while (!slice_irq) begin
        @(posedge clk);
        if (cycle - flush_start > 200000) tb_fail("no flush interrupt within 200000 cycles");
      end
      done_cycle = cycle;
      foreach (lines[index]) at_done.push_back(memory_word(lines[index]));
    end
    begin
      // Status reads keep the watchdog fed while the walks pass an almost
      // empty slice without a port transfer
      while (done_cycle < 0) begin
        wait_cycles(1000);
        if (done_cycle < 0) reg_read(NB_STATUS, status);
      end
    end
    begin
`ifdef NB_SLICE_BACKDOOR
      while (!(u_dut.u_maint.sf_phase_q && int'(u_dut.u_maint.sf_set_q) >= 470)) @(posedge clk);
`endif
      evict_start = cycle;
      for (int index = 0; index < Lines; index++) begin
        fork
          automatic int line_index = index;
          evict_wait(0, lines[line_index]);
        join_none
      end
      wait fork;
    end
  join

  // Every WriteBack must have taken effect while the flush ran
  acked_in_flush = 0;
  foreach (lines[index]) begin
    int wb;
    int ack;
    wb  = find_wb(0, line_of(lines[index]), flush_start);
    ack = wb >= 0 ? find_rsp(0, wb_log[wb].msg.txn, longint'(wb_log[wb].cycle)) : -1;
    if (ack >= 0 && longint'(rsp_log[ack].cycle) < done_cycle) acked_in_flush++;
  end
  missing = 0;
  foreach (lines[index]) begin
    if (at_done[index] != values[index]) begin
      missing++;
      $display("line %h: memory holds %h when the flush interrupt rises, expected %h",
               lines[index], at_done[index], values[index]);
    end
  end
  $display("flush from cycle %0d to %0d, evictions from %0d, %0d WbAcks inside the flush, %0d lines missing from memory",
           flush_start, done_cycle, evict_start, acked_in_flush, missing);
  tb_check(acked_in_flush == Lines, $sformatf(
           "window not reached: %0d of %0d WriteBacks took effect while the flush ran",
           acked_in_flush, Lines));
  tb_check(missing == 0, $sformatf(
           "FLUSH_DONE rose with %0d flush-rule writes still without their B", missing));

  reg_write(MemCaps, 32'h0000_3030);
  u_mem.mem_set_write_latency(8, 8);
  reg_write(NB_IRQ_ENABLE, 32'd0);
  wait_quiet();
endtask

`NB_TOP_TEST(top_flush_done_pending_write)
