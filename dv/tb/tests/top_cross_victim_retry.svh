// Every line of an SF set has a live ReadUnique waiting for a slow owner and
// a read queued behind it. A read that needs a way of the set must retry
// until a tracker retires, and then take a way whose line has only a woken
// waiter, while a live WriteBack needs a victim in the same LLC set. Both
// must finish within the watchdog.

task automatic top_cross_victim_retry();
  nb_addr_t held[$];
  nb_addr_t line_b;
  nb_addr_t line_d;
  logic [63:0] value;
  logic poison;
  longint start;
  int set;
  int region;

  wait_init();
  set = 110;
  region = 18;
  tb_check(!sample_set(llc_line(set, 0, region)), "test set must not be a sample set");
  u_mem.mem_set_read_latency(6, 10);
  for (int index = 0; index < NB_SF_WAYS; index++) held.push_back(sf_line(set, index + 1, region));
  line_b = sf_line(set, 40, region);
  line_d = llc_line(set, 41, region);

  // The twelve lines and four of the other SF set fill the LLC set
  foreach (held[index]) begin
    l2_load(15, held[index], value, poison);
    evict_wait(15, held[index]);
  end
  for (int tag = 0; tag < NB_LLC_WAYS - NB_SF_WAYS; tag++) begin
    l2_load(15, llc_line(set, 2 * tag + 1, region), value, poison);
    evict_wait(15, llc_line(set, 2 * tag + 1, region));
  end
  l2_load(15, line_d, value, poison);

  // Owners in M, slow to answer
  foreach (held[index]) l2_store(1 + index % 6, held[index], store_value(1 + index % 6, 1, held[index]));
  wait_quiet();
  tb_check(llc_way_of(line_d) < 0, "D must not be in the LLC yet");
  for (int core = 1; core <= 6; core++) l2_set_snoop_delay(core, 300, 400);

  // A live ReadUnique on every line, and a read behind each
  foreach (held[index]) begin
    fork
      automatic int line_index = index;
      l2_store(7 + line_index % 6, held[line_index],
               store_value(7 + line_index % 6, 1, held[line_index]));
    join_none
  end
  wait_cycles(40);
  foreach (held[index]) begin
    fork
      automatic int line_index = index;
      begin
        logic [63:0] read_value;
        logic read_poison;
        l2_load(13 + line_index % 2, held[line_index], read_value, read_poison);
      end
    join_none
  end
  wait_cycles(40);

  // The read that needs an SF way and the WriteBack that needs an LLC way
  start = cycle;
  fork
    l2_load(0, line_b, value, poison);
    l2_evict(15, line_d);
  join
  wait fork;
  wait_quiet();
  for (int core = 1; core <= 6; core++) l2_set_snoop_delay(core, 0, 0);

  coh_print_counts("top_cross_victim_retry");
  $display("retries of the read of B: %0d, insertions ahead of a waiter: %0d",
           coh_count_line(EV_RETRY, line_of(line_b), start), coh_total(EV_INSERT_AHEAD));
  tb_check(coh_count_line(EV_RETRY, line_of(line_b), start) > 0,
           "window not reached: the read of B never found every SF way busy");
  tb_check(coh_find(EV_BACK_INVAL, line_of(line_b), start) < 0,
           "B itself was back-invalidated");
  tb_check(llc_way_of(line_d) >= 0, "the live WriteBack of D did not allocate");
  tb_check(wbb_ack_cycle(15, line_d, start) >= 0, "the WriteBack of D got no WbAck");
  l2_flush_all();
  wait_quiet();
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_cross_victim_retry)
