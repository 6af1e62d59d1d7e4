// With IO_CAP lowered to two, four I/O streams keep the slave at its cap, and
// it must never hold a third line operation. The occupancy is read from the
// slot counter the I/O checker also watches.

task automatic top_io_cap();
  localparam logic [NB_APB_ADDR_W-1:0] MshrCapsAddress = 'h304;
  localparam int Cap = 2;
  logic [31:0] caps;
  nb_addr_t base;
  int at_cap_cycles;
  int over_cap_cycles;
  bit streams_done;

  wait_init();
  base = llc_line(64, 0, 11);
  u_mem.mem_set_read_latency(30, 140);
  u_mem.mem_set_write_latency(4, 90);

  reg_read(MshrCapsAddress, caps);
  reg_write(MshrCapsAddress, (caps & ~32'h3F) | 32'(Cap));

  fork
    while (!streams_done) begin
      @(posedge clk);
      if (u_dut.u_io.u_slots.used_q == Cap) at_cap_cycles++;
      if (u_dut.u_io.u_slots.used_q > Cap) over_cap_cycles++;
    end
  join_none

  fork
    io_random_stream(0, 40, base, 24, random_state(300));
    io_random_stream(1, 40, base, 24, random_state(301));
    io_random_stream(2, 40, base, 24, random_state(302));
    io_random_stream(3, 40, base, 24, random_state(303));
  join
  streams_done = 1'b1;
  wait fork;
  wait_quiet();

  $display("I/O cap %0d: %0d cycles at the cap, %0d above it, %0d writes, %0d reads", Cap,
           at_cap_cycles, over_cap_cycles, u_io.aw_handshakes, u_io.ar_handshakes);
  tb_check(at_cap_cycles > 0, "the I/O slave never reached its cap");
  tb_check(over_cap_cycles == 0, $sformatf("the I/O slave held more than %0d line operations", Cap));
  reg_write(MshrCapsAddress, caps);
endtask

`NB_TOP_TEST(top_io_cap)
