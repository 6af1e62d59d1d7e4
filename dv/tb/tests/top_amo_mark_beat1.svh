// Atomic on beat 1 of a line under an LLC damaged mark

// The atomic misses in the marked set and takes the line from memory, so
// both beats of the line it places are poisoned. Beat 0 is the one that
// does not hold the word, and a hit on it must still return poison.
`include "mark_helpers.svh"

task automatic top_amo_mark_beat1();
  nb_addr_t used[$];
  nb_addr_t line;
  logic [2:0] stored;
  longint since;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  mark_llc_set(170, 6, 0, used);
  line = llc_line(170, 5, 6);
  tb_check(llc_way_of(line) < 0, "setup: the atomic's line is already in the LLC");

  // 64-bit ADD on word 5, bytes 40 to 47
  atomic_expect_poison(3, line + 40, NB_AMO_ADD, 1'b1, 64'd7, 64'd0, "ADD at byte 40", since);
  tb_check(count_mem(1'b0, line_of(line), since) >= 1, "the atomic did not read memory, so it did not miss");
  tb_check(llc_row_marked(line), "the mark was gone when the atomic ran");

  stored = llc_stored_poison(line);
  $display("placed line: stored poison %b (bit 2: not in the LLC)", stored);
  tb_check(!stored[2], "the atomic did not place the line");
  tb_check(stored[1:0] == 2'b11, $sformatf("placed line stores poison %b, expected 11", stored[1:0]));
  scoreboard_mark_line(line);

  // Hit on beat 0 first, then beat 1 from the same copy
  since = cycle;
  expect_line_poisoned(4, line, "read after the atomic");
  tb_check(count_mem(1'b0, line_of(line), since) == 0, "the read after the atomic missed in the LLC");
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_amo_mark_beat1)
