// Helpers shared by the error-injection tests

`include "feature_helpers.svh"

localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_FIRST_ADDR_LO = 12'h238;
localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_FIRST_ADDR_HI = 12'h23C;

localparam int ERR_KIND_DATA_CE = 0;
localparam int ERR_KIND_DATA_UE = 1;
localparam int ERR_KIND_TAG_CE = 2;
localparam int ERR_KIND_TAG_UE = 3;
localparam int ERR_KIND_SF_CE = 4;
localparam int ERR_KIND_SF_UE = 5;

int    poisoned_reads = 0;
string first_error_mismatches[$];

task automatic expect_poison(input int core, input nb_addr_t address, input bit poisoned,
                             input string what);
  logic [63:0] value;
  logic poison;
  l2_load(core, address, value, poison);
  if (poison) poisoned_reads++;
  if (poison !== poisoned)
    tb_fail(
        $sformatf(
        "%s: core %0d read %h with poison %0d, expected %0d", what, core, address, poison, poisoned
        ));
endtask

// First-error record

task automatic clear_first_error();
  logic [31:0] info;
  reg_write(NB_ERR_CTRL, 32'h1);
  reg_read(NB_ERR_FIRST_INFO_REG, info);
  tb_check(!info[31], $sformatf("NB_ERR_FIRST_INFO %h right after CLEAR_FIRST", info));
endtask

// Compares the record with the error just provoked. A mismatch is printed and
// kept, and first_error_verdict() fails the test once everything else has run,
// so that one wrong field does not hide the rest of the test.
task automatic first_error_expect(input int kind, input nb_addr_t address, input int way,
                                  input string what);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] want_info;
  logic [31:0] want_low;
  logic [31:0] want_high;
  int row;
  bit has_address;

  has_address = kind == ERR_KIND_DATA_CE || kind == ERR_KIND_DATA_UE;
  if (kind == ERR_KIND_SF_CE || kind == ERR_KIND_SF_UE)
    row = (int'(address[NB_LINE_OFFSET_W+:NB_SF_SET_W]) % (2 * LLC_SETS)) >> 2;
  else row = llc_set_of(address) >> 2;
  want_info = {1'b1, has_address, 10'd0, 10'(row), 2'(address[7:6]), 4'(way), 4'(kind)};
  want_low = has_address ? {address[31:6], 6'd0} : 32'd0;
  want_high = has_address ? {16'd0, address[47:32]} : 32'd0;

  reg_read(NB_ERR_FIRST_INFO_REG, info);
  reg_read(NB_ERR_FIRST_ADDR_LO, low);
  reg_read(NB_ERR_FIRST_ADDR_HI, high);
  if (info != want_info || low != want_low || high != want_high) begin
    string message;
    message = $sformatf(
        "%s: first-error record INFO %h ADDR_HI %h ADDR_LO %h, expected %h %h %h",
        what,
        info,
        high,
        low,
        want_info,
        want_high,
        want_low
    );
    $display("[%0t] FIRST-ERROR MISMATCH %s", $time, message);
    first_error_mismatches.push_back(message);
  end
endtask

task automatic first_error_verdict();
  if (first_error_mismatches.size() == 0) return;
  // Run the end-of-test flush comparison here, because the failure below
  // ends the simulation before the testbench would
  final_flush_compare();
  tb_fail($sformatf("%0d first-error record mismatches, the first: %s",
                    first_error_mismatches.size(), first_error_mismatches[0]));
endtask

// Tag double-bit error that also tells the scoreboard the way is lost.
// Returns 1 when the lost copy was dirty.
task automatic inject_tag_ue_lost(input nb_addr_t address, output bit was_dirty);
  was_dirty = u_l2.u_sb.sb_llc_copy_lost(line_of(address));
  inject_llc_tag_ue(address);
endtask

// Event counts

// Poisoned copies still cached once the test's traffic has stopped. The
// final flush must drop them all and leave memory unpoisoned, which the
// scoreboard checks after the flush.
task automatic note_flush_drops(output int count);
  wait_quiet();
  count = u_l2.u_sb.sb_note_flush_drops();
endtask

task automatic report_error_events(input int injections);
  int drops;
  // The dropped copies are checked by the end-of-test flush comparison
  if ($test$plusargs("no_final_flush"))
    tb_fail("this test needs the final flush comparison, so it cannot run with +no_final_flush");
  note_flush_drops(drops);
  $display("error events: %0d injections, %0d poisoned reads, %0d poisoned clean copies for the final flush to drop",
           injections, poisoned_reads, drops);
  tb_check(injections > 0, "no error was injected");
  tb_check(poisoned_reads > 0, "no read returned poison");
  tb_check(drops > 0, "window not reached: no poisoned clean copy is cached for the final flush");
endtask
