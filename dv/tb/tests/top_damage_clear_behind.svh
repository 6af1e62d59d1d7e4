// A tag double-bit error found while the damaged-mark clear runs, in an LLC
// set that the clear walk has already passed for the last time. Its mark
// stays in the array, so NB_DAMAGE_STATUS and NB_DAMAGE_COUNT must still
// report it when the clear is done, and a later miss in the set must come
// back poisoned. The walk's SF set counter is probed in nb_maint to place the
// error behind the walk.

`include "mark_helpers.svh"

task automatic top_damage_clear_behind();
  localparam int Set = 24;
  localparam int WaitLimit = 20000;
  nb_addr_t lines[$];
  logic [63:0] value;
  logic poison;
  logic [31:0] status;
  logic [31:0] count;
  bit was_dirty;
  longint start;

  wait_init();
  if (!BACKDOOR) tb_fail("the clear walk probe needs the slice's RTL (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  for (int tag = 0; tag < 3; tag++) lines.push_back(llc_line(Set, tag, 9));
  l2_load(0, lines[0], value, poison);
  evict_wait(0, lines[0]);
  wait_quiet();
  tb_check(llc_way_of(lines[0]) >= 0, "setup: the clean WriteBack did not allocate");

  // The clear walk visits LLC set s at SF sets s and s + LLC_SETS
  reg_write(NB_DAMAGE_CTRL, 32'h1);
  start = cycle;
`ifdef NB_SLICE_BACKDOOR
  while (int'(u_dut.u_maint.sf_set_q) < LLC_SETS + Set + 8 && cycle - start < WaitLimit)
    @(posedge clk);
  $display("clear walk at SF set %0d after %0d cycles", u_dut.u_maint.sf_set_q, cycle - start);
`endif

  // Tag error behind the walk, found by a read in the set
  inject_tag_ue_lost(lines[0], was_dirty);
  tb_check(!was_dirty, "setup: the line that takes the tag error is dirty in the LLC");
  l2_load(1, lines[1], value, poison);
  reg_read(NB_DAMAGE_STATUS, status);
  tb_check(status[2], "window not reached: the clear was over before the tag error was found");
  tb_check(llc_row_marked(lines[0]), $sformatf("LLC set %0d has no damaged mark after the tag error",
                                               Set));

  do begin
    reg_read(NB_DAMAGE_STATUS, status);
    if (cycle - start > WaitLimit) tb_fail("the damaged-mark clear never finished");
  end while (status[2]);
  reg_read(NB_DAMAGE_COUNT, count);
  $display("after the clear: NB_DAMAGE_STATUS %h, NB_DAMAGE_COUNT %h, %0d cycles", status, count,
           cycle - start);
  tb_check(status[1:0] == 2'b01, $sformatf(
           "NB_DAMAGE_STATUS reads %h after a clear with an LLC mark set behind its walk", status));
  tb_check(count == 32'h0000_0001, $sformatf(
           "NB_DAMAGE_COUNT reads %h after a clear with one LLC mark set behind its walk", count));
  tb_check(llc_row_marked(lines[0]), $sformatf("the clear removed the mark of LLC set %0d set behind it",
                                               Set));
  expect_poison(2, lines[2], 1'b1, "miss in the set marked behind the clear");

  report_error_events(1);
  scoreboard_allow_poison(1'b0);
endtask

`NB_TOP_TEST(top_damage_clear_behind)
