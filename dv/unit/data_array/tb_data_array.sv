// Unit test of the data array at the pnr size in full and at full size by sample

module tb_data_array;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic        clk;
  int unsigned seed;
  logic        start;
  logic        small_done;
  logic        full_done;
  int unsigned small_errors;
  int unsigned full_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  nb_data_array_env #(
      .LLC_SETS     (256),
      .FULL_PROGRAM (1'b1),
      .RANDOM_CYCLES(30000)
  ) u_small (
      .clk   (clk),
      .seed  (seed),
      .start (start),
      .done  (small_done),
      .errors(small_errors)
  );

  nb_data_array_env #(
      .LLC_SETS     (2048),
      .FULL_PROGRAM (1'b0),
      .RANDOM_CYCLES(8000),
      .SAMPLE_LINES (1024)
  ) u_full (
      .clk   (clk),
      .seed  (seed + 17),
      .start (start),
      .done  (full_done),
      .errors(full_errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;

    fork
      begin
        while (!(small_done && full_done)) begin
          @(posedge clk);
        end
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
        $fatal(1);
      end
    join_any
    disable fork;

    if (small_errors + full_errors != 0) begin
      $display("TEST FAILED: %0d mismatches at 256 sets, %0d at 2048 sets", small_errors, full_errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
