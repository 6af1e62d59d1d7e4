// A second narrowing write that lands in the last cycles of a reclaim walk
// makes another walk follow. RECLAIM_DONE and the reclaim interrupt may only
// rise once that walk is done too, and RECLAIM_DONE never reads 1 together
// with RECLAIM_BUSY.
//
// The slice is idle, so every walk takes about the same time. The test
// measures that time on walks of their own, then sweeps the completion cycle
// of the second write over the end of the first walk. The interrupt shows
// the end of a walk to the cycle. An interrupt seen at the edge where the
// write completes was raised before it, so that walk ended with nothing
// pending.

localparam logic [NB_APB_ADDR_W-1:0] ReclaimLimitReg = 12'h5F4;
localparam logic [NB_APB_ADDR_W-1:0] ReclaimMaskReg = 12'h5E0;

longint reclaim_first_rise;
bit     reclaim_watched;

// First cycle from now at which the interrupt is high, or -1 after a limit
task automatic reclaim_irq_wait(input int limit, output longint seen);
  longint start;
  start = cycle;
  seen  = -1;
  while (seen < 0 && cycle - start <= limit) begin
    if (slice_irq) seen = cycle;
    else @(posedge clk);
  end
endtask

task automatic top_reclaim_done_pending();
  localparam int Calibrations = 2;
  localparam int FirstDelta = -3;
  localparam int LastDelta = 1;
  logic [31:0] status;
  logic [31:0] status_after;
  logic [15:0] limit;
  logic [15:0] mask;
  longint issued;
  longint written;
  longint raised;
  longint second;
  int walk_min;
  int walk_max;
  int write_latency;
  int margin;
  int in_window;
  int before_write;
  int after_write;

  wait_init();
  reg_write(NB_IRQ_ENABLE, 32'(1) << IRQ_RECLAIM_DONE);
  limit = 16'hFFFF;
  mask  = 16'hFFFF;

  // Length of one walk, from the completion of its write to its interrupt
  walk_min = 0;
  walk_max = 0;
  write_latency = 0;
  for (int index = 0; index < Calibrations; index++) begin
    reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_RECLAIM_DONE);
    limit--;
    issued = cycle;
    reg_write(ReclaimLimitReg, 32'(limit));
    written = cycle;
    write_latency = int'(written - issued);
    reclaim_irq_wait(400000, raised);
    tb_check(raised > 0, "calibration: no reclaim interrupt after a limit write");
    if (index == 0 || raised - written < walk_min) walk_min = int'(raised - written);
    if (raised - written > walk_max) walk_max = int'(raised - written);
    reg_read(NB_STATUS, status);
    tb_check(status[STATUS_RECLAIM_DONE] && !status[STATUS_RECLAIM_BUSY], $sformatf(
             "calibration: NB_STATUS %h with the reclaim interrupt raised", status));
  end
  margin = walk_max - walk_min + 8;
  $display("one walk takes %0d to %0d cycles, an APB write %0d", walk_min, walk_max,
           write_latency);

  in_window = 0;
  before_write = 0;
  after_write = 0;
  for (int delta = FirstDelta; delta <= LastDelta; delta++) begin
    bit by_mask;
    by_mask = delta[0];
    reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_RECLAIM_DONE);
    reg_write(ReclaimMaskReg, 32'hFFFF);
    mask = 16'hFFFF;
    limit--;
    reg_write(ReclaimLimitReg, 32'(limit));
    written = cycle;

    // First rise of the interrupt since the first write
    reclaim_watched = 1'b0;
    fork
      begin
        reclaim_irq_wait(400000, reclaim_first_rise);
        reclaim_watched = 1'b1;
      end
    join_none

    // The second write completes delta cycles from the calibrated end
    while (cycle < written + walk_min + delta - write_latency) @(posedge clk);
    if (by_mask) begin
      mask = mask >> 1;
      reg_write(ReclaimMaskReg, 32'(mask));
    end else begin
      limit--;
      reg_write(ReclaimLimitReg, 32'(limit));
    end
    second = cycle;
    reg_read(NB_STATUS, status_after);
    tb_check(!(status_after[STATUS_RECLAIM_DONE] && status_after[STATUS_RECLAIM_BUSY]), $sformatf(
             "delta %0d: NB_STATUS %h reads RECLAIM_DONE with RECLAIM_BUSY", delta, status_after));
    wait (reclaim_watched);
    tb_check(reclaim_first_rise > 0, $sformatf("delta %0d: no reclaim interrupt after the writes", delta));
    raised = reclaim_first_rise;

    if (reclaim_first_rise <= second) begin
      // The first walk was done before the write, which starts another
      before_write++;
      tb_check(status_after[STATUS_RECLAIM_BUSY] && !status_after[STATUS_RECLAIM_DONE], $sformatf(
               "delta %0d: NB_STATUS %h after a narrowing write, expected RECLAIM_BUSY alone",
               delta, status_after));
      // The clear lands at the edge that completes its write, but a process
      // woken by that edge still reads the old slice_irq. We watch for the
      // second walk from the next edge, so the old interrupt is not taken
      // for its end.
      reg_write(NB_IRQ_STATUS, 32'(1) << IRQ_RECLAIM_DONE);
      @(posedge clk);
      tb_check(!slice_irq, $sformatf("delta %0d: the reclaim interrupt stayed high after its clear",
                                     delta));
      reclaim_irq_wait(400000, raised);
      tb_check(raised > 0, $sformatf("delta %0d: no reclaim interrupt after the second walk",
                                     delta));
    end else begin
      after_write++;
      if (second >= written + walk_min - 2) in_window++;
    end
    reg_read(NB_STATUS, status);
    $display("delta %0d: %s write done at cycle %0d, %0d after the first, interrupt at %0d, NB_STATUS %h then %h",
             delta, by_mask ? "mask" : "limit", second, second - written, raised, status_after,
             status);
    tb_check(raised - second >= walk_min - margin, $sformatf(
             "delta %0d: the reclaim interrupt rose %0d cycles after a narrowing write, but a walk takes %0d",
             delta, raised - second, walk_min));
    tb_check(status[STATUS_RECLAIM_DONE] && !status[STATUS_RECLAIM_BUSY], $sformatf(
             "delta %0d: NB_STATUS %h with the reclaim interrupt raised, a walk still pending",
             delta, status));
  end
  reg_write(ReclaimMaskReg, 32'hFFFF);
  reg_write(NB_IRQ_ENABLE, 32'd0);
  $display("%0d second writes after the first walk was done, %0d before, %0d of them in its last cycles",
           before_write, after_write, in_window);
  tb_check(in_window > 0, "window not reached: no narrowing write landed in the last cycles of a walk");
endtask

`NB_TOP_TEST(top_reclaim_done_pending)
