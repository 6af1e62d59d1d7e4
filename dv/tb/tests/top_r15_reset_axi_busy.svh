// Reset while memory reads and writes and I/O reads and writes are all
// open. Nothing may move during reset, no stale response may appear after
// it, a request presented during the walk is taken in the walk's last cycle,
// and traffic afterwards returns what memory holds.

// Starts core reads, I/O reads, full I/O writes that go to memory and
// partial I/O writes that read memory for their merge, all against a slow
// memory, then asserts rst_n in the first cycle in which memory reads, memory
// writes, I/O reads and I/O writes are all open, and releases it after hold
// cycles
task automatic reset_with_axi_busy(input int region, input logic [7:0] payload[$],
                                   input int hold);
  longint start;
  u_mem.mem_set_read_latency(150, 250);
  u_mem.mem_set_write_latency(150, 250);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_set_interleave(1'b1);
  fork
    begin
      for (int core = 0; core < 16; core++) begin
        fork
          automatic int reader = core;
          if (!raw_core_on || reader != int'(raw_core)) begin
            logic [63:0] unused_value;
            logic unused_poison;
            l2_load(reader, llc_line(160 + reader, 1, region), unused_value, unused_poison);
          end
        join_none
      end
      for (int i = 0; i < 8; i++) begin
        fork
          automatic int index = i;
          begin
            logic [1:0] unused_resp;
            u_io.io_write(llc_line(180 + index, 1, region), 64, payload, 1'b0, 4'd0, 8'(index),
                          2'b01, unused_resp);
          end
          begin
            logic [1:0] unused_resp;
            logic [7:0] unused_data[$];
            logic unused_poison;
            u_io.io_read(llc_line(190 + index, 1, region), 64, 8'(16 + index), 2'b01,
                         unused_data, unused_resp, unused_poison);
          end
          begin
            logic [1:0] unused_resp;
            u_io.io_write(llc_line(170 + index, 1, region) + 8, 24, payload, 1'b0, 4'd0,
                          8'(32 + index), 2'b01, unused_resp);
          end
        join_none
      end
      start = cycle;
      while (!(u_mem.mem_reads_outstanding() > 1 && u_mem.mem_writes_outstanding() > 1 &&
               port_io_reads_open > 1 && port_io_writes_open > 1)) begin
        @(posedge clk);
        if (cycle - start > 3000) tb_fail("window not reached: the AXI ports never got busy");
      end
      disable fork;
    end
  join
  $display("reset with %0d memory reads, %0d memory writes, %0d I/O reads and %0d I/O writes open",
           u_mem.mem_reads_outstanding(), u_mem.mem_writes_outstanding(), port_io_reads_open,
           port_io_writes_open);
  #(CLK_HALF / 2);
  rst_n = 1'b0;
  repeat (hold) @(posedge clk);
  rst_n <= 1'b1;
endtask

task automatic top_r15_reset_axi_busy();
  logic [7:0] payload[$];
  logic [7:0] data[$];
  logic [1:0] resp;
  logic poison;
  logic [31:0] status;
  longint start;
  int request;
  int region;

  wait_init();
  region = 7;
  for (int i = 0; i < 64; i++) payload.push_back(8'(8'hC3 ^ i));

  // Core reads, I/O writes and I/O reads, all waiting on memory
  reset_with_axi_busy(region, payload, 6);

  // A core read and an I/O write wait through the walk
  wait_cycles(3);
  tb_check(!init_done, "walk already over three cycles after reset");
  start = cycle;
  fork
    load_expect(0, llc_line(200, 0, region), memory_word(llc_line(200, 0, region)),
                "read presented during the walk");
    begin
      u_io.io_write(llc_line(201, 0, region), 64, payload, 1'b0, 4'd0, 8'd9, 2'b01, resp);
      tb_check(resp == 2'b00, "I/O write after reset not OKAY");
    end
  join
  request = find_req(0, line_of(llc_line(200, 0, region)), start);
  tb_check(request >= 0 && longint'(req_log[request].cycle) == walk_done_cycle, $sformatf(
           "REQ presented during the walk taken at cycle %0d, walk ended at %0d",
           request >= 0 ? req_log[request].cycle : 0,
           walk_done_cycle
           ));
  reg_read(NB_STATUS, status);
  tb_check(status[STATUS_INIT_DONE], "INIT_DONE not set after the walk");

  // Memory kept what was written before the reset, and new traffic works
  u_io.io_read(llc_line(201, 0, region), 64, 8'd9, 2'b01, data, resp, poison);
  tb_check(resp == 2'b00 && !poison && data == payload, "I/O read after reset differs");
  for (int i = 0; i < 8; i++) begin
    nb_addr_t address;
    address = llc_line(180 + i, 1, region);
    load_expect(i, address, memory_word(address), "line written by I/O before the reset");
  end
  wait_quiet();
endtask

`NB_TOP_TEST(top_r15_reset_axi_busy)
