// UpgradeGrant from a sharer whose LLC copy is dirty, alone and with another
// sharer. The grant must carry dirty (the L2 takes M) and leave the LLC copy
// clean.
//
// Port traffic never leaves a dirty LLC copy beside a sharer. Every flow that
// makes the copy dirty (WriteBack, back-invalidation data, atomic, I/O write)
// leaves the line with no holder, the first reader then gets E or M and the
// copy turns clean, and a line with an owner has a clean copy, so sharers,
// which only come from an owner, never meet a dirty one. The test therefore
// builds the sharers and a clean copy through the ports and then sets the
// copy's dirty bit through the array backdoor, with the check bits of the
// entry code updated to match. The copy's data equals memory, so the state
// breaks no invariant.

`include "feature_helpers.svh"

// Column of data bit index in a Hsiao code with seven check bits: the
// odd-weight values of three or more bits, by weight and then by value
function automatic logic [6:0] entry_code_column(input int index);
  int position;
  position = 0;
  for (int weight = 3; weight <= 7; weight += 2) begin
    for (int value = 0; value < 128; value++) begin
      if ($countones(value) != weight) continue;
      if (position == index) return 7'(value);
      position++;
    end
  end
  tb_fail($sformatf("no code column for entry bit %0d", index));
  return '0;
endfunction

// Sets the dirty bit of a line's LLC entry and its check bits
function automatic void llc_mark_dirty(input nb_addr_t address);
  llc_row_t row;
  nb_llc_entry_t entry;
  int way;
  int bank;
  int row_index;
  int dirty_bit;
  way = llc_way_of(address);
  if (way < 0) begin
    tb_fail($sformatf("line %h not in the LLC", address));
    return;
  end
  bank = int'(address[7:6]);
  row_index = llc_set_of(address) >> 2;
  row = llc_row_read(bank, row_index);
  entry = nb_llc_entry_t'(row[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
  if (entry.dirty) tb_fail($sformatf("line %h is already dirty in the LLC", address));
  dirty_bit = NB_LLC_ENTRY_W - 2;
  row[way*LLC_WAY_BITS+dirty_bit] = 1'b1;
  row[way*LLC_WAY_BITS+NB_LLC_ENTRY_W+:NB_ENTRY_CHECK_W] ^= entry_code_column(dirty_bit);
  llc_row_write(bank, row_index, row);
endfunction

task automatic upgrade_dirty_case(input nb_addr_t address, input int sharers[$],
                                  input string what, inout int grants);
  nb_sf_entry_t sf_entry;
  nb_llc_entry_t entry;
  nb_mesi_e state;
  exchange_t exchange;
  logic [63:0] value;
  longint start;
  int way;
  int helper;
  int upgrader;
  nb_core_mask_t others;

  // The sharers and a helper read the line, then the helper's clean live
  // WriteBack puts a clean copy into the LLC
  helper = 15;
  upgrader = sharers[0];
  others = '0;
  foreach (sharers[i]) begin
    load_expect(sharers[i], address, memory_word(address), {what, ": sharer read"});
    if (i > 0) others[sharers[i]] = 1'b1;
  end
  load_expect(helper, address, memory_word(address), {what, ": helper read"});
  evict_wait(helper, address);
  wait_quiet();
  tb_check(sf_entry_of(address, sf_entry) && !sf_entry.excl &&
           sf_entry.presence == (others | (nb_core_mask_t'(1) << upgrader)), $sformatf(
           "%s: SF entry excl %0d presence %h before the Upgrade", what, sf_entry.excl,
           sf_entry.presence));
  tb_check(llc_entry_of(address, entry, way) && !entry.dirty, {what,
                                                               ": no clean LLC copy to mark"});
  llc_mark_dirty(address);
  tb_check(llc_entry_of(address, entry, way) && entry.dirty, {what, ": dirty mark not written"});

  // The store from S sends an Upgrade
  start = cycle;
  value = store_value(upgrader, 1, address);
  l2_store(upgrader, address, value);
  wait_quiet();
  exchange = last_exchange(upgrader, address, start);
  tb_check(exchange.req >= 0 && exchange.msg.op == NB_REQ_UPGRADE, {what,
                                                                   ": the store sent no Upgrade"});
  tb_check(exchange.rsp >= 0 && exchange.dat < 0 &&
           rsp_log[exchange.rsp].msg.op == NB_RSP_UPGRADE_GRANT, {
           what, ": the Upgrade was not answered with UpgradeGrant"});
  if (exchange.rsp >= 0 && rsp_log[exchange.rsp].msg.op == NB_RSP_UPGRADE_GRANT) begin
    tb_check(rsp_log[exchange.rsp].msg.dirty, {what, ": UpgradeGrant without dirty (E, not M)"});
    if (rsp_log[exchange.rsp].msg.dirty) grants++;
  end
  tb_check(u_l2.l2_holds(upgrader, address, state) && state == NB_MESI_M, {
           what, ": the upgrader does not hold M"});
  tb_check(snoop_targets(line_of(address), start, cycle + 1) == others, $sformatf(
           "%s: the Upgrade snooped %h, expected %h", what,
           snoop_targets(line_of(address), start, cycle + 1), others));
  tb_check(llc_entry_of(address, entry, way) && !entry.dirty, {
           what, ": the LLC copy is still dirty or gone after the UpgradeGrant"});
  tb_check(sf_entry_of(address, sf_entry) && sf_entry.excl &&
           sf_entry.presence == (nb_core_mask_t'(1) << upgrader), {
           what, ": SF entry after the UpgradeGrant is not the upgrader alone with X"});
  tb_check(count_mem(1'b1, line_of(address), start) == 0, {what, ": the Upgrade wrote memory"});

  // The line's value now lives only in the upgrader's M copy. Its dirty
  // WriteBack must reach the LLC, and the final flush memory.
  start = cycle;
  evict_wait(upgrader, address);
  wait_quiet();
  tb_check(llc_entry_of(address, entry, way) && entry.dirty, {
           what, ": the upgrader's WriteBack did not leave a dirty LLC copy"});
  load_expect(3, address, value, {what, ": read after the upgrader's eviction"});
endtask

task automatic top_upgrade_grant_dirty();
  logic [31:0] tag_ce_before;
  logic [31:0] tag_ce_after;
  int grants;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  reg_read(NB_ERR_TAG_CE_REG, tag_ce_before);
  grants = 0;

  upgrade_dirty_case(llc_line(70, 1, 24), '{1}, "sharer alone", grants);
  upgrade_dirty_case(llc_line(71, 1, 24), '{4, 5, 6}, "sharer with others", grants);

  // A wrong code column would have shown as a corrected tag error, which
  // also clears the mark before the Upgrade sees it
  reg_read(NB_ERR_TAG_CE_REG, tag_ce_after);
  tb_check(tag_ce_after == tag_ce_before, $sformatf(
           "NB_ERR_TAG_CE went from %0d to %0d: the dirty mark was taken as an error",
           tag_ce_before, tag_ce_after));
  $display("UpgradeGrant with dirty: %0d of 2", grants);
  tb_check(grants == 2, $sformatf("%0d of 2 UpgradeGrants reported the dirty LLC copy", grants));
endtask

`NB_TOP_TEST(top_upgrade_grant_dirty)
