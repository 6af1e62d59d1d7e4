// Two dead dirty WriteBacks of B queue for memory behind a held B response,
// so the second buffer still waits when the newest B lands in the LLC through
// a back-invalidation. A read of B then finds that buffer at the tail of B's
// chain, and must take the LLC copy, not the buffer's older data.

task automatic top_fwd_stale_wbb();
  nb_addr_t line_a;
  nb_addr_t line_b;
  nb_addr_t fillers[$];
  logic [63:0] first_value;
  logic [63:0] second_value;
  logic [63:0] third_value;
  logic [63:0] value;
  logic poison;
  longint start;
  longint last_read;
  longint first_write;
  int set;
  int region;
  int next_tag;
  int back_inval;
  int waited;

  wait_init();
  set = 90;
  region = 16;
  tb_check(!sample_set(llc_line(set, 0, region)), "test set must not be a sample set");
  u_mem.mem_set_read_latency(6, 10);
  line_a = sf_line(set, 1, region);
  line_b = sf_line(set, 2, region);
  first_value = store_value(0, 1, line_b);
  second_value = store_value(1, 1, line_b);
  third_value = store_value(1, 2, line_b);

  // A and fifteen lines of another SF set fill the LLC set, live
  l2_load(15, line_a, value, poison);
  evict_wait(15, line_a);
  for (int tag = 0; tag < NB_LLC_WAYS - 1; tag++) begin
    l2_load(15, llc_line(set, 2 * tag + 1, region), value, poison);
    evict_wait(15, llc_line(set, 2 * tag + 1, region));
  end
  tb_check(llc_way_of(line_a) >= 0, "A is not in the LLC");
  force_verdict(all_dead());

  // Step 1: core 0's dead dirty B drains to memory, W held, B response held
  l2_store(0, line_b, first_value);
  u_mem.mem_hold_w(1'b1);
  u_mem.mem_hold_b_line(line_of(line_b), 1'b1);
  start = cycle;
  evict_wait(0, line_b);
  wait_event(EV_MEM_WRITE, line_b, start, 500, "memory write of core 0's WriteBack");

  // Step 2: core 1 reads B from that buffer, writes it and writes it back
  fork
    load_expect(1, line_b, first_value, "read forwarded from the first buffer");
    begin
      wait_cycles(400);
      u_mem.mem_hold_w(1'b0);
    end
  join_any
  tb_check(u_mem.hold_w, "the first read of B waited for the draining buffer");
  l2_store(1, line_b, second_value);
  l2_evict(1, line_b);
  wait_event(EV_LINK, line_b, start, 500, "second WriteBack linked behind the first buffer");
  u_mem.mem_hold_w(1'b0);
  waited = 0;
  while (wbb_ack_cycle(1, line_b, start) < 0 || count_mem(1'b1, line_of(line_b), start) < 1 ||
         waited < 100) begin
    @(posedge clk);
    waited++;
    if (waited > 2000) tb_fail("the second WriteBack of B never took effect");
  end
  tb_check(count_mem(1'b1, line_of(line_b), start) == 1,
           "the second write of B left while the first one's B response was held");
  first_write = start;

  // Step 3: core 1 reads B again from the second buffer and writes it
  load_expect(1, line_b, second_value, "read forwarded from the second buffer");
  tb_check(coh_count_line(EV_FWD_USED, line_of(line_b), start) >= 2,
           "the reads of B did not both forward");
  l2_store(1, line_b, third_value);

  // Step 4: core 1's read of A takes B's SF way. Core 1 answers late, with
  // the newest B, dirty.
  next_tag = 10;
  sf_make_victim(line_b, region + 1, 16'h8003, next_tag, fillers);
  l2_set_snoop_delay(1, 150, 150);
  start = cycle;
  l2_load(1, line_a, value, poison);
  wait_cycles(20);
  if (coh_find(EV_BACK_INVAL, line_of(line_b), start) < 0) begin
    sf_dump(line_b);
    tb_fail({"window not reached: the read of A did not take B's SF way. The read that ",
             "forwarded from the second buffer stays live, owning that way, until the buffer retires"});
  end
  back_inval = coh_find(EV_BACK_INVAL, line_of(line_b), start);

  // Step 5: core 0's read of A meets core 1 as owner and frees A's LLC way,
  // where the back-invalidation then puts B
  fork
    l2_load(0, line_a, value, poison);
  join_none
  waited = 0;
  while (llc_way_of(line_b) < 0) begin
    @(posedge clk);
    waited++;
    if (waited > 2000) tb_fail("window not reached: the back-invalidation did not put B in the LLC");
  end
  wait fork;
  tb_check(count_mem(1'b1, line_of(line_b), first_write) == 1,
           "window not reached: the second buffer's write is no longer waiting");

  // Step 6: core 1 reads B. The second buffer still waits at the chain's
  // tail, and the LLC holds the newest copy.
  l2_set_snoop_delay(1, 0, 0);
  last_read = cycle;
  load_expect(1, line_b, third_value, "read of B with the newest copy in the LLC");
  tb_check(coh_find(EV_FWD_OFFER, line_of(line_b), last_read) >= 0,
           "window not reached: the last read was not offered the waiting buffer");
  tb_check(coh_find(EV_FWD_DROPPED, line_of(line_b), last_read) >= 0,
           "the last read kept its forward from the stale buffer");
  $display("stale forwards dropped: %0d", coh_count_line(EV_FWD_DROPPED, line_of(line_b),
                                                        last_read));

  u_mem.mem_hold_b_line(line_of(line_b), 1'b0);
  release_verdict();
  wait_quiet();
  coh_print_counts("top_fwd_stale_wbb");
  l2_flush_all();
  wait_quiet();
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_fwd_stale_wbb)
