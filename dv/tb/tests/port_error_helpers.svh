// Helpers for the memory-port, protocol-error, reset and backpressure tests

`ifndef NB_PORT_ERROR_HELPERS_SVH
`define NB_PORT_ERROR_HELPERS_SVH

localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_AXI_WRITE_REG = 12'h21C;
localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_PROTOCOL_REG = 12'h220;
localparam logic [NB_APB_ADDR_W-1:0] NB_MEM_CAPS_REG = 12'h300;
localparam logic [NB_APB_ADDR_W-1:0] NB_MSHR_CAPS_REG = 12'h304;

localparam int IRQ_AXI_WRITE = 4;
localparam int IRQ_PROTOCOL = 5;

localparam int ERR_KIND_AXI_READ = 6;
localparam int ERR_KIND_AXI_WRITE = 7;
localparam int ERR_KIND_PROTOCOL = 8;

localparam logic [1:0] AXI_SLVERR = 2'b10;
localparam logic [1:0] AXI_DECERR = 2'b11;

// Deviations from the specification are collected and the test fails on
// them at its end, after the flush comparison has run, so that the first one
// does not hide the others
string spec_mismatches[$];

function automatic void spec_check(input bit condition, input string what);
  if (condition) return;
  $display("[%0t] SPEC MISMATCH %s", $time, what);
  spec_mismatches.push_back(what);
endfunction

task automatic spec_verdict();
  if (spec_mismatches.size() == 0) return;
  final_flush_compare();
  foreach (spec_mismatches[i]) $display("mismatch %0d: %s", i + 1, spec_mismatches[i]);
  tb_fail($sformatf("%0d deviations from the specification, the first: %s",
                    spec_mismatches.size(), spec_mismatches[0]));
endtask

// First-error record of an error that carries a line address or none. The
// memory-port and protocol kinds fill no bank, row or way.
task automatic first_error_line_expect(input int kind, input bit has_address,
                                       input nb_addr_t address, input string what);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] want_info;
  logic [31:0] want_low;
  logic [31:0] want_high;
  want_info = {1'b1, has_address, 26'd0, 4'(kind)};
  want_low  = has_address ? {address[31:6], 6'd0} : 32'd0;
  want_high = has_address ? {16'd0, address[47:32]} : 32'd0;
  reg_read(NB_ERR_FIRST_INFO_REG, info);
  reg_read(NB_ERR_FIRST_ADDR_LO, low);
  reg_read(NB_ERR_FIRST_ADDR_HI, high);
  spec_check(info == want_info && low == want_low && high == want_high,
             $sformatf("%s: first-error record INFO %h ADDR_HI %h ADDR_LO %h, expected %h %h %h",
                       what, info, high, low, want_info, want_high, want_low));
endtask

task automatic error_count_expect(input logic [NB_APB_ADDR_W-1:0] register, input int expected,
                                  input string what);
  logic [31:0] value;
  reg_read(register, value);
  spec_check(int'(value) == expected,
             $sformatf("%s: error counter %h reads %0d, expected %0d", what, register, value,
                       expected));
endtask

// The status bit is set and, being enabled, drives slice_irq. Clearing it
// through W1C must drop slice_irq again when no other enabled bit is set.
task automatic irq_expect_and_clear(input int bit_index, input string what);
  logic [31:0] status;
  logic [31:0] enable;
  reg_read(NB_IRQ_STATUS, status);
  reg_read(NB_IRQ_ENABLE, enable);
  spec_check(status[bit_index], $sformatf("%s: NB_IRQ_STATUS %h without bit %0d", what, status,
                                          bit_index));
  spec_check(!enable[bit_index] || slice_irq, $sformatf("%s: status bit %0d enabled, slice_irq low",
                                                        what, bit_index));
  reg_write(NB_IRQ_STATUS, 32'(1) << bit_index);
  reg_read(NB_IRQ_STATUS, status);
  spec_check(!status[bit_index], $sformatf("%s: bit %0d still set after its W1C write", what,
                                           bit_index));
  spec_check(slice_irq == ((status & enable) != 0),
             $sformatf("%s: slice_irq %0d with status %h and enable %h", what, slice_irq, status,
                       enable));
endtask

task automatic irq_expect_clear(input int bit_index, input string what);
  logic [31:0] status;
  reg_read(NB_IRQ_STATUS, status);
  spec_check(!status[bit_index], $sformatf("%s: NB_IRQ_STATUS %h has bit %0d set", what, status,
                                           bit_index));
endtask

// Memory B responses after a cycle to AWs of one line, with their codes
function automatic int mem_b_codes(input nb_line_addr_t line, input longint after,
                                   output logic [1:0] codes[$]);
  codes.delete();
  foreach (mem_aw_log[i]) begin
    if (longint'(mem_aw_log[i].cycle) < after || mem_aw_log[i].line != line) continue;
    foreach (mem_b_log[j]) begin
      if (mem_b_log[j].cycle > mem_aw_log[i].cycle && mem_b_log[j].id == mem_aw_log[i].id) begin
        codes.push_back(mem_b_log[j].resp);
        break;
      end
    end
  end
  return codes.size();
endfunction

// Waits until every write of a line made since a cycle has its B
task automatic wait_line_written(input nb_line_addr_t line, input longint after,
                                 input string what);
  int waited;
  waited = 0;
  while (count_mem(1'b1, line, after) == 0 || u_mem.mem_write_pending(line)) begin
    @(posedge clk);
    waited++;
    if (waited > 20000) tb_fail($sformatf("%s: the memory write of %h never finished", what, line));
  end
endtask

// Handshakes on the I/O port, counted from the ports, with the first of each
// kind after the latest end of reset
int     port_io_reads_open = 0;
int     port_io_writes_open = 0;
longint port_first_io_aw = -1;
longint port_first_io_w = -1;
longint port_first_io_ar = -1;

always @(posedge clk) begin
  if (!rst_n) begin
    port_io_reads_open  <= 0;
    port_io_writes_open <= 0;
    port_first_io_aw    <= -1;
    port_first_io_w     <= -1;
    port_first_io_ar    <= -1;
  end else begin
    port_io_writes_open <= port_io_writes_open + int'(io_slice_awvalid && slice_io_awready) -
        int'(slice_io_bvalid && io_slice_bready);
    port_io_reads_open <= port_io_reads_open + int'(io_slice_arvalid && slice_io_arready) -
        int'(slice_io_rvalid && io_slice_rready && slice_io_rlast);
    if (io_slice_awvalid && slice_io_awready && port_first_io_aw < 0) port_first_io_aw <= cycle;
    if (io_slice_wvalid && slice_io_wready && port_first_io_w < 0) port_first_io_w <= cycle;
    if (io_slice_arvalid && slice_io_arready && port_first_io_ar < 0) port_first_io_ar <= cycle;
  end
end

// Cycles in which a valid waits on a low ready, the longest such run and
// the transfers that came after two or more of them (the cover points' form)
localparam int HOLD_ACK = 0;
localparam int HOLD_MEM_B = 1;
localparam int HOLD_IO_AR = 2;
localparam int HOLD_CHANNELS = 3;

longint hold_cycles   [HOLD_CHANNELS];
longint hold_longest  [HOLD_CHANNELS];
longint hold_run      [HOLD_CHANNELS];
longint hold_transfers[HOLD_CHANNELS];
bit     hold_counting = 1'b0;

function automatic void hold_step(input int channel, input logic valid, input logic ready);
  if (valid && !ready) begin
    hold_cycles[channel]++;
    hold_run[channel]++;
    if (hold_run[channel] > hold_longest[channel]) hold_longest[channel] = hold_run[channel];
  end else begin
    if (valid && ready && hold_run[channel] >= 2) hold_transfers[channel]++;
    hold_run[channel] = 0;
  end
endfunction

function automatic void hold_clear();
  for (int channel = 0; channel < HOLD_CHANNELS; channel++) begin
    hold_cycles[channel]    = 0;
    hold_longest[channel]   = 0;
    hold_run[channel]       = 0;
    hold_transfers[channel] = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int channel = 0; channel < HOLD_CHANNELS; channel++) hold_run[channel] = 0;
  end else if (hold_counting) begin
    hold_step(HOLD_ACK, l2_slice_ack_valid, slice_l2_ack_ready);
    hold_step(HOLD_MEM_B, mem_slice_bvalid, slice_mem_bready);
    hold_step(HOLD_IO_AR, io_slice_arvalid, slice_io_arready);
  end
end

function automatic string hold_text(input int channel);
  return $sformatf("%0d held cycles, longest run %0d, %0d transfers after two or more",
                   hold_cycles[channel], hold_longest[channel], hold_transfers[channel]);
endfunction

`endif
