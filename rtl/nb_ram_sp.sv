// Single-port RAM wrapper over the ASAP7 fakeram macros

module nb_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

`ifndef SYNTHESIS

  // Simulation model
  logic [WIDTH-1:0] mem[DEPTH];

  // A plain always block, so that the backdoor may write the array too
  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
    if (en && !we) begin
      rdata <= mem[addr];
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
  // Larger ones are cut into depth tiles of 64, 128 or 256 rows, each a row
  // of wide macros followed by narrow ones for the remaining bits.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;
  localparam int unsigned TILE_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned WIDE_W = (TILE_DEPTH == 128) ? 64 : 256;
  localparam int unsigned NARROW_W = (TILE_DEPTH == 64) ? 28 : (TILE_DEPTH == 128) ? 64 : 32;
  localparam int unsigned WIDE_COLS = (TILE_DEPTH == 128) ? 0 : WIDTH / WIDE_W;
  localparam int unsigned REST_W = WIDTH - WIDE_COLS * WIDE_W;
  localparam int unsigned NARROW_COLS = (REST_W + NARROW_W - 1) / NARROW_W;
  localparam int unsigned PAD_W = WIDE_COLS * WIDE_W + NARROW_COLS * NARROW_W;
  localparam int unsigned ROW_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam int unsigned ADDR_EXT_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] tile_rdata[ROW_TILES];
    logic [ADDR_EXT_W-1:0] addr_ext;
    logic [TILE_ADDR_W-1:0] addr_low;
    logic [SEL_W-1:0] addr_tile;

    assign wdata_pad = PAD_W'(wdata);
    assign addr_ext  = ADDR_EXT_W'(addr);
    assign addr_low  = addr_ext[TILE_ADDR_W-1:0];

    // The macros hold their output between reads, so only the tile select
    // is registered here.
    if (ROW_TILES > 1) begin : g_tile_sel
      logic [SEL_W-1:0] rd_tile_q;

      assign addr_tile = SEL_W'(addr_ext >> TILE_ADDR_W);

      always_ff @(posedge clk) begin
        if (en && !we) begin
          rd_tile_q <= addr_tile;
        end
      end

      assign rdata = tile_rdata[rd_tile_q][WIDTH-1:0];
    end else begin : g_one_tile
      assign addr_tile = '0;
      assign rdata = tile_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
      logic tile_en;

      assign tile_en = en && (addr_tile == SEL_W'(r));

      for (genvar c = 0; c < WIDE_COLS; c++) begin : g_wide
        if (TILE_DEPTH == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[c*WIDE_W+:WIDE_W]),
              .rd_out (tile_rdata[r][c*WIDE_W+:WIDE_W])
          );
        end else begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[c*WIDE_W+:WIDE_W]),
              .rd_out (tile_rdata[r][c*WIDE_W+:WIDE_W])
          );
        end
      end

      for (genvar c = 0; c < NARROW_COLS; c++) begin : g_narrow
        localparam int unsigned LSB = WIDE_COLS * WIDE_W + c * NARROW_W;
        if (TILE_DEPTH == 256) begin : g_256
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[LSB+:NARROW_W]),
              .rd_out (tile_rdata[r][LSB+:NARROW_W])
          );
        end else if (TILE_DEPTH == 128) begin : g_128
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[LSB+:NARROW_W]),
              .rd_out (tile_rdata[r][LSB+:NARROW_W])
          );
        end else begin : g_64
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[LSB+:NARROW_W]),
              .rd_out (tile_rdata[r][LSB+:NARROW_W])
          );
        end
      end
    end

  end

`endif

endmodule
