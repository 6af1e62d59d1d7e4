// Single-port RAM with registered macro inputs and read data, for deep arrays
//
// The array is cut into groups of GROUP_ROWS rows, each an nb_ram_sp of its
// own. Every group keeps its own registered copy of the enable, address and
// write data, and registers its read data, so no net reaches more than one
// group's macros and the read mux is split in two halves. A read returns its
// row three cycles after the request (input register, macro, group output
// register), and rdata holds it until the next read returns.

module nb_ram_sp_staged #(
    parameter int unsigned DEPTH      = 2048,
    parameter int unsigned WIDTH      = 288,
    parameter int unsigned GROUP_ROWS = 2048
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifndef SYNTHESIS

  // Simulation model
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [ WIDTH-1:0] mem         [DEPTH];

  logic              en_q;
  logic              we_q;
  logic [ADDR_W-1:0] addr_q;
  logic [ WIDTH-1:0] wdata_q;
  logic              read_q;
  logic [ WIDTH-1:0] read_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q   <= 1'b0;
      read_q <= 1'b0;
    end else begin
      en_q   <= en;
      read_q <= en_q && !we_q;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      we_q    <= we;
      addr_q  <= addr;
      wdata_q <= wdata;
    end
    if (read_q) begin
      rdata <= read_data_q;
    end
  end

  // A plain always block, so that the backdoor may write the array too
  always @(posedge clk) begin
    if (en_q && we_q) begin
      mem[addr_q] <= wdata_q;
    end
    if (en_q && !we_q) begin
      read_data_q <= mem[addr_q];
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

  localparam int unsigned GROUP_DEPTH = (DEPTH < GROUP_ROWS) ? DEPTH : GROUP_ROWS;
  localparam int unsigned GROUP_ADDR_W = $clog2(GROUP_DEPTH);
  localparam int unsigned GROUPS = (DEPTH + GROUP_DEPTH - 1) / GROUP_DEPTH;
  localparam int unsigned SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [SEL_W-1:0] addr_group;
  logic [WIDTH-1:0] group_rdata_q[GROUPS];

  if (GROUPS > 1) begin : g_group_sel
    assign addr_group = SEL_W'(addr >> GROUP_ADDR_W);
  end else begin : g_one_group
    assign addr_group = '0;
  end

  // Group of the read in each stage, for the final mux
  logic             read_input_q;
  logic             read_macro_q;
  logic [SEL_W-1:0] sel_input_q;
  logic [SEL_W-1:0] sel_macro_q;
  logic [SEL_W-1:0] sel_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_input_q <= 1'b0;
      read_macro_q <= 1'b0;
    end else begin
      read_input_q <= en && !we;
      read_macro_q <= read_input_q;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      sel_input_q <= addr_group;
    end
    if (read_input_q) begin
      sel_macro_q <= sel_input_q;
    end
    if (read_macro_q) begin
      sel_out_q <= sel_macro_q;
    end
  end

  assign rdata = group_rdata_q[sel_out_q];

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic                    hit;
    logic                    en_q;
    logic                    we_q;
    logic [GROUP_ADDR_W-1:0] addr_q;
    logic [       WIDTH-1:0] wdata_q;
    logic [       WIDTH-1:0] ram_rdata;

    assign hit = en && (addr_group == SEL_W'(g));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        en_q <= 1'b0;
      end else begin
        en_q <= hit;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        we_q   <= we;
        addr_q <= GROUP_ADDR_W'(addr);
      end
      if (hit && we) begin
        wdata_q <= wdata;
      end
      if (read_macro_q && sel_macro_q == SEL_W'(g)) begin
        group_rdata_q[g] <= ram_rdata;
      end
    end

    nb_ram_sp #(
        .DEPTH(GROUP_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en_q),
        .we   (we_q),
        .addr (addr_q),
        .wdata(wdata_q),
        .rdata(ram_rdata)
    );
  end

`endif

endmodule
