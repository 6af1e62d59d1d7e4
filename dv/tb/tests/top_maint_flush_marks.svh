// A full flush clears the damaged marks of the rows it walks and leaves
// NB_DAMAGE_STATUS and NB_DAMAGE_COUNT alone, so a miss in a marked set is
// no longer poisoned after the flush while the registers still report it

`include "mark_helpers.svh"

localparam int FlushMarksRegion = 39;
localparam int FlushMarksLlcSet = 150;
localparam int FlushMarksSfSet = 2 * 170 + 1;

task automatic top_maint_flush_marks();
  nb_addr_t llc_used[$];
  nb_addr_t sf_used[$];
  nb_addr_t llc_probe;
  nb_addr_t sf_probe;
  logic [31:0] status_before;
  logic [31:0] count_before;
  logic [31:0] status;
  logic [31:0] count;
  logic [63:0] value;
  logic poison;
  int poisoned_before;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);

  // One LLC mark and one SF mark, each in its own set
  mark_llc_set(FlushMarksLlcSet, FlushMarksRegion, 0, llc_used);
  mark_sf_set(FlushMarksSfSet, FlushMarksRegion, 2, sf_used);
  tb_check(llc_row_marked(llc_used[0]) && sf_row_marked(sf_used[0]),
           "setup: the marks are not in the arrays");

  // Core 2 keeps the first SF line with no SF entry, which no flush can
  // reach, so it drops the line. Its clean eviction is dropped as stale.
  evict_wait(2, sf_used[0]);

  // Before the flush a miss in either set comes back poisoned
  poisoned_before = 0;
  llc_probe = llc_line(FlushMarksLlcSet, 6, FlushMarksRegion);
  sf_probe = sf_line(FlushMarksSfSet, 6, FlushMarksRegion);
  l2_load(4, llc_probe, value, poison);
  if (poison) poisoned_before++;
  l2_load(5, sf_probe, value, poison);
  if (poison) poisoned_before++;
  tb_check(poisoned_before == 2, $sformatf(
           "window not reached: %0d of 2 misses in the marked sets came back poisoned",
           poisoned_before));
  wait_quiet();
  reg_read(NB_DAMAGE_STATUS, status_before);
  reg_read(NB_DAMAGE_COUNT, count_before);
  tb_check(status_before[1:0] == 2'b11 && count_before == 32'h0001_0001, $sformatf(
           "setup: NB_DAMAGE_STATUS %h and NB_DAMAGE_COUNT %h, expected both marks counted once",
           status_before, count_before));

  full_flush();

  reg_read(NB_DAMAGE_STATUS, status);
  reg_read(NB_DAMAGE_COUNT, count);
  tb_check(status == status_before && count == count_before, $sformatf(
           "the full flush changed NB_DAMAGE_STATUS from %h to %h and NB_DAMAGE_COUNT from %h to %h",
           status_before, status, count_before, count));
  tb_check(!llc_row_marked(llc_used[0]), "the full flush left the LLC mark in the array");
  tb_check(!sf_row_marked(sf_used[0]), "the full flush left the SF mark in the array");

  // A miss in each set now returns clean data
  l2_load(6, llc_line(FlushMarksLlcSet, 7, FlushMarksRegion), value, poison);
  tb_check(!poison, "a miss in the LLC set came back poisoned after the flush cleared its mark");
  l2_load(7, sf_line(FlushMarksSfSet, 7, FlushMarksRegion), value, poison);
  tb_check(!poison, "a miss in the SF set came back poisoned after the flush cleared its mark");
  wait_quiet();
endtask

`NB_TOP_TEST(top_maint_flush_marks)
