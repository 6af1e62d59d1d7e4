// Line placed by an atomic under an LLC damaged mark, then evicted from its set

// The marks are cleared after the atomic so that the lines filling the set
// come back clean. Lines are then allocated into the set by clean
// WriteBacks until the victim choice takes the atomic's line, whose dirty
// copy must reach memory with both W beats poisoned.
`include "mark_helpers.svh"

task automatic top_amo_mark_evict();
  nb_addr_t used[$];
  nb_addr_t line;
  nb_addr_t filler;
  logic [63:0] value;
  logic poison;
  logic [2:0] stored;
  logic [1:0] written;
  longint since;
  longint filled;
  int fills;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  mark_llc_set(210, 6, 0, used);
  line = llc_line(210, 5, 6);
  tb_check(llc_way_of(line) < 0, "setup: the atomic's line is already in the LLC");

  // 32-bit ADD on bytes 60 to 63, the last word of beat 1
  atomic_expect_poison(2, line + 60, NB_AMO_ADD, 1'b0, 64'd3, 64'd0, "ADD at byte 60", since);
  tb_check(count_mem(1'b0, line_of(line), since) >= 1, "the atomic did not read memory, so it did not miss");
  tb_check(llc_row_marked(line), "the mark was gone when the atomic ran");
  stored = llc_stored_poison(line);
  $display("placed line: stored poison %b (bit 2: not in the LLC)", stored);
  tb_check(!stored[2], "the atomic did not place the line");
  scoreboard_mark_line(line);
  clear_damage();

  // Fill the set until the line is the victim
  filled = cycle;
  fills = 0;
  for (int tag = 16; tag < 16 + 3 * NB_LLC_WAYS && llc_way_of(line) >= 0; tag++) begin
    filler = llc_line(210, tag, 6);
    l2_load(3, filler, value, poison);
    tb_check(!poison, $sformatf("filler %h came back poisoned after the clear", filler));
    evict_wait(3, filler);
    fills++;
  end
  wait_quiet();
  $display("%0d lines allocated into the set before the line left", fills);
  tb_check(llc_way_of(line) < 0, $sformatf("the line is still in the LLC after %0d fills", fills));
  tb_check(count_mem(1'b1, line_of(line), filled) == 1,
           $sformatf("the eviction wrote the line %0d times, expected once",
                     count_mem(1'b1, line_of(line), filled)));
  tb_check(last_write_poison(line, filled, written), "no W beats logged for the eviction's write");
  $display("eviction write: wuser %b, memory poison %b%b", written,
           u_mem.mem_read_poison(line + 32), u_mem.mem_read_poison(line));
  tb_check(written == 2'b11, $sformatf("the eviction wrote the line with wuser %b, expected 11",
                                       written));
  tb_check(u_mem.mem_read_poison(line) && u_mem.mem_read_poison(line + 32),
           "memory does not hold both beats poisoned after the eviction");
  // Memory answers the next miss with ruser set on both beats
  since = cycle;
  expect_line_poisoned(4, line, "read after the eviction");
  tb_check(count_mem(1'b0, line_of(line), since) >= 1, "the read after the eviction did not go to memory");
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_amo_mark_evict)
