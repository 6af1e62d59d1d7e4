// Atomic that hits in the LLC on a line with no SF entry in a marked SF set

// The line sits clean in the LLC and no L2 holds it, so the atomic takes the
// LLC copy, and the SF mark makes that data poisoned. Both beats of the line
// written back in place must carry the poison. A read in the marked SF set
// would be poisoned by the mark alone, so the marks are cleared before the
// line is read back.
`include "mark_helpers.svh"

task automatic top_amo_sf_mark_hit();
  nb_addr_t used[$];
  nb_addr_t line;
  logic [63:0] value;
  logic poison;
  logic [2:0] stored;
  longint since;
  int sf_set;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  // Clean LLC copy with no SF entry
  sf_set = 2 * 180 + 1;
  line = sf_line(sf_set, 4, 6);
  l2_load(0, line, value, poison);
  tb_check(!poison, "setup: the first read of the line came back poisoned");
  evict_wait(0, line);
  wait_quiet();
  tb_check(llc_way_of(line) >= 0, "setup: the clean WriteBack did not allocate");
  tb_check(sf_way_of(line) < 0, "setup: the line kept its SF entry after the eviction");

  mark_sf_set(sf_set, 6, 1, used);
  tb_check(llc_way_of(line) >= 0 && sf_way_of(line) < 0,
           "setup: the line left the LLC or got an SF entry while the set was marked");
  tb_check(!llc_row_marked(line), "setup: the LLC set of the line is marked too");

  // 64-bit ADD on word 1, bytes 8 to 15
  atomic_expect_poison(3, line + 8, NB_AMO_ADD, 1'b1, 64'd1, 64'd0, "ADD at byte 8", since);
  tb_check(count_mem(1'b0, line_of(line), since) == 0, "the atomic read memory, so it did not hit in the LLC");
  tb_check(sf_row_marked(line), "the SF mark was gone when the atomic ran");

  stored = llc_stored_poison(line);
  $display("line after the atomic: stored poison %b (bit 2: not in the LLC)", stored);
  tb_check(!stored[2], "the atomic took the line out of the LLC");
  tb_check(stored[1:0] == 2'b11, $sformatf("line after the atomic stores poison %b, expected 11",
                                           stored[1:0]));
  scoreboard_mark_line(line);

  clear_damage();
  tb_check(!sf_row_marked(line), "the SF mark survived the clear");
  since = cycle;
  expect_line_poisoned(4, line, "read after the atomic and the clear");
  tb_check(count_mem(1'b0, line_of(line), since) == 0, "the read after the atomic missed in the LLC");
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_amo_sf_mark_hit)
