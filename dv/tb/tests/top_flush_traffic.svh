// A full flush while eight cores run random traffic with backpressure and
// reordered memory. The flush must finish under the traffic, and a final flush
// after the traffic must leave memory equal to the scoreboard's record.

task automatic top_flush_traffic();
  logic [31:0] status;
  logic [31:0] irq;
  longint accepted;
  longint done;
  int during;
  int polls;

  wait_init();
  l2_set_capacity(12);
  l2_set_backpressure(10, 10, 10);
  u_mem.mem_set_read_latency(20, 80);
  u_mem.mem_set_write_latency(4, 60);
  u_mem.mem_set_reorder(1'b1);

  for (int core = 0; core < 8; core++) begin
    fork
      automatic int worker = core;
      l2_random_traffic(worker, 400, llc_line(0, 0, 5), 160, 50, seed * 16 + worker);
    join_none
  end

  // Let the caches fill, then flush under the traffic
  wait_cycles(3000);
  reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_FLUSH_DONE);
  reg_write(NB_MAINT_CMD, 32'(MAINT_FULL_FLUSH));
  accepted = cycle;
  reg_read(NB_STATUS, status);
  tb_check(!status[STATUS_MAINT_REJECTED] && status[STATUS_FLUSH_BUSY],
           $sformatf("flush not started: NB_STATUS %h", status));
  polls = 0;
  do begin
    wait_cycles(50);
    reg_read(NB_STATUS, status);
    polls++;
    if (polls > 20000) tb_fail($sformatf("flush under traffic never done: NB_STATUS %h", status));
  end while (!status[STATUS_FLUSH_DONE]);
  done = cycle;
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[IRQ_FLUSH_DONE], "flush done without its interrupt status bit");

  // The race this test is about: data moved on DAT while the flush ran
  during = 0;
  foreach (dat_log[i]) begin
    if (longint'(dat_log[i].cycle) > accepted && longint'(dat_log[i].cycle) < done) during++;
  end
  $display("flush took %0d cycles with %0d DAT flits under way", done - accepted, during);
  tb_check(during > 0, "no traffic ran while the flush did");

  wait fork;
  l2_flush_all();
  wait_quiet();
  full_flush();
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_flush_traffic)
