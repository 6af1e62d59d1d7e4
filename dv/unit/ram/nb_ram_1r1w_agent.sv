// Random traffic on one nb_ram_1r1w against a plain array model

module nb_ram_1r1w_agent #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic        clk,
    input  int unsigned seed,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned same_row_hits
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  nb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model          [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    int unsigned local_seed;
    errors = 0;
    same_row_hits = 0;
    done = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    expected_valid = 1'b0;
    wait (start);
    local_seed = seed;
    void'($urandom(local_seed));

    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(row);
      wdata = random_word();
      model[row] = wdata;
    end
    @(negedge clk);
    we = 1'b0;

`ifndef SYNTHESIS
    for (int i = 0; i < 8; i++) begin
      int unsigned row;
      logic [WIDTH-1:0] value;
      row   = $urandom_range(DEPTH - 1);
      value = random_word();
      u_ram.bd_write(row, value);
      model[row] = value;
      if (u_ram.bd_read(row) !== value) begin
        errors++;
        $display("%m: backdoor read of row %0d gave %h, expected %h", row, u_ram.bd_read(row), value);
      end
    end
`endif

    // Random traffic, with a read of the row being written in one cycle in
    // four. Such a read returns the old data; a read in any later cycle
    // returns the new data.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_valid && rdata !== expected) begin
        errors++;
        if (errors < 5) begin
          $display("%m: rdata %h, expected %h", rdata, expected);
        end
      end
      re = $urandom_range(3) != 0;
      we = $urandom_range(3) != 0;
      waddr = ADDR_W'($urandom_range(DEPTH - 1));
      raddr = ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(posedge clk);
      if (re) begin
        expected = model[raddr];
        expected_valid = 1'b1;
        if (we && raddr == waddr) begin
          same_row_hits++;
        end
      end
      if (we) begin
        model[waddr] = wdata;
      end
    end
    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    if (expected_valid && rdata !== expected) begin
      errors++;
    end

`ifndef SYNTHESIS
    for (int unsigned row = 0; row < DEPTH; row++) begin
      if (u_ram.bd_read(row) !== model[row]) begin
        errors++;
        if (errors < 5) begin
          $display("%m: row %0d holds %h, expected %h", row, u_ram.bd_read(row), model[row]);
        end
      end
    end
`endif
    done = 1'b1;
  end

endmodule
