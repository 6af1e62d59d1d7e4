// One ReadShared miss, a store, its dirty eviction into the LLC, and a
// re-read by another core that hits there.

task automatic top_smoke();
  nb_addr_t line_address;
  logic [63:0] initial_value;
  logic [63:0] stored;
  longint start;
  exchange_t exchange;
  int wb_first;

  wait_init();
  line_address = llc_line(5, 1);
  initial_value = memory_word(line_address);
  stored = store_value(0, 1, line_address);

  // Miss
  start = cycle;
  load_expect(0, line_address, initial_value, "ReadShared miss");
  exchange = last_exchange(0, line_address, start);
  tb_check(exchange.req >= 0 && exchange.msg.op == NB_REQ_READ_SHARED, "no ReadShared sent");
  tb_check(exchange.dat >= 0, "no DAT for the ReadShared");
  tb_check(dat_log[exchange.dat].msg.state == NB_MESI_E && !dat_log[exchange.dat].msg.c4,
           "miss with no other holder not granted E without c4");
  tb_check(
      !dat_log[exchange.dat].msg.last && dat_log[exchange.dat+1].msg.last &&
           dat_log[exchange.dat+1].msg.txn == exchange.msg.txn,
      "DAT not two flits, beat 0 first");
  tb_check(count_mem(1'b0, line_of(line_address), start) == 1, "miss did not read memory once");
  tb_check(find_ack(0, dat_log[exchange.dat].msg.trk, longint'(dat_log[exchange.dat].cycle)) >= 0,
           "no CompAck after the read data");

  // Store, then a dirty eviction that allocates
  l2_store(0, line_address, stored);
  start = cycle;
  l2_evict(0, line_address);
  wait_quiet();
  wb_first = find_wb(0, line_of(line_address), start);
  tb_check(wb_first >= 0, "no WB message for the eviction");
  tb_check(wb_log[wb_first].msg.op == NB_WB_WRITE_BACK && wb_log[wb_first].msg.dirty,
           "eviction of an M line was not a dirty WriteBack");
  tb_check(!wb_log[wb_first].msg.last && wb_log[wb_first+1].msg.last, "WriteBack not two flits");
  tb_check(find_rsp(0, wb_log[wb_first].msg.txn, start) >= 0, "no WbAck");
  tb_check(count_mem(1'b1, line_of(line_address), start) == 0,
           "live dirty WriteBack went to memory instead of allocating");

  // Re-read from another core hits the dirty LLC copy
  start = cycle;
  load_expect(1, line_address, stored, "re-read after eviction");
  exchange = last_exchange(1, line_address, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4, "re-read did not hit in the LLC");
  tb_check(dat_log[exchange.dat].msg.state == NB_MESI_M, "hit on a dirty LLC line not granted M");
  tb_check(count_mem(1'b0, line_of(line_address), start) == 0, "re-read went to memory");
  wait_quiet();
endtask

`NB_TOP_TEST(top_smoke)
