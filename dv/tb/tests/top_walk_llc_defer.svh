// A full flush meets an LLC way that a live atomic owns. The line sits clean
// in the LLC while core 2 holds it in M, and core 3's atomic on it waits for
// core 2's SnpInvalidate answer, which core 2 holds while the flush runs. The
// LLC walk must pass the way, cover the rest of the array, and come back to it
// once the answer is given.
//
// The deferral and the revisit are counted from the walk's reports
// (pipe_maint_valid_p5 and pipe_maint_p5 of the microarchitecture): a flush
// pass on the way that finds it busy, then a later one that does not. The
// ports must agree. Dirty marker lines in other LLC slots, some in the same
// set, are all written to memory while the answer is held, and FLUSH_DONE
// comes only after it.

localparam int LLC_DEFER_REGION = 22;
localparam int LLC_DEFER_SET = 120;
// The tracker checker fails a tracker that stays busy for 4,096 cycles, so the
// answer is held for 3,300 cycles at most
localparam int LLC_DEFER_HOLD_LIMIT = 3300;

bit llc_defer_probe_on = 1'b0;
int llc_defer_busy_passes[int];
int llc_defer_clear_passes[int];

`ifdef NB_SLICE_BACKDOOR
always @(posedge clk) begin
  if (rst_n && llc_defer_probe_on && u_dut.pipe_maint_valid_p5 &&
      !u_dut.pipe_maint_p5.scrub && u_dut.pipe_maint_p5.kind == NB_MAINT_FLUSH_LLC) begin
    int slot;
    slot = int'(u_dut.pipe_maint_p5.way) * LLC_SETS + int'(u_dut.pipe_maint_p5.index) % LLC_SETS;
    if (u_dut.pipe_maint_p5.busy) llc_defer_busy_passes[slot]++;
    else if (llc_defer_busy_passes.exists(slot)) llc_defer_clear_passes[slot]++;
  end
end
`else
always @(posedge clk) begin
  if (rst_n && llc_defer_probe_on)
    tb_fail("the walk report probe needs the slice's RTL (define NB_SLICE_BACKDOOR)");
end
`endif

task automatic top_walk_llc_defer();
  nb_addr_t target;
  logic [63:0] first_value;
  logic [63:0] owner_value;
  logic [63:0] old_value;
  logic atomic_error;
  bit atomic_done;
  int target_way;
  int target_slot;
  nb_addr_t markers[$];
  longint flush_start;
  longint flush_done;
  longint released;
  longint held_from;
  int written;
  bit passed;
  int busy;
  int clear;
  int llc_valid;
  int llc_dirty;
  int sf_valid;
  nb_mesi_e state;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // The target goes dirty into the LLC from core 1, then to core 2 in M,
  // which leaves the LLC copy clean, and core 2 writes it again
  target = llc_line(LLC_DEFER_SET, 910, LLC_DEFER_REGION);
  first_value = store_value(1, 1, target);
  l2_store(1, target, first_value);
  evict_wait(1, target);
  load_expect(2, target, first_value, "core 2 takes the target");
  owner_value = store_value(2, 2, target);
  l2_store(2, target, owner_value);

  // Dirty markers in way 0 of sets spread over the array, beside the target
  // and in later ways of its set
  for (int set = 3; set < LLC_SETS; set += 31) markers.push_back(llc_line(set, 911,
                                                                          LLC_DEFER_REGION));
  markers.push_back(llc_line(LLC_DEFER_SET - 1, 911, LLC_DEFER_REGION));
  markers.push_back(llc_line(LLC_DEFER_SET + 1, 911, LLC_DEFER_REGION));
  markers.push_back(llc_line(LLC_DEFER_SET, 912, LLC_DEFER_REGION));
  markers.push_back(llc_line(LLC_DEFER_SET, 913, LLC_DEFER_REGION));
  foreach (markers[i]) begin
    l2_store(7, markers[i], store_value(7, 1, markers[i]));
    evict_wait(7, markers[i]);
  end
  wait_quiet();
  target_way = llc_way_of(target);
  tb_check(target_way >= 0, $sformatf("target %h is not in the LLC", target));
  target_slot = target_way * LLC_SETS + LLC_DEFER_SET;
  foreach (markers[i])
    tb_check(llc_way_of(markers[i]) >= 0, $sformatf("marker %h is not in the LLC", markers[i]));
  sf_inclusion_point();

  // The atomic waits for core 2's answer, which core 2 holds
  l2_set_snoop_delay(2, 1000000, 1000000);
  atomic_done = 1'b0;
  held_from = cycle;
  fork
    begin
      l2_atomic(3, target, NB_AMO_ADD, 1'b1, 64'd5, 64'd0, old_value, atomic_error);
      atomic_done = 1'b1;
    end
  join_none
  for (int waited = 0; u_l2.l2_held_snoops(2) == 0; waited++) begin
    @(posedge clk);
    if (waited > 2000) tb_fail("the atomic did not snoop core 2");
  end

  // Flush, and give the answer once every marker has gone to memory
  llc_defer_probe_on = 1'b1;
  flush_start = cycle;
  flush_done = 0;
  released = 0;
  fork
    begin
      full_flush();
      flush_done = cycle;
    end
    begin
      written = 0;
      while (written < markers.size() && flush_done == 0 &&
             cycle - held_from < longint'(LLC_DEFER_HOLD_LIMIT)) begin
        wait_cycles(16);
        written = 0;
        foreach (markers[i]) if (count_mem(1'b1, line_of(markers[i]), flush_start) > 0) written++;
      end
      passed = written == markers.size() && u_l2.l2_held_snoops(2) > 0 && !atomic_done;
      $display("%0d of %0d markers written %0d cycles into the flush, answer held %0d", written,
               markers.size(), cycle - flush_start, passed);
      tb_check(flush_done == 0, "FLUSH_DONE while the atomic still waited for its snoop answer");
      tb_check(written == markers.size(), $sformatf(
               "window not reached: %0d of %0d markers written while the target way was owned for %0d cycles",
               written, markers.size(), LLC_DEFER_HOLD_LIMIT));
      released = cycle;
      l2_set_snoop_delay(2, 0, 0);
      u_l2.l2_release_snoops(2);
    end
  join
  while (!atomic_done) @(posedge clk);
  l2_wait_idle();
  llc_defer_probe_on = 1'b0;

  busy  = llc_defer_busy_passes.exists(target_slot) ? llc_defer_busy_passes[target_slot] : 0;
  clear = llc_defer_clear_passes.exists(target_slot) ? llc_defer_clear_passes[target_slot] : 0;
  $display("flush %0d cycles, answer released at cycle %0d, target slot %0d: %0d passes found it busy, %0d later passes found it free, %0d LLC slots found busy in all",
           flush_done - flush_start, released - flush_start, target_slot, busy, clear,
           llc_defer_busy_passes.num());
  tb_check(busy > 0 && clear > 0, "window not reached: the target way was not deferred and revisited");
  tb_check(passed, "the walk did not write every marker while the answer was held");
  tb_check(flush_done > released, "FLUSH_DONE before the answer was given");

  // Outcome: the atomic saw core 2's data, memory has its result and the
  // markers, and nothing is left in an L2, the LLC or the SF
  tb_check(!atomic_error && old_value == owner_value, $sformatf(
           "atomic returned %h (error %0d), expected %h", old_value, atomic_error, owner_value));
  tb_check(memory_word(target) == owner_value + 64'd5, $sformatf(
           "memory holds %h at %h after the flush, expected %h", memory_word(target), target,
           owner_value + 64'd5));
  foreach (markers[i])
    tb_check(memory_word(markers[i]) == store_value(7, 1, markers[i]), $sformatf(
             "memory holds %h at marker %h after the flush", memory_word(markers[i]), markers[i]));
  for (int core = 0; core < NB_CORES; core++)
    tb_check(!u_l2.l2_holds(core, target, state), $sformatf(
             "core %0d still holds %h in state %0d after FLUSH_DONE", core, target, state));
  array_census(llc_valid, llc_dirty, sf_valid);
  tb_check(llc_valid == 0 && sf_valid == 0, $sformatf(
           "%0d LLC lines and %0d SF entries left after the flush", llc_valid, sf_valid));
endtask

`NB_TOP_TEST(top_walk_llc_defer)
