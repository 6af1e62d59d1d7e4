// Dead hints: a dead EvictNotice for a line the LLC still holds sets its RRPV
// to 3, and one for a line already victimized changes nothing but the SF.

task automatic top_policy_dead_hint();
  int set;
  nb_addr_t victimized;
  nb_addr_t kept;
  nb_addr_t filler;
  nb_addr_t pair[2];
  logic [63:0] value;
  logic poison;
  logic [31:0] hints_before;
  logic [31:0] hints_after;
  logic [31:0] bypasses_before;
  logic [31:0] bypasses_after;
  int way;
  int wb_index;
  int mark;
  int allocations;
  llc_row_t row;
  nb_llc_entry_t entry;
  longint start;

  wait_init();
  set = policy_plain_sets[0];
  victimized = llc_line(set, 1, 5);
  kept = llc_line(set, 2, 5);
  tb_check(!policy_is_sample(victimized), "dead hint test must run in an ordinary set");
  policy_reference_on();

  // Cores 0 and 1 share both lines in S. Core 0's clean live eviction puts
  // each into the LLC as C1, while core 1 keeps its S copy as C1.
  pair[0] = victimized;
  pair[1] = kept;
  foreach (pair[i]) begin
    nb_addr_t line_address;
    line_address = pair[i];
    l2_load(0, line_address, value, poison);
    policy_settle();
    l2_load(1, line_address, value, poison);
    policy_settle();
    l2_evict(0, line_address);
    policy_settle();
    tb_check(llc_way_of(line_address) >= 0, $sformatf("%h not allocated by a clean live WriteBack",
                                                     line_address));
  end
  policy_compare_sets('{set});

  // Core 2 fills the set through clean live WriteBacks until the first line
  // is victimized
  allocations = 0;
  while (llc_way_of(victimized) >= 0) begin
    filler = llc_line(set, 16 + allocations, 5);
    l2_load(2, filler, value, poison);
    policy_settle();
    l2_evict(2, filler);
    policy_settle();
    policy_compare_sets('{set});
    allocations++;
    if (allocations > 40) tb_fail("the line was never victimized");
  end
  tb_check(llc_way_of(kept) >= 0, "the second line left the LLC before the first");

  // Core 1 now takes class C1 as dead, for its own eviction messages only
  u_l2.l2_set_verdict(NB_VERDICT_W'(1) << (4 * 1 + int'(NB_CLASS_C1)));
  reg_read(NB_CLASS_STATS + 12'h10 + 12'hC, hints_before);
  reg_read(NB_CLASS_STATS + 12'h10 + 12'h8, bypasses_before);
  mark = mem_aw_log.size();

  // Dead hint for the line already victimized
  start = cycle;
  row = llc_row_read(set % NB_BANKS, set / NB_BANKS);
  l2_evict(1, victimized);
  policy_settle();
  wb_index = find_wb(1, line_of(victimized), start);
  tb_check(wb_index >= 0, "no eviction message for the victimized line");
  tb_check(wb_log[wb_index].msg.op == NB_WB_EVICT_NOTICE && wb_log[wb_index].msg.dead,
           "core 1 did not send a dead EvictNotice for its clean C1 line");
  tb_check(llc_way_of(victimized) < 0, "a dead hint for a victimized line allocated it");
  tb_check(llc_row_read(set % NB_BANKS, set / NB_BANKS) == row,
           "a dead hint for a victimized line changed the LLC row");
  tb_check(sf_way_of(victimized) < 0, "the SF entry of the last holder was not freed");
  policy_compare_sets('{set});

  // Dead hint for a line the LLC holds: RRPV 3, nothing else
  start = cycle;
  way = llc_way_of(kept);
  l2_evict(1, kept);
  policy_settle();
  wb_index = find_wb(1, line_of(kept), start);
  tb_check(wb_index >= 0 && wb_log[wb_index].msg.op == NB_WB_EVICT_NOTICE &&
           wb_log[wb_index].msg.dead, "no dead EvictNotice for the held line");
  tb_check(llc_way_of(kept) == way, "a dead hint moved or dropped the held line");
  row = llc_row_read(set % NB_BANKS, set / NB_BANKS);
  entry = nb_llc_entry_t'(row[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
  tb_check(entry.rrpv == 2'd3, $sformatf("dead hint left RRPV %0d", entry.rrpv));
  tb_check(entry.cls == NB_CLASS_C1 && !entry.dirty, "dead hint changed class or dirty");
  policy_compare_sets('{set});

  tb_check(mem_aw_log.size() == mark, "a dead hint wrote memory");
  reg_read(NB_CLASS_STATS + 12'h10 + 12'hC, hints_after);
  reg_read(NB_CLASS_STATS + 12'h10 + 12'h8, bypasses_after);
  tb_check(hints_after == hints_before + 2,
           $sformatf("NB_CLASS_DEAD_HINTS(1) went from %0d to %0d, expected two more", hints_before,
                     hints_after));
  tb_check(bypasses_after == bypasses_before, "an EvictNotice counted as a bypass");
  policy_check_all_registers("after the dead hints");
  u_l2.u_ref.ref_compare_all();
endtask

`NB_TOP_TEST(top_policy_dead_hint)
