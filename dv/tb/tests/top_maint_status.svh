// Maintenance status rules: a command written during the initialization walk,
// every kind of rejection, how MAINT_REJECTED, MAINT_DONE and FLUSH_DONE
// clear, and the MAINT_DONE interrupt through its enable and strobes

`include "feature_helpers.svh"

typedef struct {
  int rejections;
  int busy_rejections;
  int flush_rejections;
  int status_reads;
} maint_status_count_t;

maint_status_count_t maint_status_count;

// Port transfers that a started command would make, from a cycle on
function automatic int maint_status_activity(input longint since);
  int count;
  count = 0;
  foreach (snp_log[i]) if (longint'(snp_log[i].cycle) >= since) count++;
  foreach (mem_aw_log[i]) if (longint'(mem_aw_log[i].cycle) >= since) count++;
  foreach (mem_ar_log[i]) if (longint'(mem_ar_log[i].cycle) >= since) count++;
  return count;
endfunction

// One command that must be rejected. Every status bit other than
// MAINT_REJECTED must read as it did before the write.
task automatic maint_status_reject(input logic [31:0] command, input string what);
  logic [31:0] status_was;
  logic [31:0] status_now;
  reg_read(NB_STATUS, status_was);
  reg_write(NB_MAINT_CMD, command);
  reg_read(NB_STATUS, status_now);
  maint_status_count.status_reads += 2;
  tb_check(status_now[STATUS_MAINT_REJECTED], $sformatf("%s: not rejected, NB_STATUS %h", what, status_now));
  tb_check((status_now & ~(32'(1) << STATUS_MAINT_REJECTED)) ==
           (status_was & ~(32'(1) << STATUS_MAINT_REJECTED)), $sformatf(
           "%s: the rejection changed NB_STATUS from %h to %h", what, status_was, status_now));
  maint_status_count.rejections++;
  if (status_was[STATUS_MAINT_BUSY] && status_now[STATUS_MAINT_BUSY]) maint_status_count.busy_rejections++;
  if (status_was[STATUS_FLUSH_BUSY] && status_now[STATUS_FLUSH_BUSY]) maint_status_count.flush_rejections++;
endtask

task automatic maint_status_expect(input logic [31:0] mask, input logic [31:0] expected,
                                   input string what);
  logic [31:0] status;
  reg_read(NB_STATUS, status);
  maint_status_count.status_reads++;
  tb_check((status & mask) == expected, $sformatf("%s: NB_STATUS %h, expected %h under mask %h",
                                                  what, status, expected, mask));
endtask

// A command written before INIT_DONE is accepted and runs after the walk
task automatic maint_status_during_walk();
  logic [31:0] status;
  int polls;

  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_INIT_DONE],
           "window not reached: INIT_DONE was set at the first register read after reset");
  reg_write(NB_MAINT_CMD, 32'(MAINT_RANGE_CLEAN));
  reg_read(NB_STATUS, status);
  $display("command during the walk: NB_STATUS %h after the write", status);
  tb_check(!status[STATUS_INIT_DONE],
           "window not reached: the walk ended before the command write completed");
  tb_check(!status[STATUS_MAINT_REJECTED] && status[STATUS_MAINT_BUSY] &&
           !status[STATUS_MAINT_DONE], $sformatf(
           "a range clean written during the initialization walk: NB_STATUS %h", status));

  polls = 0;
  do begin
    wait_cycles(4);
    reg_read(NB_STATUS, status);
    polls++;
    tb_check(status[STATUS_INIT_DONE] || !status[STATUS_MAINT_DONE], $sformatf(
             "the command written during the walk was done before the walk ended: NB_STATUS %h",
             status));
    if (polls > 2000) tb_fail($sformatf("command written during the walk never done: NB_STATUS %h",
                                        status));
  end while (!status[STATUS_MAINT_DONE]);
  tb_check(status[STATUS_INIT_DONE] && !status[STATUS_MAINT_BUSY], $sformatf(
           "command written during the walk: NB_STATUS %h at its end", status));
endtask

task automatic top_maint_status();
  nb_addr_t owner_line;
  nb_addr_t other_line;
  nb_addr_t setway_line;
  logic [63:0] owner_value;
  logic [63:0] other_value;
  logic [63:0] setway_value;
  logic [31:0] status;
  logic [31:0] irq;
  logic [31:0] unused_data;
  logic slverr;
  nb_llc_entry_t entry;
  nb_mesi_e state;
  longint since;
  longint accepted;
  int setway_way;
  int shared_snoops;
  int other_snoops;

  maint_status_count = '{default: 0};

  // Written during the initialization walk
  maint_status_during_walk();
  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // Rejections on an idle engine: reserved opcodes and set indexes at or
  // above LLC_SETS. MAINT_DONE of the last command stays set.
  reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_MAINT_DONE);
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(!irq[IRQ_MAINT_DONE], $sformatf("NB_IRQ_STATUS %h after a W1C of MAINT_DONE", irq));
  since = cycle;
  maint_status_reject(32'd0, "opcode 0");
  maint_status_reject(32'd6, "opcode 6");
  maint_status_reject(32'd7, "opcode 7");
  reg_write(NB_MAINT_SETWAY, 32'(LLC_SETS));
  maint_status_reject(32'(MAINT_SETWAY_CLEAN), "set/way clean of set LLC_SETS");
  reg_write(NB_MAINT_SETWAY, 32'h000F_07FF);
  maint_status_reject(32'(MAINT_SETWAY_CLEAN_INVALIDATE), "set/way clean-invalidate of set 2047");
  maint_status_expect(32'h0000_00FF, 32'h0000_00C1, "after five rejections on an idle engine");
  wait_cycles(200);
  maint_status_expect(32'h0000_00FF, 32'h0000_00C1, "200 cycles after the rejections");
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(!irq[IRQ_MAINT_DONE], "a rejected command raised the MAINT_DONE interrupt status");
  tb_check(maint_status_activity(since) == 0, "a rejected command made a port transfer");

  // Lines for the busy engine. The owner line stays in M at core 3, whose
  // snoop answers wait 2000 cycles, and the range clean of it runs that long.
  owner_line = llc_line(60, 1, 31);
  other_line = llc_line(61, 1, 31);
  setway_line = llc_line(62, 1, 31);
  owner_value = store_value(3, 1, owner_line);
  other_value = store_value(4, 1, other_line);
  setway_value = store_value(5, 1, setway_line);
  l2_store(3, owner_line, owner_value);
  l2_store(4, other_line, other_value);
  l2_store(5, setway_line, setway_value);
  evict_wait(5, setway_line);
  wait_quiet();
  tb_check(llc_entry_of(setway_line, entry, setway_way) && entry.dirty,
           "setup: the set/way line is not dirty in the LLC");
  reg_write(NB_MAINT_SETWAY, (32'(setway_way) << 16) | 32'(llc_set_of(setway_line)));
  maint_range(owner_line, owner_line);
  l2_set_snoop_delay(3, 2000, 2000);

  // Acceptance clears MAINT_REJECTED and MAINT_DONE
  since = cycle;
  reg_write(NB_MAINT_CMD, 32'(MAINT_RANGE_CLEAN));
  accepted = cycle;
  maint_status_expect(32'h0000_00E0, 32'h0000_0020, "right after an accepted range clean");

  // Every command written while it runs is rejected. Each would touch a line
  // that the running command leaves alone.
  while (count_snoops(3, line_of(owner_line), accepted, cycle + 1) == 0) begin
    @(posedge clk);
    if (cycle - accepted > 2000) tb_fail("the range clean never snooped core 3");
  end
  maint_status_reject(32'(MAINT_RANGE_CLEAN), "range clean while a range clean runs");
  maint_status_reject(32'(MAINT_RANGE_CLEAN_INVALIDATE),
                      "range clean-invalidate while a range clean runs");
  maint_status_reject(32'(MAINT_SETWAY_CLEAN), "set/way clean while a range clean runs");
  maint_status_reject(32'(MAINT_SETWAY_CLEAN_INVALIDATE),
                      "set/way clean-invalidate while a range clean runs");
  maint_status_reject(32'(MAINT_FULL_FLUSH), "full flush while a range clean runs");
  maint_status_expect(32'h0000_00FE, 32'h0000_00A0, "after the rejections on the busy engine");
  foreach (snprsp_log[i])
  if (longint'(snprsp_log[i].cycle) >= accepted && int'(snprsp_log[i].msg.core) == 3)
    tb_fail("window not reached: core 3 answered before the rejections were done");

  // The command ends with MAINT_REJECTED still set
  wait_status(STATUS_MAINT_DONE, 5000, "range clean under the rejections");
  l2_set_snoop_delay(3, 0, 0);
  maint_status_expect(32'h0000_00E6, 32'h0000_00C0, "at the end of the range clean");
  tb_check(memory_word(owner_line) == owner_value, $sformatf(
           "range clean: memory holds %h, expected core 3's %h", memory_word(owner_line),
           owner_value));
  shared_snoops = 0;
  other_snoops = 0;
  foreach (snp_log[i]) begin
    if (longint'(snp_log[i].cycle) < since) continue;
    if (snp_log[i].msg.line == line_of(owner_line) && snp_log[i].msg.op == NB_SNP_SHARED)
      shared_snoops++;
    else other_snoops++;
  end
  tb_check(shared_snoops == 1 && other_snoops == 0, $sformatf(
           "%0d SnpShared of the range line and %0d other snoops, expected one and none",
           shared_snoops, other_snoops));
  tb_check(u_l2.l2_holds(3, owner_line, state) && state == NB_MESI_S, $sformatf(
           "core 3 holds the cleaned line in state %0d, expected S", state));
  tb_check(count_mem(1'b1, line_of(other_line), since) == 0 &&
           count_mem(1'b1, line_of(setway_line), since) == 0,
           "a rejected command wrote a line to memory");
  tb_check(llc_entry_of(setway_line, entry, setway_way) && entry.dirty,
           "a rejected set/way command touched its way");

  // The interrupt pin follows NB_IRQ_STATUS & NB_IRQ_ENABLE, and the W1C
  // acts only through the bytes selected by the strobes
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq == 32'(1) << IRQ_MAINT_DONE, $sformatf("NB_IRQ_STATUS %h after the range clean",
                                                      irq));
  wait_cycles(4);
  tb_check(!slice_irq, "slice_irq high with NB_IRQ_ENABLE zero");
  reg_write(NB_IRQ_ENABLE, 32'(1) << IRQ_MAINT_DONE);
  wait_cycles(4);
  tb_check(slice_irq, "slice_irq low with MAINT_DONE pending and enabled");
  u_apb.apb_access(1'b1, NB_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1101, unused_data, slverr);
  reg_read(NB_IRQ_STATUS, irq);
  wait_cycles(4);
  tb_check(irq[IRQ_MAINT_DONE] && slice_irq, $sformatf(
           "a W1C without the strobe of byte 1 cleared MAINT_DONE: NB_IRQ_STATUS %h", irq));
  u_apb.apb_access(1'b1, NB_IRQ_STATUS, 32'(1) << IRQ_MAINT_DONE, 4'b0010, unused_data, slverr);
  reg_read(NB_IRQ_STATUS, irq);
  wait_cycles(4);
  tb_check(!irq[IRQ_MAINT_DONE] && !slice_irq, $sformatf(
           "the W1C of MAINT_DONE left NB_IRQ_STATUS %h, slice_irq %0d", irq, slice_irq));
  reg_write(NB_IRQ_ENABLE, 32'd0);

  // The next accepted command clears MAINT_REJECTED
  since = cycle;
  reg_write(NB_MAINT_CMD, 32'(MAINT_SETWAY_CLEAN));
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_REJECTED] && (status[STATUS_MAINT_BUSY] ^ status[STATUS_MAINT_DONE]),
           $sformatf("set/way clean after the rejections: NB_STATUS %h", status));
  wait_status(STATUS_MAINT_DONE, 5000, "set/way clean after the rejections");
  tb_check(memory_word(setway_line) == setway_value && llc_entry_of(setway_line, entry, setway_way) &&
           !entry.dirty, "the set/way clean after the rejections did not clean its line");

  // Full flush: FLUSH_DONE stays set over a range command, clears when the
  // next flush is accepted, and every command written during the flush is
  // rejected
  full_flush();
  maint_range(other_line, other_line);
  reg_write(NB_MAINT_CMD, 32'(MAINT_RANGE_CLEAN));
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_FLUSH_DONE] && !status[STATUS_FLUSH_BUSY], $sformatf(
           "a range command after a flush changed the flush bits: NB_STATUS %h", status));
  wait_status(STATUS_MAINT_DONE, 5000, "range clean after the flush");
  maint_status_expect(32'h0000_0006, 32'h0000_0004, "after the range clean that followed a flush");

  maint_status_reject(32'd0, "opcode 0 before the second flush");
  reg_write(NB_MAINT_CMD, 32'(MAINT_FULL_FLUSH));
  reg_read(NB_STATUS, status);
  $display("second full flush accepted: NB_STATUS %h", status);
  tb_check((status & 32'h0000_0086) == 32'h0000_0002, $sformatf(
           "right after a second full flush: NB_STATUS %h, expected FLUSH_BUSY alone of the flush bits and MAINT_REJECTED clear",
           status));
  maint_status_reject(32'(MAINT_FULL_FLUSH), "full flush while a flush runs");
  maint_status_reject(32'(MAINT_RANGE_CLEAN), "range clean while a flush runs");
  maint_status_reject(32'(MAINT_SETWAY_CLEAN_INVALIDATE), "set/way clean-invalidate while a flush runs");
  maint_status_expect(32'h0000_00A6, 32'h0000_0082, "after the rejections during the flush");
  wait_status(STATUS_FLUSH_DONE, 5000, "second full flush");
  maint_status_expect(32'h0000_00A6, 32'h0000_0084, "at the end of the second flush");

  $display("maintenance status: %0d rejections, %0d while a command ran, %0d while a flush ran, %0d status reads",
           maint_status_count.rejections, maint_status_count.busy_rejections,
           maint_status_count.flush_rejections, maint_status_count.status_reads);
  tb_check(maint_status_count.busy_rejections == 5,
           $sformatf("window not reached: %0d of 5 rejections met a running command",
                     maint_status_count.busy_rejections));
  tb_check(maint_status_count.flush_rejections == 3,
           $sformatf("window not reached: %0d of 3 rejections met a running flush",
                     maint_status_count.flush_rejections));
endtask

`NB_TOP_TEST(top_maint_status)
