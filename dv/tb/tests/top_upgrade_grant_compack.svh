// An UpgradeGrant carries its tracker ID, the CompAck echoes it, and the
// line stays blocked until that CompAck arrives: a read from another core
// held behind the grant gets no snoop and no data while the CompAck waits in
// the interconnect.

task automatic top_upgrade_grant_compack();
  nb_addr_t line_address;
  logic [63:0] value;
  logic [63:0] stored;
  logic poison;
  longint start;
  longint released;
  exchange_t exchange;
  int reader_request;

  wait_init();
  line_address = llc_line(120, 1);
  l2_load(0, line_address, value, poison);
  l2_load(1, line_address, value, poison);
  wait_quiet();

  hold_channel(CH_ACK, 1'b1);
  start  = cycle;
  stored = store_value(0, 1, line_address);
  l2_store(0, line_address, stored);
  exchange = last_exchange(0, line_address, start);
  tb_check(exchange.req >= 0 && exchange.msg.op == NB_REQ_UPGRADE, "store from S sent no Upgrade");
  tb_check(exchange.rsp >= 0 && rsp_log[exchange.rsp].msg.op == NB_RSP_UPGRADE_GRANT,
           "Upgrade not answered with UpgradeGrant");
  tb_check(rsp_log[exchange.rsp].msg.txn == exchange.msg.txn, "UpgradeGrant txn not echoed");
  tb_check(snoop_targets(line_of(line_address), start, cycle) == 16'h0002,
           "Upgrade did not invalidate exactly the other sharer");

  // Core 2 reads while core 0's CompAck is held back
  fork
    load_expect(2, line_address, stored, "read after the upgrade");
    begin
      wait_cycles(300);
      reader_request = find_req(2, line_of(line_address), start);
      tb_check(reader_request >= 0, "core 2 sent no ReadShared");
      tb_check(count_snoops(0, line_of(line_address), start, cycle + 1) == 0,
               "line served before the UpgradeGrant's CompAck arrived");
      tb_check(find_dat(2, req_log[reader_request].msg.txn, start) < 0,
               "reader answered before the UpgradeGrant's CompAck arrived");
      released = cycle;
      hold_channel(CH_ACK, 1'b0);
    end
  join
  tb_check(find_ack(0, rsp_log[exchange.rsp].msg.trk, start) >= 0,
           "no CompAck with the UpgradeGrant's trk");
  tb_check(count_snoops(0, line_of(line_address), released, cycle) == 1,
           "the reader did not snoop the new owner after the CompAck");
  exchange = last_exchange(2, line_address, start);
  tb_check(dat_log[exchange.dat].msg.state == NB_MESI_S, "reader of an owned line not granted S");
  wait_quiet();
endtask

`NB_TOP_TEST(top_upgrade_grant_compack)
