// Unit test of the RAM wrappers tiled over macro models, as synthesis builds them

module tb_ram_tiles;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  int unsigned seed;
  logic start;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // One size for each tiling case of the wrappers
  localparam int unsigned SP_AGENTS = 8;
  localparam int unsigned RF_AGENTS = 5;

  logic        sp_done    [SP_AGENTS];
  int unsigned sp_errors  [SP_AGENTS];
  int unsigned sp_reads   [SP_AGENTS];
  logic        rf_done    [RF_AGENTS];
  int unsigned rf_errors  [RF_AGENTS];
  int unsigned rf_same_row[RF_AGENTS];

  // 256-row tiles, wide and narrow columns
  nb_ram_sp_agent #(
      .DEPTH(2048),
      .WIDTH(288)
  ) u_sp_data (
      .clk(clk),
      .seed(seed + 1),
      .start(start),
      .done(sp_done[0]),
      .errors(sp_errors[0]),
      .reads(sp_reads[0])
  );
  // 64-row tiles, wide and narrow columns
  nb_ram_sp_agent #(
      .DEPTH(64),
      .WIDTH(832)
  ) u_sp_tag (
      .clk(clk),
      .seed(seed + 2),
      .start(start),
      .done(sp_done[1]),
      .errors(sp_errors[1]),
      .reads(sp_reads[1])
  );
  // 128-row tiles
  nb_ram_sp_agent #(
      .DEPTH(128),
      .WIDTH(708)
  ) u_sp_sf (
      .clk(clk),
      .seed(seed + 3),
      .start(start),
      .done(sp_done[2]),
      .errors(sp_errors[2]),
      .reads(sp_reads[2])
  );
  // Flops
  nb_ram_sp_agent #(
      .DEPTH(16),
      .WIDTH(40)
  ) u_sp_flops (
      .clk(clk),
      .seed(seed + 4),
      .start(start),
      .done(sp_done[3]),
      .errors(sp_errors[3]),
      .reads(sp_reads[3])
  );
  // Depth below the tile, and a partial last depth tile
  nb_ram_sp_agent #(
      .DEPTH(40),
      .WIDTH(300)
  ) u_sp_short (
      .clk(clk),
      .seed(seed + 5),
      .start(start),
      .done(sp_done[4]),
      .errors(sp_errors[4]),
      .reads(sp_reads[4])
  );
  nb_ram_sp_agent #(
      .DEPTH(384),
      .WIDTH(100)
  ) u_sp_partial (
      .clk(clk),
      .seed(seed + 6),
      .start(start),
      .done(sp_done[5]),
      .errors(sp_errors[5]),
      .reads(sp_reads[5])
  );

  // Staged RAM at both data bank sizes: one group of 8 tiles, and 8 groups
  nb_ram_sp_agent #(
      .DEPTH (2048),
      .WIDTH (288),
      .STAGED(1'b1)
  ) u_sp_staged_small (
      .clk(clk),
      .seed(seed + 21),
      .start(start),
      .done(sp_done[6]),
      .errors(sp_errors[6]),
      .reads(sp_reads[6])
  );
  nb_ram_sp_agent #(
      .DEPTH (16384),
      .WIDTH (288),
      .CYCLES(20000),
      .STAGED(1'b1)
  ) u_sp_staged_full (
      .clk(clk),
      .seed(seed + 22),
      .start(start),
      .done(sp_done[7]),
      .errors(sp_errors[7]),
      .reads(sp_reads[7])
  );

  nb_ram_1r1w_agent #(
      .DEPTH(96),
      .WIDTH(256)
  ) u_rf_mshr (
      .clk(clk),
      .seed(seed + 7),
      .start(start),
      .done(rf_done[0]),
      .errors(rf_errors[0]),
      .same_row_hits(rf_same_row[0])
  );
  nb_ram_1r1w_agent #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_rf_wbb (
      .clk(clk),
      .seed(seed + 8),
      .start(start),
      .done(rf_done[1]),
      .errors(rf_errors[1]),
      .same_row_hits(rf_same_row[1])
  );
  nb_ram_1r1w_agent #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_rf_64 (
      .clk(clk),
      .seed(seed + 9),
      .start(start),
      .done(rf_done[2]),
      .errors(rf_errors[2]),
      .same_row_hits(rf_same_row[2])
  );
  nb_ram_1r1w_agent #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_rf_tiles (
      .clk(clk),
      .seed(seed + 10),
      .start(start),
      .done(rf_done[3]),
      .errors(rf_errors[3]),
      .same_row_hits(rf_same_row[3])
  );
  nb_ram_1r1w_agent #(
      .DEPTH(96),
      .WIDTH(1)
  ) u_rf_flops (
      .clk(clk),
      .seed(seed + 11),
      .start(start),
      .done(rf_done[4]),
      .errors(rf_errors[4]),
      .same_row_hits(rf_same_row[4])
  );

  function automatic bit all_done();
    for (int i = 0; i < SP_AGENTS; i++) begin
      if (!sp_done[i]) return 1'b0;
    end
    for (int i = 0; i < RF_AGENTS; i++) begin
      if (!rf_done[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int unsigned errors;
    string reason;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;

    fork
      begin
        while (!all_done()) begin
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

    errors = 0;
    reason = "";
    for (int i = 0; i < SP_AGENTS; i++) begin
      errors += sp_errors[i];
      if (sp_reads[i] < 100) begin
        reason = $sformatf("single-port agent %0d made only %0d reads", i, sp_reads[i]);
      end
    end
    for (int i = 0; i < RF_AGENTS; i++) begin
      errors += rf_errors[i];
      if (rf_same_row[i] < 10) begin
        reason = $sformatf("1R1W agent %0d met only %0d same-row read and write cycles", i, rf_same_row[i]);
      end
    end
    if (errors != 0) begin
      reason = $sformatf("%0d mismatches", errors);
    end
    if (reason != "") begin
      $display("TEST FAILED: %s", reason);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
