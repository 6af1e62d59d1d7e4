// One-read one-write RAM wrapper over the ASAP7 fakeregfile macros

module nb_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

`ifndef SYNTHESIS

  // Simulation model. The read samples the array before this cycle's write.
  logic [WIDTH-1:0] mem[DEPTH];

  // A plain always block, so that the backdoor may write the array too
  always @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  function automatic logic [WIDTH-1:0] bd_read(int unsigned row);
    if (row >= DEPTH) begin
      $fatal(1, "%m: backdoor read of row %0d beyond %0d", row, DEPTH);
    end
    return mem[ADDR_W'(row)];
  endfunction

  function automatic void bd_write(int unsigned row, logic [WIDTH-1:0] value);
    if (row >= DEPTH) begin
      $fatal(1, "%m: backdoor write of row %0d beyond %0d", row, DEPTH);
    end
    mem[ADDR_W'(row)] = value;
  endfunction

`else

  // Tiling. Arrays up to the flow's inferred-memory limit stay in flops.
  // Larger ones use the smallest register-file macro that holds the depth,
  // with 128-row tiles beyond that.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned MACRO_W = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned PAD_W = COLS * MACRO_W;
  localparam int unsigned ROW_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam int unsigned ADDR_EXT_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

  end else begin : g_macros

    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] tile_rdata[ROW_TILES];
    logic [ADDR_EXT_W-1:0] raddr_ext;
    logic [ADDR_EXT_W-1:0] waddr_ext;
    logic [SEL_W-1:0] raddr_tile;
    logic [SEL_W-1:0] waddr_tile;

    assign wdata_pad = PAD_W'(wdata);
    assign raddr_ext = ADDR_EXT_W'(raddr);
    assign waddr_ext = ADDR_EXT_W'(waddr);

    // The macros hold their output between reads, so only the tile select
    // is registered here.
    if (ROW_TILES > 1) begin : g_tile_sel
      logic [SEL_W-1:0] rd_tile_q;

      assign raddr_tile = SEL_W'(raddr_ext >> TILE_ADDR_W);
      assign waddr_tile = SEL_W'(waddr_ext >> TILE_ADDR_W);

      always_ff @(posedge clk) begin
        if (re) begin
          rd_tile_q <= raddr_tile;
        end
      end

      assign rdata = tile_rdata[rd_tile_q][WIDTH-1:0];
    end else begin : g_one_tile
      assign raddr_tile = '0;
      assign waddr_tile = '0;
      assign rdata = tile_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
      logic tile_ren;
      logic tile_wen;

      assign tile_ren = re && (raddr_tile == SEL_W'(r));
      assign tile_wen = we && (waddr_tile == SEL_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_DEPTH == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rdata[r][c*MACRO_W+:MACRO_W]),
              .wen_in   (tile_wen),
              .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rdata[r][c*MACRO_W+:MACRO_W]),
              .wen_in   (tile_wen),
              .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rdata[r][c*MACRO_W+:MACRO_W]),
              .wen_in   (tile_wen),
              .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
    end

  end

`endif

endmodule
