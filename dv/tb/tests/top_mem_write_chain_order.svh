// A dirty LLC victim of B waits in the memory port with AWREADY low. Core 0
// reads B from that victim buffer and writes it, and a read of another line
// then takes B's SF way, so the back-invalidation sends core 0's newer B to
// memory as well. The two writes must reach memory in chain order.

task automatic top_mem_write_chain_order();
  nb_addr_t line_b;
  nb_addr_t line_a;
  nb_addr_t fillers[$];
  logic [63:0] first_value;
  logic [63:0] second_value;
  logic [63:0] value;
  logic poison;
  longint start;
  int set;
  int region;
  int next_tag;
  int victim;
  int back_inval;
  int answer;
  int both_pending;

  wait_init();
  set = 60;
  region = 12;
  tb_check(!sample_set(llc_line(set, 0, region)), "test set must not be a sample set");
  u_mem.mem_set_read_latency(8, 20);
  line_b = llc_line(set, 0, region);
  first_value = store_value(0, 1, line_b);
  second_value = store_value(0, 2, line_b);

  // B dirty in way 0 of an empty set, then fifteen live lines behind it
  l2_store(0, line_b, first_value);
  evict_wait(0, line_b);
  tb_check(llc_way_of(line_b) >= 0, "B did not allocate into the LLC");
  for (int tag = 2; tag <= NB_LLC_WAYS; tag++) begin
    l2_load(15, llc_line(set, 2 * tag, region), value, poison);
    evict_wait(15, llc_line(set, 2 * tag, region));
  end

  // The sixteenth allocation victimizes B while no write may leave
  u_mem.mem_hold_aw(1'b1);
  u_mem.mem_hold_w(1'b1);
  start = cycle;
  l2_load(15, llc_line(set, 2 * (NB_LLC_WAYS + 1), region), value, poison);
  evict_wait(15, llc_line(set, 2 * (NB_LLC_WAYS + 1), region));
  wait_event(EV_VICTIM, line_b, start, 500, "dirty LLC victim of B");
  victim = coh_find(EV_VICTIM, line_of(line_b), start);

  // Core 0 reads B from the victim buffer and writes it
  load_expect(0, line_b, first_value, "read of B while its victim buffer waits");
  tb_check(coh_find(EV_FWD_USED, line_of(line_b), start) >= 0,
           "the read of B did not forward from the victim buffer");
  l2_store(0, line_b, second_value);

  // The forwarded read stays live, owning B's SF way, until the victim
  // buffer retires at its last W beat. W may go ahead of AW, so W is let go
  // while AWREADY stays low.
  u_mem.mem_hold_w(1'b0);
  wait_cycles(50);
  if (u_mem.w_queue.size() == 0)
    tb_fail({"window not reached: the victim buffer sends no W beat before its AW, so the ",
             "forwarded read keeps B's SF way while AWREADY is low"});

  // A read of A takes B's SF way, and core 0 answers with the newer B
  next_tag = 1;
  sf_make_victim(line_b, region + 1, 16'h8001, next_tag, fillers);
  line_a = sf_line(sf_set_index(line_b), 500, region + 1);
  start = cycle;
  l2_load(14, line_a, value, poison);
  wait_event(EV_BACK_INVAL, line_b, start, 500, "back-invalidation of B");
  back_inval = coh_find(EV_BACK_INVAL, line_of(line_b), start);
  wait_snoop_answer(coh_log[back_inval].trk, coh_log[back_inval].cycle, 500, answer);
  tb_check(answer >= 0 && coh_log[answer].flag, "core 0 did not answer the back-invalidation dirty");

  // The race: two writes of B are owed to memory and neither AW has gone
  wait_cycles(50);
  both_pending = (count_mem(1'b1, line_of(line_b), coh_log[victim].cycle) == 0) ? 1 : 0;
  $display("two writes of B owed to memory before any AW: %0d", both_pending);
  tb_check(both_pending == 1, "window not reached: a write of B left before the second was owed");

  // Let the writes go, with B responses in random order
  u_mem.mem_set_write_latency(4, 80);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_hold_aw(1'b0);
  wait_quiet();
  tb_check(count_mem(1'b1, line_of(line_b), coh_log[victim].cycle) == 2, $sformatf(
           "%0d memory writes of B, expected 2",
           count_mem(1'b1, line_of(line_b), coh_log[victim].cycle)));
  tb_check(memory_word(line_b) == second_value, $sformatf(
           "memory holds %h for B after both writes, expected the newer %h",
           memory_word(line_b),
           second_value));
  load_expect(3, line_b, second_value, "read of B after both writes");

  coh_print_counts("top_mem_write_chain_order");
  l2_flush_all();
  wait_quiet();
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_mem_write_chain_order)
