// Each flow of the interface once: ReadShared with no holder, with an
// owner and with sharers, ReadUnique, Upgrade from a sharer and from a core
// invalidated in a race, dirty and clean WriteBack, EvictNotice and a stale
// WriteBack, then final reads and a memory comparison by the scoreboard.

// The DAT or RSP answer of a core's last request to a line, checked against
// the flow tables
task automatic expect_answer(input int core, input nb_addr_t address, input longint after,
                             input nb_req_op_e op, input bit by_data, input nb_mesi_e state,
                             input string what, output exchange_t exchange);
  exchange = last_exchange(core, address, after);
  if (exchange.req < 0) tb_fail($sformatf("%s: core %0d sent no request", what, core));
  if (exchange.msg.op != op)
    tb_fail($sformatf("%s: core %0d sent op %0d, expected %0d", what, core, exchange.msg.op, op));
  if (by_data) begin
    if (exchange.dat < 0 || exchange.rsp >= 0)
      tb_fail($sformatf("%s: expected a DAT answer only", what));
    if (dat_log[exchange.dat].msg.state != state)
      tb_fail($sformatf(
              "%s: granted %0d, expected %0d", what, dat_log[exchange.dat].msg.state, state));
    if (find_ack(core, dat_log[exchange.dat].msg.trk, longint'(dat_log[exchange.dat].cycle)) < 0)
      tb_fail($sformatf("%s: no CompAck with trk %0d", what, dat_log[exchange.dat].msg.trk));
  end else begin
    if (exchange.rsp < 0 || exchange.dat >= 0)
      tb_fail($sformatf("%s: expected an RSP answer only", what));
    if (rsp_log[exchange.rsp].msg.op != NB_RSP_UPGRADE_GRANT)
      tb_fail($sformatf("%s: RSP op %0d is not UpgradeGrant", what, rsp_log[exchange.rsp].msg.op));
    if (find_ack(core, rsp_log[exchange.rsp].msg.trk, longint'(rsp_log[exchange.rsp].cycle)) < 0)
      tb_fail($sformatf("%s: no CompAck after UpgradeGrant", what));
  end
endtask

task automatic expect_wb(input int core, input nb_addr_t address, input longint after,
                         input nb_wb_op_e op, input bit dirty, input string what);
  int first;
  int ack;
  first = find_wb(core, line_of(address), after);
  if (first < 0) tb_fail($sformatf("%s: no WB message", what));
  if (wb_log[first].msg.op != op || (op == NB_WB_WRITE_BACK && wb_log[first].msg.dirty != dirty))
    tb_fail($sformatf("%s: WB op %0d dirty %0d", what, wb_log[first].msg.op, wb_log[first].msg.dirty
            ));
  if (op == NB_WB_WRITE_BACK) begin
    if (wb_log[first].msg.last || first + 1 >= wb_log.size() || !wb_log[first+1].msg.last)
      tb_fail($sformatf("%s: WriteBack not two flits with last on the second", what));
  end else if (!wb_log[first].msg.last) begin
    tb_fail($sformatf("%s: EvictNotice without last", what));
  end
  ack = find_rsp(core, wb_log[first].msg.txn, longint'(wb_log[first].cycle));
  if (ack < 0) tb_fail($sformatf("%s: no WbAck", what));
  if (rsp_log[ack].msg.op != NB_RSP_WB_ACK || rsp_log[ack].msg.trk != '0 || rsp_log[ack].msg.dirty)
    tb_fail($sformatf(
            "%s: WbAck with op %0d trk %0d dirty %0d",
            what,
            rsp_log[ack].msg.op,
            rsp_log[ack].msg.trk,
            rsp_log[ack].msg.dirty
            ));
endtask

task automatic top_flows();
  nb_addr_t shared_line;
  nb_addr_t upgrade_line;
  nb_addr_t race_line;
  nb_addr_t dirty_line;
  nb_addr_t clean_line;
  nb_addr_t stale_line;
  nb_addr_t lines[$];
  logic [63:0] expected[longint];
  logic [63:0] value;
  logic poison;
  longint start;
  longint mark;
  exchange_t exchange;
  nb_core_mask_t targets;

  wait_init();
  shared_line = llc_line(40, 1);
  upgrade_line = llc_line(41, 1);
  race_line = llc_line(42, 1);
  dirty_line = llc_line(43, 1);
  clean_line = llc_line(44, 1);
  stale_line = llc_line(45, 1);
  lines = '{shared_line, upgrade_line, race_line, dirty_line, clean_line, stale_line};
  foreach (lines[i]) begin
    for (int word = 0; word < 8; word++)
    expected[longint'(lines[i]+8*word)] = memory_word(lines[i] + nb_addr_t'(8 * word));
  end

  // ReadShared, no other holder, LLC miss
  start = cycle;
  load_expect(0, shared_line, expected[longint'(shared_line)], "ReadShared no holder");
  expect_answer(0, shared_line, start, NB_REQ_READ_SHARED, 1'b1, NB_MESI_E, "ReadShared no holder",
                exchange);
  tb_check(count_mem(1'b0, line_of(shared_line), start) == 1,
           "ReadShared miss did not read memory");

  // ReadShared with an exclusive owner: SnpShared to the owner only, its
  // clean data, S to the reader
  start = cycle;
  load_expect(1, shared_line, expected[longint'(shared_line)], "ReadShared with owner");
  expect_answer(1, shared_line, start, NB_REQ_READ_SHARED, 1'b1, NB_MESI_S, "ReadShared with owner",
                exchange);
  targets = snoop_targets(line_of(shared_line), start, cycle);
  tb_check(targets == 16'h0001, $sformatf("ReadShared with owner snooped %h", targets));
  foreach (snp_log[i])
    if (snp_log[i].cycle >= start && snp_log[i].msg.line == line_of(shared_line))
      tb_check(snp_log[i].msg.op == NB_SNP_SHARED, "owner snooped with SnpInvalidate");
  tb_check(count_mem(1'b0, line_of(shared_line), start) == 0,
           "ReadShared read memory although the owner had data");

  // ReadShared with sharers: no snoop, S
  start = cycle;
  load_expect(2, shared_line, expected[longint'(shared_line)], "ReadShared with sharers");
  expect_answer(2, shared_line, start, NB_REQ_READ_SHARED, 1'b1, NB_MESI_S,
                "ReadShared with sharers", exchange);
  tb_check(snoop_targets(line_of(shared_line), start, cycle) == '0,
           "ReadShared with sharers sent a snoop");

  // ReadUnique: SnpInvalidate to every other holder, E after every answer
  start = cycle;
  expected[longint'(shared_line+8)] = store_value(3, 1, shared_line + 8);
  l2_store(3, shared_line + 8, expected[longint'(shared_line+8)]);
  expect_answer(3, shared_line, start, NB_REQ_READ_UNIQUE, 1'b1, NB_MESI_E, "ReadUnique", exchange);
  targets = snoop_targets(line_of(shared_line), start, cycle);
  tb_check(targets == 16'h0007, $sformatf("ReadUnique snooped %h, expected cores 0 to 2", targets));
  foreach (snprsp_log[i])
    if (snprsp_log[i].cycle >= start && snprsp_log[i].msg.trk == dat_log[exchange.dat].msg.trk)
      tb_check(snprsp_log[i].cycle < dat_log[exchange.dat].cycle,
               "ReadUnique data sent before every snoop answer");

  // Upgrade from a sharer: SnpInvalidate to the other sharer, UpgradeGrant
  l2_load(4, upgrade_line, value, poison);
  l2_load(5, upgrade_line, value, poison);
  start = cycle;
  expected[longint'(upgrade_line)] = store_value(4, 1, upgrade_line);
  l2_store(4, upgrade_line, expected[longint'(upgrade_line)]);
  expect_answer(4, upgrade_line, start, NB_REQ_UPGRADE, 1'b0, NB_MESI_I, "Upgrade from a sharer",
                exchange);
  tb_check(snoop_targets(line_of(upgrade_line), start, cycle) == 16'h0020,
           "Upgrade did not snoop exactly the other sharer");
  tb_check(rsp_log[exchange.rsp].msg.txn == exchange.msg.txn, "UpgradeGrant txn not echoed");
  tb_check(!rsp_log[exchange.rsp].msg.dirty, "UpgradeGrant dirty with no dirty LLC copy");

  // Upgrade from a core invalidated in a race: core 7's Upgrade takes effect
  // first and its snoop to core 6 is held until core 6 has sent its own
  // Upgrade, which then finds core 6 gone from presence.
  l2_load(6, race_line, value, poison);
  l2_load(7, race_line, value, poison);
  wait_quiet();
  start = cycle;
  hold_channel(CH_SNP, 1'b1);
  expected[longint'(race_line)]   = store_value(7, 1, race_line);
  expected[longint'(race_line+8)] = store_value(6, 1, race_line + 8);
  fork
    l2_store(7, race_line, expected[longint'(race_line)]);
    begin
      int waited;
      waited = 0;
      while (!(slice_l2_snp_valid && slice_l2_snp_msg.core == 4'd6 &&
               slice_l2_snp_msg.line == line_of(
          race_line
      ))) begin
        @(posedge clk);
        waited++;
        if (waited > 2000) tb_fail("Upgrade race: snoop to core 6 never appeared");
      end
      mark = cycle;
      fork
        l2_store(6, race_line + 8, expected[longint'(race_line+8)]);
      join_none
      while (find_req(6, line_of(race_line), mark) < 0) @(posedge clk);
      wait_cycles(10);
      hold_channel(CH_SNP, 1'b0);
      wait fork;
    end
  join
  expect_answer(7, race_line, start, NB_REQ_UPGRADE, 1'b0, NB_MESI_I, "Upgrade that wins",
                exchange);
  expect_answer(6, race_line, start, NB_REQ_UPGRADE, 1'b1, NB_MESI_M,
                "Upgrade from a core no longer in presence", exchange);
  tb_check(snoop_targets(line_of(race_line), longint'(req_log[exchange.req].cycle), cycle) [7],
           "late Upgrade did not snoop the new owner");

  // Dirty WriteBack, then a hit on the dirty LLC copy
  start = cycle;
  expected[longint'(dirty_line)] = store_value(9, 1, dirty_line);
  l2_store(9, dirty_line, expected[longint'(dirty_line)]);
  mark = cycle;
  l2_evict(9, dirty_line);
  wait_quiet();
  expect_wb(9, dirty_line, mark, NB_WB_WRITE_BACK, 1'b1, "dirty WriteBack");
  start = cycle;
  load_expect(10, dirty_line, expected[longint'(dirty_line)], "hit after dirty WriteBack");
  expect_answer(10, dirty_line, start, NB_REQ_READ_SHARED, 1'b1, NB_MESI_M,
                "ReadShared hit on a dirty line", exchange);
  tb_check(dat_log[exchange.dat].msg.c4, "hit without c4");

  // Clean WriteBack of a live line that is not C4, then a clean hit and an
  // EvictNotice of the C4 line
  load_expect(9, clean_line, expected[longint'(clean_line)], "clean line");
  mark = cycle;
  l2_evict(9, clean_line);
  wait_quiet();
  expect_wb(9, clean_line, mark, NB_WB_WRITE_BACK, 1'b0, "clean WriteBack");
  start = cycle;
  load_expect(10, clean_line, expected[longint'(clean_line)], "hit after clean WriteBack");
  expect_answer(10, clean_line, start, NB_REQ_READ_SHARED, 1'b1, NB_MESI_E,
                "ReadShared hit on a clean line", exchange);
  tb_check(dat_log[exchange.dat].msg.c4, "hit without c4");
  mark = cycle;
  l2_evict(10, clean_line);
  wait_quiet();
  expect_wb(10, clean_line, mark, NB_WB_EVICT_NOTICE, 1'b0, "EvictNotice of a C4 line");

  // Stale WriteBack: core 11's eviction is held in the interconnect while
  // core 12's ReadUnique snoops core 11, which answers from its eviction
  // buffer. The WriteBack then finds core 11 gone and is dropped.
  expected[longint'(stale_line)] = store_value(11, 1, stale_line);
  l2_store(11, stale_line, expected[longint'(stale_line)]);
  wait_quiet();
  hold_channel(CH_WB, 1'b1);
  mark = cycle;
  fork
    l2_evict(11, stale_line);
    begin
      while (!(cluster_wb_valid && l2_slice_wb_msg.core == 4'd11)) @(posedge clk);
      expected[longint'(stale_line+8)] = store_value(12, 1, stale_line + 8);
      start = cycle;
      l2_store(12, stale_line + 8, expected[longint'(stale_line+8)]);
      wait_cycles(10);
      hold_channel(CH_WB, 1'b0);
    end
  join
  wait_quiet();
  expect_answer(12, stale_line, start, NB_REQ_READ_UNIQUE, 1'b1, NB_MESI_M,
                "ReadUnique taking data from an eviction buffer", exchange);
  tb_check(snoop_targets(line_of(stale_line), start, cycle) == 16'h0800,
           "ReadUnique did not snoop the evicting core");
  expect_wb(11, stale_line, mark, NB_WB_WRITE_BACK, 1'b1, "stale WriteBack");
  tb_check(find_wb(11, line_of(stale_line), mark) > 0 && wb_log[find_wb(
           11, line_of(stale_line), mark)].cycle > dat_log[exchange.dat].cycle,
           "WriteBack was not accepted after the snoop it crossed");
  tb_check(count_mem(1'b1, line_of(stale_line), mark) == 0, "stale WriteBack reached memory");
  load_expect(13, stale_line, expected[longint'(stale_line)], "after stale WriteBack");
  load_expect(13, stale_line + 8, expected[longint'(stale_line+8)], "after stale WriteBack");

  // Every line read back, then flushed and compared in memory
  foreach (expected[key]) load_expect(14, nb_addr_t'(key), expected[key], "final read");
  l2_flush_all();
  wait_quiet();
  // Memory is compared with every dirty LLC copy laid over it, read through
  // the backdoor, because the full flush is not built yet
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_flows)
