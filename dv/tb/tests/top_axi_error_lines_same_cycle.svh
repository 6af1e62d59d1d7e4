// A failed R beat and a failed B reach the register block in one cycle, on
// the memory port's read and write lines. The pair is swept over the offset
// between a read that memory fails and the release of a held B with SLVERR,
// and every trial checks both counters and the first-error record.

task automatic top_axi_error_lines_same_cycle();
  int trial;
  int met_count;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  raw_core_on = 1'b1;
  u_l2.l2_set_poison_allowed(1'b1);
  u_mem.mem_set_write_latency(2, 2);

  trial = 0;
  kind_pair_sweep(PAIR_AXI_READ, PAIR_AXI_WRITE, 10, 60, trial, met_count);

  $display("AXI read and write errors in one cycle: %0d of %0d trials, %0d problems", met_count,
           trial, kind_pair_problems.size());
  if (kind_pair_problems.size() != 0) begin
    final_flush_compare();
    tb_fail($sformatf(
            "%0d problems, the first: %s", kind_pair_problems.size(), kind_pair_problems[0]));
  end
endtask

`NB_TOP_TEST(top_axi_error_lines_same_cycle)
