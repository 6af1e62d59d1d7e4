// Random traffic on one nb_ram_sp or nb_ram_sp_staged against a plain array model

module nb_ram_sp_agent #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000,
    parameter bit          STAGED = 1'b0
) (
    input  logic        clk,
    input  int unsigned seed,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LATENCY = STAGED ? 3 : 1;

  logic              rst_n;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  if (STAGED) begin : g_ram
    nb_ram_sp_staged #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_ram
    nb_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  logic [WIDTH-1:0] model          [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;

  // Reads on their way through the RAM, youngest first
  logic [WIDTH-1:0] pending_value  [LATENCY];
  bit               pending_valid  [LATENCY];

`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] bd_read(int unsigned row);
    return g_ram.u_ram.bd_read(row);
  endfunction

  function automatic void bd_write(int unsigned row, logic [WIDTH-1:0] value);
    g_ram.u_ram.bd_write(row, value);
  endfunction
`endif

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  task automatic check_hold(string where);
    if (expected_valid && rdata !== expected) begin
      errors++;
      if (errors < 5) begin
        $display("%m: %s: rdata %h, expected %h", where, rdata, expected);
      end
    end
  endtask

  initial begin
    int unsigned local_seed;
    errors = 0;
    reads = 0;
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected_valid = 1'b0;
    pending_valid = '{default: 1'b0};
    rst_n = 1'b0;
    wait (start);
    @(negedge clk);
    rst_n = 1'b1;
    local_seed = seed;
    void'($urandom(local_seed));

    // Fill every row through the port so the model and RAM agree
    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(row);
      wdata = random_word();
      model[row] = wdata;
    end
    @(negedge clk);
    en = 1'b0;
    repeat (LATENCY) @(negedge clk);

`ifndef SYNTHESIS
    // Backdoor write, then read it through the port and the backdoor
    for (int i = 0; i < 8; i++) begin
      int unsigned row;
      logic [WIDTH-1:0] value;
      row   = $urandom_range(DEPTH - 1);
      value = random_word();
      bd_write(row, value);
      model[row] = value;
      if (bd_read(row) !== value) begin
        errors++;
        $display("%m: backdoor read of row %0d gave %h, expected %h", row, bd_read(row), value);
      end
    end
`endif

    // Random traffic. rdata must show the row read last, from LATENCY
    // cycles after that read until the next read returns, whatever writes
    // happen between.
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_hold("hold");
      en = $urandom_range(3) != 0;
      we = 1'($urandom_range(1));
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(posedge clk);
      pending_valid[0] = en && !we;
      pending_value[0] = model[addr];
      if (pending_valid[LATENCY-1]) begin
        expected = pending_value[LATENCY-1];
        expected_valid = 1'b1;
        reads++;
      end
      for (int k = LATENCY - 1; k > 0; k--) begin
        pending_valid[k] = pending_valid[k-1];
        pending_value[k] = pending_value[k-1];
      end
      pending_valid[0] = 1'b0;
      if (en && we) begin
        model[addr] = wdata;
      end
    end
    @(negedge clk);
    check_hold("final");
    en = 1'b0;
    repeat (LATENCY) @(negedge clk);

`ifndef SYNTHESIS
    for (int unsigned row = 0; row < DEPTH; row++) begin
      if (bd_read(row) !== model[row]) begin
        errors++;
        if (errors < 5) begin
          $display("%m: row %0d holds %h, expected %h", row, bd_read(row), model[row]);
        end
      end
    end
`endif
    done = 1'b1;
  end

endmodule
