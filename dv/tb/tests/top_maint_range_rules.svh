// Range clean and clean-invalidate per line state, a range whose end is below
// its start, the drain of a command with no line operation, and a set/way
// clean-invalidate of a way that an L2 also holds

`include "feature_helpers.svh"

localparam int RangeRulesRegion = 33;
localparam int RangeRulesDrainLines = 4;

typedef struct {
  int snoops_checked;
  int writes_checked;
  int drain_queued;
} range_rules_count_t;

range_rules_count_t range_rules_count;

// Snoops of a line from a cycle on, by core and kind
function automatic void range_rules_snoops(input nb_addr_t address, input longint since,
                                           output nb_core_mask_t shared,
                                           output nb_core_mask_t invalidate, output int total);
  shared = '0;
  invalidate = '0;
  total = 0;
  foreach (snp_log[i]) begin
    if (longint'(snp_log[i].cycle) < since || snp_log[i].msg.line != line_of(address)) continue;
    total++;
    if (snp_log[i].msg.op == NB_SNP_SHARED) shared[snp_log[i].msg.core] = 1'b1;
    else invalidate[snp_log[i].msg.core] = 1'b1;
  end
endfunction

task automatic range_rules_expect_snoops(input nb_addr_t address, input longint since,
                                         input nb_core_mask_t shared,
                                         input nb_core_mask_t invalidate, input string what);
  nb_core_mask_t seen_shared;
  nb_core_mask_t seen_invalidate;
  int total;
  range_rules_snoops(address, since, seen_shared, seen_invalidate, total);
  tb_check(seen_shared == shared && seen_invalidate == invalidate &&
           total == $countones(shared) + $countones(invalidate), $sformatf(
           "%s: %0d snoops, SnpShared to %h and SnpInvalidate to %h, expected SnpShared to %h and SnpInvalidate to %h",
           what, total, seen_shared, seen_invalidate, shared, invalidate));
  range_rules_count.snoops_checked += total;
endtask

task automatic range_rules_expect_writes(input nb_addr_t address, input longint since,
                                         input int expected, input string what);
  int writes;
  writes = count_mem(1'b1, line_of(address), since);
  tb_check(writes == expected, $sformatf("%s: %0d memory writes of %h, expected %0d", what, writes,
                                         address, expected));
  range_rules_count.writes_checked += writes;
endtask

task automatic range_rules_expect_holder(input int core, input nb_addr_t address,
                                         input nb_mesi_e expected, input string what);
  nb_mesi_e state;
  bit holds;
  holds = u_l2.l2_holds(core, address, state);
  if (expected == NB_MESI_I)
    tb_check(!holds || state == NB_MESI_I, $sformatf("%s: core %0d still holds %h in state %0d",
                                                     what, core, address, state));
  else
    tb_check(holds && state == expected, $sformatf(
             "%s: core %0d holds %h %s state %0d, expected %0d", what, core, address,
             holds ? "in" : "not at all,", state, expected));
endtask

// Clean and clean-invalidate of four lines, one per state of the table
task automatic range_rules_states();
  nb_addr_t lines[4];
  logic [63:0] values[4];
  logic [63:0] value;
  logic poison;
  nb_llc_entry_t entry;
  nb_sf_entry_t sf_entry;
  nb_mesi_e state;
  longint since;
  int way;

  for (int k = 0; k < 4; k++) lines[k] = llc_line(80 + k, 3, RangeRulesRegion);

  // Line 0: a clean LLC copy and core 1 in M. Line 1: dirty in the LLC, no
  // holder. Line 2: cores 5 and 6 in S. Line 3: core 7 in E.
  l2_load(1, lines[0], value, poison);
  evict_wait(1, lines[0]);
  l2_load(1, lines[0], value, poison);
  values[0] = store_value(1, 1, lines[0]);
  l2_store(1, lines[0], values[0]);
  values[1] = store_value(2, 1, lines[1]);
  l2_store(2, lines[1], values[1]);
  evict_wait(2, lines[1]);
  values[2] = memory_word(lines[2]);
  load_expect(5, lines[2], values[2], "first sharer");
  load_expect(6, lines[2], values[2], "second sharer");
  values[3] = memory_word(lines[3]);
  load_expect(7, lines[3], values[3], "exclusive reader");
  wait_quiet();
  tb_check(llc_way_of(lines[0]) >= 0 && u_l2.l2_holds(1, lines[0], state) && state == NB_MESI_M,
           "setup: line 0 is not in the LLC with core 1 in M");
  tb_check(llc_entry_of(lines[1], entry, way) && entry.dirty, "setup: line 1 is not dirty in the LLC");
  range_rules_expect_holder(7, lines[3], NB_MESI_E, "setup");

  // Range clean
  since = cycle;
  maint_range_wait(MAINT_RANGE_CLEAN, lines[0], lines[3], 5000, "range clean of four states");
  tb_check(u_mem.mem_writes_outstanding() == 0, "range clean: MAINT_DONE before every B");

  range_rules_expect_snoops(lines[0], since, 16'h0002, '0, "clean, owner in M over an LLC copy");
  range_rules_expect_writes(lines[0], since, 1, "clean, owner in M over an LLC copy");
  tb_check(memory_word(lines[0]) == values[0], "clean, owner in M: memory lacks the owner's data");
  tb_check(llc_way_of(lines[0]) < 0, "clean, owner in M: the LLC copy was not invalidated");
  range_rules_expect_holder(1, lines[0], NB_MESI_S, "clean, owner in M");
  tb_check(sf_entry_of(lines[0], sf_entry) && sf_entry.presence[1] && !sf_entry.excl, $sformatf(
           "clean, owner in M: SF entry %h, expected core 1 present without X", sf_entry));

  range_rules_expect_snoops(lines[1], since, '0, '0, "clean, dirty LLC copy");
  range_rules_expect_writes(lines[1], since, 1, "clean, dirty LLC copy");
  tb_check(memory_word(lines[1]) == values[1], "clean, dirty LLC copy: memory lacks the data");
  tb_check(llc_entry_of(lines[1], entry, way) && !entry.dirty,
           "clean, dirty LLC copy: the copy is gone or still dirty");

  range_rules_expect_snoops(lines[2], since, '0, '0, "clean, two sharers");
  range_rules_expect_writes(lines[2], since, 0, "clean, two sharers");
  range_rules_expect_holder(5, lines[2], NB_MESI_S, "clean, two sharers");
  range_rules_expect_holder(6, lines[2], NB_MESI_S, "clean, two sharers");

  range_rules_expect_snoops(lines[3], since, 16'h0080, '0, "clean, owner in E");
  range_rules_expect_writes(lines[3], since, 0, "clean, owner in E");
  range_rules_expect_holder(7, lines[3], NB_MESI_S, "clean, owner in E");
  tb_check(sf_entry_of(lines[3], sf_entry) && sf_entry.presence[7] && !sf_entry.excl, $sformatf(
           "clean, owner in E: SF entry %h, expected core 7 present without X", sf_entry));

  // Range clean-invalidate of the same lines, none of them dirty now
  since = cycle;
  maint_range_wait(MAINT_RANGE_CLEAN_INVALIDATE, lines[0], lines[3], 5000,
                   "range clean-invalidate of four states");
  range_rules_expect_snoops(lines[0], since, '0, 16'h0002, "clean-invalidate, core 1 in S");
  range_rules_expect_snoops(lines[1], since, '0, '0, "clean-invalidate, clean LLC copy");
  range_rules_expect_snoops(lines[2], since, '0, 16'h0060, "clean-invalidate, two sharers");
  range_rules_expect_snoops(lines[3], since, '0, 16'h0080, "clean-invalidate, core 7 in S");
  for (int k = 0; k < 4; k++) begin
    range_rules_expect_writes(lines[k], since, 0, $sformatf("clean-invalidate of clean line %0d", k));
    tb_check(llc_way_of(lines[k]) < 0 && sf_way_of(lines[k]) < 0, $sformatf(
             "clean-invalidate: line %0d still in the LLC or SF", k));
    tb_check(memory_word(lines[k]) == values[k], $sformatf(
             "clean-invalidate: memory holds %h for line %0d, expected %h", memory_word(lines[k]), k,
             values[k]));
  end
  range_rules_expect_holder(1, lines[0], NB_MESI_I, "clean-invalidate");
  range_rules_expect_holder(5, lines[2], NB_MESI_I, "clean-invalidate");
  range_rules_expect_holder(6, lines[2], NB_MESI_I, "clean-invalidate");
  range_rules_expect_holder(7, lines[3], NB_MESI_I, "clean-invalidate");
endtask

// Dirty WriteBacks of partition 9, which may not allocate, go to memory.
// Each has its WbAck when this returns, and with WRITE_CAP at 1 and every B
// 400 cycles after its AW their writes still queue at the memory port.
task automatic range_rules_queue_bypass(input int tag, output bit in_bypass[nb_line_addr_t],
                                        output nb_addr_t bypass[RangeRulesDrainLines],
                                        output logic [63:0] values[RangeRulesDrainLines],
                                        output longint setup);
  in_bypass.delete();
  for (int k = 0; k < RangeRulesDrainLines; k++) begin
    bypass[k] = llc_line(100 + k, tag, RangeRulesRegion);
    values[k] = store_value(12, tag, bypass[k]);
    in_bypass[line_of(bypass[k])] = 1'b1;
    l2_store(12, bypass[k], values[k]);
  end
  wait_quiet();
  reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_MAINT_DONE);
  setup = cycle;
  for (int k = 0; k < RangeRulesDrainLines; k++) begin
    fork
      automatic int index = k;
      evict_wait(12, bypass[index]);
    join_none
  end
  wait fork;
endtask

// The command just accepted must raise MAINT_DONE only after the B of every
// bypassed write
task automatic range_rules_drain_check(input string what, input longint setup,
                                       input longint accepted, input bit in_bypass[nb_line_addr_t],
                                       input nb_addr_t bypass[RangeRulesDrainLines],
                                       input logic [63:0] values[RangeRulesDrainLines]);
  logic [31:0] status;
  longint done_cycle;
  longint unused_first;
  int issued;
  int answered;
  int queued;

  range_write_census(in_bypass, setup, accepted, issued, answered, unused_first);
  queued = RangeRulesDrainLines - answered;
  range_rules_count.drain_queued += queued;
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_REJECTED] &&
           (status[STATUS_MAINT_BUSY] ^ status[STATUS_MAINT_DONE]), $sformatf(
           "%s: NB_STATUS %h after the command", what, status));
  while (!slice_irq) begin
    @(posedge clk);
    if (cycle - accepted > 20000) tb_fail($sformatf("%s: no MAINT_DONE interrupt", what));
  end
  done_cycle = cycle;
  range_write_census(in_bypass, setup, done_cycle, issued, answered, unused_first);
  $display("%s: %0d bypassed writes without B at the command, %0d of %0d answered at MAINT_DONE after %0d cycles",
           what, queued, answered, RangeRulesDrainLines, done_cycle - accepted);
  tb_check(queued > 0, $sformatf(
           "window not reached: %s met no bypassed write waiting for its B", what));
  tb_check(answered == RangeRulesDrainLines, $sformatf(
           "%s: MAINT_DONE with %0d of %0d earlier WriteBack writes answered by B", what, answered,
           RangeRulesDrainLines));
  foreach (bypass[k])
  tb_check(memory_word(bypass[k]) == values[k], $sformatf(
           "%s: memory lacks the bypassed line %h at MAINT_DONE", what, bypass[k]));
endtask

// A range whose end is below its start touches no line, and a set/way
// command on an invalid way touches nothing. The done bit of each still
// waits for the writes that earlier answered WriteBacks left queued.
task automatic range_rules_reversed();
  localparam logic [NB_APB_ADDR_W-1:0] MemCaps = 12'h300;
  localparam int BypassPart = 9;
  nb_addr_t lines[4];
  logic [63:0] values[4];
  nb_addr_t bypass[RangeRulesDrainLines];
  logic [63:0] bypass_values[RangeRulesDrainLines];
  bit in_bypass[nb_line_addr_t];
  logic [63:0] value;
  logic poison;
  nb_llc_entry_t entry;
  longint setup;
  longint accepted;
  int way;

  // Lines 0 and 1 dirty in the LLC, line 2 in M at core 9, line 3 shared
  for (int k = 0; k < 4; k++) lines[k] = llc_line(90 + k, 3, RangeRulesRegion);
  for (int k = 0; k < 2; k++) begin
    values[k] = store_value(8, 1 + k, lines[k]);
    l2_store(8, lines[k], values[k]);
    evict_wait(8, lines[k]);
  end
  values[2] = store_value(9, 1, lines[2]);
  l2_store(9, lines[2], values[2]);
  values[3] = memory_word(lines[3]);
  load_expect(10, lines[3], values[3], "sharer of the reversed range");
  load_expect(11, lines[3], values[3], "second sharer of the reversed range");
  wait_quiet();
  tb_check(llc_entry_of(lines[0], entry, way) && entry.dirty && llc_entry_of(lines[1], entry, way) &&
           entry.dirty, "setup: lines 0 and 1 are not dirty in the LLC");

  // Partition 9 may not allocate, so core 12's dirty WriteBacks go to memory
  set_partition(BypassPart, 16'h0000, 16'hFFFF);
  wait_reclaim();
  u_l2.l2_set_partition(12, nb_part_t'(BypassPart));
  reg_write(MemCaps, 32'h0000_0130);
  u_mem.mem_set_write_latency(400, 400);
  reg_write(NB_IRQ_ENABLE, 32'(1) << IRQ_MAINT_DONE);

  // Start at line 3, end at line 0
  range_rules_queue_bypass(3, in_bypass, bypass, bypass_values, setup);
  reg_write(NB_MAINT_START_LO_REG, lines[3][31:0]);
  reg_write(NB_MAINT_START_HI_REG, {16'd0, lines[3][47:32]});
  reg_write(NB_MAINT_END_LO_REG, lines[0][31:0]);
  reg_write(NB_MAINT_END_HI_REG, {16'd0, lines[0][47:32]});
  reg_write(NB_MAINT_CMD, 32'(MAINT_RANGE_CLEAN_INVALIDATE));
  accepted = cycle;
  range_rules_drain_check("reversed range", setup, accepted, in_bypass, bypass, bypass_values);

  // No line operation
  for (int k = 0; k < 4; k++) begin
    range_rules_expect_snoops(lines[k], accepted, '0, '0, $sformatf("reversed range, line %0d", k));
    range_rules_expect_writes(lines[k], accepted, 0, $sformatf("reversed range, line %0d", k));
  end
  tb_check(llc_entry_of(lines[0], entry, way) && entry.dirty && llc_entry_of(lines[1], entry, way) &&
           entry.dirty, "reversed range: a dirty LLC line of the span was touched");
  range_rules_expect_holder(9, lines[2], NB_MESI_M, "reversed range");
  range_rules_expect_holder(10, lines[3], NB_MESI_S, "reversed range");
  range_rules_expect_holder(11, lines[3], NB_MESI_S, "reversed range");

  // Set/way clean-invalidate of an invalid way
  tb_check(!llc_entry_at(111, 5).valid, "setup: way 5 of set 111 is valid");
  range_rules_queue_bypass(4, in_bypass, bypass, bypass_values, setup);
  reg_write(NB_MAINT_SETWAY, (32'd5 << 16) | 32'd111);
  reg_write(NB_MAINT_CMD, 32'(MAINT_SETWAY_CLEAN_INVALIDATE));
  accepted = cycle;
  range_rules_drain_check("set/way of an invalid way", setup, accepted, in_bypass, bypass,
                          bypass_values);

  reg_write(MemCaps, 32'h0000_3030);
  u_mem.mem_set_write_latency(8, 8);
  reg_write(NB_IRQ_ENABLE, 32'd0);
  u_l2.l2_set_partition(12, nb_part_t'(0));
  set_partition(BypassPart, 16'hFFFF, 16'hFFFF);
  wait_quiet();
  l2_load(13, lines[0], value, poison);
  tb_check(value == values[0] && !poison, "reversed range: line 0 reads back wrong");
endtask

// A set/way clean-invalidate leaves the SF and the L2 that holds the line alone
task automatic range_rules_setway_holder();
  nb_addr_t target;
  logic [63:0] value;
  logic poison;
  nb_sf_entry_t sf_before;
  nb_sf_entry_t sf_after;
  longint since;
  int way;

  target = llc_line(110, 3, RangeRulesRegion);
  l2_load(14, target, value, poison);
  evict_wait(14, target);
  l2_load(14, target, value, poison);
  wait_quiet();
  way = llc_way_of(target);
  tb_check(way >= 0 && sf_entry_of(target, sf_before), "setup: the held line is not in the LLC and SF");

  since = cycle;
  reg_write(NB_MAINT_SETWAY, (32'(way) << 16) | 32'(llc_set_of(target)));
  maint_command(MAINT_SETWAY_CLEAN_INVALIDATE, "set/way clean-invalidate of a held line");
  range_rules_expect_snoops(target, since, '0, '0, "set/way clean-invalidate of a held line");
  range_rules_expect_writes(target, since, 0, "set/way clean-invalidate of a clean held line");
  tb_check(llc_way_of(target) < 0, "set/way clean-invalidate left the way valid");
  tb_check(sf_entry_of(target, sf_after) && sf_after == sf_before, $sformatf(
           "set/way clean-invalidate changed the SF entry from %h to %h", sf_before, sf_after));
  range_rules_expect_holder(14, target, NB_MESI_E, "set/way clean-invalidate of a held line");
endtask

task automatic top_maint_range_rules();
  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  range_rules_count = '{default: 0};

  range_rules_states();
  range_rules_reversed();
  range_rules_setway_holder();

  $display("range rules: %0d snoops and %0d memory writes checked, %0d bypassed writes queued at the commands without line operations",
           range_rules_count.snoops_checked, range_rules_count.writes_checked,
           range_rules_count.drain_queued);
  tb_check(range_rules_count.snoops_checked == 6, $sformatf(
           "%0d snoops seen, expected two SnpShared and four SnpInvalidate",
           range_rules_count.snoops_checked));
endtask

`NB_TOP_TEST(top_maint_range_rules)
