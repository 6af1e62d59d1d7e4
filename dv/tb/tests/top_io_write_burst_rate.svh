// Line rate of full-line I/O write bursts on an idle slice

localparam int RATE_MAX_LINES = 16;
localparam int RATE_LINE_LIMIT = 6;
localparam logic [NB_IO_ID_W-1:0] RATE_ID = NB_IO_ID_W'(2);
localparam logic [NB_IO_ID_W-1:0] RATE_PAIR_ID = NB_IO_ID_W'(5);
localparam logic [NB_IO_ID_W-1:0] RATE_READ_ID = NB_IO_ID_W'(9);

// The memory model answers every write a fixed time after its second W beat,
// so the tail behind the last line is the same in the 8- and 16-line runs and
// cancels in their difference.
localparam int RATE_MEM_B_LATENCY = 20;

typedef struct {
  int            ticket;
  int            count;
  longint        posted;
  nb_line_addr_t lines [RATE_MAX_LINES];
  int            sb_ids[RATE_MAX_LINES];
} rate_burst_t;

// Every 64-bit word carries its burst's mark and its own byte address
function automatic void rate_payload(output logic [7:0] payload[$], input nb_addr_t address,
                                     input int lines, input int mark);
  payload.delete();
  for (int word = 0; word < 8 * lines; word++) begin
    logic [63:0] value;
    value = {8'hD7, 8'(mark), 16'(word), 32'(address + nb_addr_t'(8 * word))};
    for (int i = 0; i < 8; i++) payload.push_back(value[8*i+:8]);
  end
endfunction

// Burst of up to 16 lines, told to the scoreboard as io_post does
task automatic rate_post(input nb_addr_t address, input logic [7:0] payload[$], input bit stash,
                         input logic [NB_IO_ID_W-1:0] id, output rate_burst_t burst);
  nb_ref_features_pkg::io_line_op_t ops[$];
  nb_ref_features_pkg::io_payload_ops(address, payload, ops);
  if (ops.size() > RATE_MAX_LINES) tb_fail("rate burst spans more than 16 lines");
  burst.count = ops.size();
  foreach (ops[i]) begin
    burst.lines[i]  = ops[i].line;
    burst.sb_ids[i] = u_l2.u_sb.sb_io_write_begin(ops[i].line, ops[i].data, 64'(ops[i].strb));
  end
  burst.posted = cycle;
  u_io.io_write_post(address, payload.size(), payload, stash, '0, id, 2'b01, burst.ticket);
endtask

// Cycles from queueing the burst to its B
task automatic rate_finish(input rate_burst_t burst, input string what, output longint cycles);
  logic [1:0] resp;
  u_io.io_write_wait(burst.ticket, resp);
  cycles = cycle - burst.posted;
  if (resp != 2'b00) tb_fail($sformatf("%s: BRESP %0d", what, resp));
  for (int i = 0; i < burst.count; i++)
  u_l2.u_sb.sb_io_write_end(burst.lines[i], burst.sb_ids[i]);
  io_writes_done++;
endtask

// One burst from a quiet slice
task automatic rate_timed(input nb_addr_t address, input int lines, input bit stash,
                          input int mark, input string what, output longint cycles);
  logic [7:0] payload[$];
  rate_burst_t burst;
  rate_payload(payload, address, lines, mark);
  wait_quiet();
  rate_post(address, payload, stash, RATE_ID, burst);
  rate_finish(burst, what, cycles);
endtask

// Placement of every line, through the tag backdoor
function automatic void rate_expect_llc(input nb_addr_t address, input int lines,
                                        input bit present, input string what);
  for (int line = 0; line < lines; line++) begin
    nb_addr_t line_address;
    line_address = address + nb_addr_t'(64 * line);
    if ((llc_way_of(line_address) >= 0) != present)
      tb_fail($sformatf("%s: line %h is %s the LLC", what, line_address,
                        present ? "missing from" : "in"));
  end
endfunction

// I/O read of every line, compared byte for byte with what was written
task automatic rate_read_back(input nb_addr_t address, input int lines, input int mark,
                              input string what);
  logic [7:0] expected[$];
  rate_payload(expected, address, lines, mark);
  for (int line = 0; line < lines; line++) begin
    logic [7:0] data[$];
    nb_addr_t line_address;
    line_address = address + nb_addr_t'(64 * line);
    io_read_line_checked(line_address, RATE_READ_ID, data, what);
    for (int index = 0; index < 64; index++)
    if (data[index] !== expected[64*line+index])
      tb_fail($sformatf("%s: byte %0d of line %h reads %h, written %h", what, index,
                        line_address, data[index], expected[64*line+index]));
  end
endtask

function automatic string rate_case_name(input int kind);
  case (kind)
    0: return "to memory";
    1: return "stash hint";
    default: return "LLC hits";
  endcase
endfunction

task automatic top_io_write_burst_rate();
  string misses[$];

  wait_init();
  u_io.io_set_backpressure(0, 0, 0, 0, 0);
  u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
  u_mem.mem_set_write_latency(RATE_MEM_B_LATENCY, RATE_MEM_B_LATENCY);
  $display("write burst rate: memory B %0d cycles after the last W beat, limit %0d cycles per line",
           RATE_MEM_B_LATENCY, RATE_LINE_LIMIT);

  // To memory, stash hint, LLC hits
  for (int kind = 0; kind < 3; kind++) begin
    string name;
    nb_addr_t short_base;
    nb_addr_t long_base;
    longint short_cycles;
    longint long_cycles;
    longint stash_cycles;
    bit stash;

    name = rate_case_name(kind);
    short_base = llc_line(0, 1 + kind, 7);
    long_base = llc_line(32, 1 + kind, 7);
    stash = (kind == 1);

    // The hit case writes without the hint onto lines an earlier stash placed
    if (kind == 2) begin
      rate_timed(short_base, 8, 1'b1, 40, "stash ahead of the 8-line hits", stash_cycles);
      rate_timed(long_base, 16, 1'b1, 41, "stash ahead of the 16-line hits", stash_cycles);
      wait_quiet();
      rate_expect_llc(short_base, 8, 1'b1, "stash ahead of the 8-line hits");
      rate_expect_llc(long_base, 16, 1'b1, "stash ahead of the 16-line hits");
    end

    rate_timed(short_base, 8, stash, 2 * kind, {name, ", 8 lines"}, short_cycles);
    rate_timed(long_base, 16, stash, 2 * kind + 1, {name, ", 16 lines"}, long_cycles);
    wait_quiet();

    $display("write burst rate, %s: 8 lines %0d cycles, 16 lines %0d cycles, %0.2f cycles per extra line",
             name, short_cycles, long_cycles, real'(long_cycles - short_cycles) / 8.0);
    if (long_cycles - short_cycles > longint'(8 * RATE_LINE_LIMIT))
      misses.push_back($sformatf("%s takes %0.2f cycles per extra line, limit %0d", name,
                                 real'(long_cycles - short_cycles) / 8.0, RATE_LINE_LIMIT));

    rate_expect_llc(short_base, 8, kind != 0, {name, ", 8 lines"});
    rate_expect_llc(long_base, 16, kind != 0, {name, ", 16 lines"});
    rate_read_back(short_base, 8, 2 * kind, {name, ", 8 lines"});
    rate_read_back(long_base, 16, 2 * kind + 1, {name, ", 16 lines"});
  end

  // Two 8-line bursts of one AWID, the second AW right behind the first
  begin
    nb_addr_t first_base;
    nb_addr_t second_base;
    logic [7:0] first_payload[$];
    logic [7:0] second_payload[$];
    rate_burst_t first_burst;
    rate_burst_t second_burst;
    longint first_cycles;
    longint both_cycles;
    longint second_cycles;

    first_base = llc_line(0, 4, 7);
    second_base = llc_line(32, 4, 7);
    rate_payload(first_payload, first_base, 8, 8);
    rate_payload(second_payload, second_base, 8, 9);
    wait_quiet();
    rate_post(first_base, first_payload, 1'b0, RATE_PAIR_ID, first_burst);
    rate_post(second_base, second_payload, 1'b0, RATE_PAIR_ID, second_burst);
    rate_finish(first_burst, "same AWID, first burst", first_cycles);
    rate_finish(second_burst, "same AWID, second burst", second_cycles);
    both_cycles = second_cycles + (second_burst.posted - first_burst.posted);
    wait_quiet();

    $display("write burst rate, same AWID: first 8 lines %0d cycles, both bursts %0d cycles, %0.2f cycles per line of the second burst",
             first_cycles, both_cycles, real'(both_cycles - first_cycles) / 8.0);
    if (both_cycles - first_cycles > longint'(8 * RATE_LINE_LIMIT))
      misses.push_back($sformatf("same AWID takes %0.2f cycles per line of the second burst, limit %0d",
                                 real'(both_cycles - first_cycles) / 8.0, RATE_LINE_LIMIT));

    rate_expect_llc(first_base, 8, 1'b0, "same AWID, first burst");
    rate_expect_llc(second_base, 8, 1'b0, "same AWID, second burst");
    rate_read_back(first_base, 8, 8, "same AWID, first burst");
    rate_read_back(second_base, 8, 9, "same AWID, second burst");

    // Core 0 reads the pair back as well, so the end-of-test SF inclusion
    // check has holders to look at
    for (int word = 0; word < 64; word++) begin
      load_expect(0, first_base + nb_addr_t'(8 * word), payload_word(first_payload, 8 * word),
                  "same AWID, core read of the first burst");
      load_expect(0, second_base + nb_addr_t'(8 * word), payload_word(second_payload, 8 * word),
                  "same AWID, core read of the second burst");
    end
  end

  // Every case has run before a slow one fails the test
  if (misses.size() > 0) begin
    string summary;
    summary = misses[0];
    for (int i = 1; i < misses.size(); i++) summary = {summary, "; ", misses[i]};
    tb_fail(summary);
  end
endtask

`NB_TOP_TEST(top_io_write_burst_rate)
