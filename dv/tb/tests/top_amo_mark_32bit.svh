// 32-bit atomics under an LLC damaged mark: SWAP, CAS that matches, CAS that does not

// Each atomic misses in the marked set on its own line. Its DAT must be
// poisoned, and the line it places must have both beats poisoned, the beat
// without the word included. The CAS compare values are taken from memory,
// so one matches and one does not, although the poison stops the ALU in both.
`include "mark_helpers.svh"

task automatic amo_mark_32bit_case(input int core, input nb_addr_t address, input nb_amo_op_e op,
                                   input logic [63:0] operand, input logic [63:0] compare,
                                   input string what);
  logic [2:0] stored;
  longint since;
  nb_addr_t line;

  line = {address[NB_ADDR_W-1:NB_LINE_OFFSET_W], 6'd0};
  tb_check(llc_way_of(line) < 0, $sformatf("%s: setup: the line is already in the LLC", what));
  atomic_expect_poison(core, address, op, 1'b0, operand, compare, what, since);
  tb_check(count_mem(1'b0, line_of(line), since) >= 1,
           $sformatf("%s: the atomic did not read memory, so it did not miss", what));
  tb_check(llc_row_marked(line), $sformatf("%s: the mark was gone when the atomic ran", what));

  stored = llc_stored_poison(line);
  $display("%s: placed line stores poison %b (bit 2: not in the LLC)", what, stored);
  tb_check(!stored[2], $sformatf("%s: the atomic did not place the line", what));
  tb_check(stored[1:0] == 2'b11, $sformatf("%s: placed line stores poison %b, expected 11", what,
                                           stored[1:0]));
  scoreboard_mark_line(line);

  since = cycle;
  expect_line_poisoned(core + 1, line, $sformatf("%s, read afterwards", what));
  tb_check(count_mem(1'b0, line_of(line), since) == 0,
           $sformatf("%s: the read after the atomic missed in the LLC", what));
endtask

task automatic top_amo_mark_32bit();
  nb_addr_t used[$];
  nb_addr_t swap_address;
  nb_addr_t match_address;
  nb_addr_t mismatch_address;
  logic [31:0] match_old;
  logic [31:0] mismatch_old;
  logic [63:0] word;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  mark_llc_set(190, 6, 0, used);

  // SWAP on bytes 4 to 7 (beat 0), CAS on bytes 44 to 47 (beat 1) and 16 to 19 (beat 0)
  swap_address = llc_line(190, 4, 6) + 4;
  match_address = llc_line(190, 5, 6) + 44;
  mismatch_address = llc_line(190, 6, 6) + 16;
  word = memory_word(match_address);
  match_old = word[63:32];
  word = memory_word(mismatch_address);
  mismatch_old = word[31:0];

  amo_mark_32bit_case(2, swap_address, NB_AMO_SWAP, 64'h1234_5678, 64'd0, "SWAP at byte 4");
  amo_mark_32bit_case(4, match_address, NB_AMO_CAS, 64'h0BAD_F00D, {32'd0, match_old},
                      "CAS that matches at byte 44");
  amo_mark_32bit_case(6, mismatch_address, NB_AMO_CAS, 64'h0BAD_F00D, {32'd0, ~mismatch_old},
                      "CAS that does not match at byte 16");
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_amo_mark_32bit)
