// Line placed by an atomic under an LLC damaged mark, then a full flush

// Nothing reads the line after the atomic, so its dirty copy stays in the
// LLC until the flush writes it out. Memory must get both W beats with
// wuser set.
`include "mark_helpers.svh"

task automatic top_amo_mark_flush();
  nb_addr_t used[$];
  nb_addr_t line;
  logic [2:0] stored;
  logic [1:0] written;
  longint since;
  longint flushed;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  mark_llc_set(200, 6, 0, used);
  line = llc_line(200, 5, 6);
  tb_check(llc_way_of(line) < 0, "setup: the atomic's line is already in the LLC");

  // 64-bit UMAX on word 0, bytes 0 to 7
  atomic_expect_poison(2, line, NB_AMO_UMAX, 1'b1, 64'hFFFF_0000_0000_0001, 64'd0,
                       "UMAX at byte 0", since);
  tb_check(count_mem(1'b0, line_of(line), since) >= 1, "the atomic did not read memory, so it did not miss");
  tb_check(llc_row_marked(line), "the mark was gone when the atomic ran");
  stored = llc_stored_poison(line);
  $display("placed line: stored poison %b (bit 2: not in the LLC)", stored);
  tb_check(!stored[2], "the atomic did not place the line");
  tb_check(count_mem(1'b1, line_of(line), since) == 0, "the line was written to memory before the flush");
  scoreboard_mark_line(line);

  flushed = cycle;
  full_flush();
  wait_quiet();
  tb_check(llc_way_of(line) < 0, "the line is still in the LLC after the full flush");
  tb_check(count_mem(1'b1, line_of(line), flushed) == 1,
           $sformatf("the full flush wrote the line %0d times, expected once",
                     count_mem(1'b1, line_of(line), flushed)));
  tb_check(last_write_poison(line, flushed, written), "no W beats logged for the flush's write");
  $display("flush write: wuser %b, memory poison %b%b", written, u_mem.mem_read_poison(line + 32),
           u_mem.mem_read_poison(line));
  tb_check(written == 2'b11, $sformatf("the flush wrote the line with wuser %b, expected 11", written));
  tb_check(u_mem.mem_read_poison(line) && u_mem.mem_read_poison(line + 32),
           "memory does not hold both beats poisoned after the flush");
  // Memory answers the next miss with ruser set on both beats
  since = cycle;
  expect_line_poisoned(4, line, "read after the full flush");
  tb_check(count_mem(1'b0, line_of(line), since) >= 1, "the read after the full flush did not go to memory");
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_amo_mark_flush)
