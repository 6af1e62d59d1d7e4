// Unloaded LLC hit latency, from the REQ transfer to the first DAT beat, in
// each bank.

task automatic top_hit_latency();
  int worst;

  wait_init();
  l2_set_backpressure(0, 0, 0);
  worst = 0;
  for (int bank = 0; bank < NB_BANKS; bank++) begin
    nb_addr_t line_address;
    logic [63:0] stored;
    longint start;
    exchange_t exchange;
    int latency;

    // Put the line in the LLC through a dirty eviction, then let all settle
    line_address = llc_line(16 + bank, 3);
    stored = store_value(2, 1, line_address);
    l2_store(2, line_address, stored);
    l2_evict(2, line_address);
    wait_quiet();

    start = cycle;
    load_expect(3, line_address, stored, "hit");
    exchange = last_exchange(3, line_address, start);
    tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4, $sformatf(
             "bank %0d: read did not hit in the LLC", bank));
    latency = int'(dat_log[exchange.dat].first_valid) - int'(req_log[exchange.req].cycle);
    $display("bank %0d hit latency %0d cycles", bank, latency);
    if (latency > worst) worst = latency;
    wait_quiet();
  end
  $display("hit latency %0d cycles", worst);
  if (worst > 12) tb_fail($sformatf("hit latency %0d cycles, limit 12", worst));
endtask

`NB_TOP_TEST(top_hit_latency)
