// An atomic to a line that a reclaim walk must remove. Line R sits in way 0
// of set 4 and core 1 holds it in M. Core 9's atomic on R owns the way while
// core 1 answers its snoop late, and partition 0's mask is cut to ways 8 to
// 15 meanwhile. The walk must pass over the busy way, come back once the
// atomic is done and clean the result to memory. An atomic that allocates
// after the mask write must obey the new mask.

`include "feature_helpers.svh"
`include "amo_helpers.svh"

task automatic top_amo_reclaim();
  localparam logic [15:0] NEW_MASK = 16'hFF00;
  nb_addr_t line_r;
  nb_addr_t line_q;
  nb_llc_entry_t entry;
  logic [63:0] base;
  logic [63:0] value;
  logic [63:0] old_r;
  logic [63:0] old_q;
  logic [63:0] swap_value;
  logic [63:0] q_before;
  logic poison;
  logic error_r;
  logic error_q;
  longint start;
  int region;
  int way;
  int first;
  int data;
  int visits;
  int busy_reports;

  wait_init();
  region = 26;
  line_r = llc_line(4, 1, region);
  line_q = llc_line(6, 1, region);
  swap_value = 64'h0DD0_0DD0_5A5A_A5A5;

  // R clean in way 0 of an empty set, then in M in core 1
  l2_load(3, line_r, value, poison);
  evict_wait(3, line_r);
  l2_load(1, line_r, value, poison);
  base = store_value(1, 1, line_r);
  l2_store(1, line_r, base);
  wait_quiet();
  tb_check(llc_way_of(line_r) == 0, $sformatf("R is in way %0d, expected 0", llc_way_of(line_r)));
  tb_check(llc_way_of(line_q) < 0, "Q is already in the LLC");
  q_before = memory_word(line_q);

  // The atomic on R waits for core 1, and the mask is cut meanwhile
  l2_set_snoop_delay(1, 500, 500);
  amo_p1_log.delete();
  amo_busy_log.delete();
  amo_watch = 1'b1;
  start = cycle;
  fork
    l2_atomic(9, line_r, NB_AMO_ADD, 1'b1, 64'h33, 64'd0, old_r, error_r);
    begin
      for (int waited = 0; count_snoops(1, line_of(line_r), start, cycle + 1) == 0; waited++) begin
        if (waited > 2000) tb_fail("core 9's atomic never snooped core 1");
        @(posedge clk);
      end
      set_partition(0, NEW_MASK, 16'hFFFF);
      l2_atomic(10, line_q, NB_AMO_SWAP, 1'b1, swap_value, 64'd0, old_q, error_q);
    end
  join
  l2_set_snoop_delay(1, 0, 0);
  tb_check(!error_r && old_r == base, $sformatf("atomic on R returned %h (error %0d), expected %h",
                                                old_r, error_r, base));
  tb_check(!error_q && old_q == q_before, $sformatf(
           "atomic on Q returned %h (error %0d), expected %h", old_q, error_q, q_before));
  wait_reclaim();
  wait_quiet();
  amo_watch = 1'b0;

  // The walk's visits to R's way while the atomic owned it
  atomic_passes(line_of(line_r), start, first, data);
  tb_check(first >= 0 && data >= 0, "the atomic on R made no first pass or no data pass");
  visits = 0;
  busy_reports = 0;
  foreach (amo_p1_log[i]) begin
    nb_pipe_op_t op;
    op = amo_p1_log[i].op;
    if (amo_p1_log[i].cycle > amo_p1_log[first].cycle &&
        amo_p1_log[i].cycle < amo_p1_log[data].cycle && op.op == NB_OP_MAINT_SETWAY &&
        op.setway_way == 0 && int'(op.line[LLC_SET_BITS-1:0]) == 4)
      visits++;
  end
  foreach (amo_busy_log[i])
  if (amo_busy_log[i] > amo_p1_log[first].cycle && amo_busy_log[i] < amo_p1_log[data].cycle)
    busy_reports++;
  $display("walk passes on R's way while its atomic ran: %0d, busy-way reports meanwhile: %0d",
           visits, busy_reports);
  tb_check(visits > 0, "the reclaim walk never reached R's way while the atomic owned it");

  // R was cleaned out with the result, Q was allocated inside the new mask
  tb_check(llc_way_of(line_r) < 0, $sformatf("R is still in way %0d after the reclaim walk",
                                              llc_way_of(line_r)));
  tb_check(memory_word(line_r) == base + 64'h33, $sformatf(
           "memory holds %h for R after the reclaim walk, expected the atomic's result %h",
           memory_word(line_r), base + 64'h33));
  tb_check(llc_entry_of(line_q, entry, way) && NEW_MASK[way] && entry.dirty, $sformatf(
           "Q's result is in way %0d (dirty %0d), expected a dirty way of mask %h", way,
           entry.dirty, NEW_MASK));
  load_expect(11, line_r, base + 64'h33, "R after the reclaim walk");
  load_expect(11, line_q, swap_value, "Q after the reclaim walk");

  // Widening the mask again starts no walk
  set_partition(0, 16'hFFFF, 16'hFFFF);
  wait_quiet();
endtask

`NB_TOP_TEST(top_amo_reclaim)
