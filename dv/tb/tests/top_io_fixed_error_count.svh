// Three FIXED bursts on the I/O slave: an AW and an AR taken in one cycle and
// a second AR in the next. Each gets SLVERR and adds one to NB_ERR_IO.

task automatic top_io_fixed_error_count();
  localparam int IrqIo = 6;
  nb_addr_t write_target;
  nb_addr_t read_targets[2];
  logic [7:0] payload[$];
  logic [7:0] seen[$];
  logic [1:0] resp;
  logic poison;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] irq;
  longint aw_cycles[$];
  longint ar_cycles[$];
  longint start;
  int write_ticket;
  int read_tickets[2];
  bit stop_watch;

  wait_init();
  write_target    = llc_line(50, 7);
  read_targets[0] = llc_line(51, 7);
  read_targets[1] = llc_line(52, 7);
  reg_write(NB_IRQ_STATUS, 32'(1) << IrqIo);
  reg_read(NB_ERR_IO_REG, count_before);
  wait_cycles(10);

  // Post the three bursts in one time step, so the master presents AW and
  // the first AR on the same edge and the second AR right behind it
  for (int i = 0; i < 64; i++) payload.push_back(8'(8'h5A ^ i));
  start = cycle;
  stop_watch = 1'b0;
  fork
    begin
      u_io.io_write_post(write_target, 64, payload, 1'b0, 4'd0, 8'd20, 2'b00, write_ticket);
      u_io.io_read_post(read_targets[0], 64, 8'd21, 2'b00, read_tickets[0]);
      u_io.io_read_post(read_targets[1], 64, 8'd22, 2'b00, read_tickets[1]);
      u_io.io_write_wait(write_ticket, resp);
      tb_check(resp == 2'b10, $sformatf("FIXED write answered BRESP %0d, expected SLVERR", resp));
      for (int r = 0; r < 2; r++) begin
        u_io.io_read_wait(read_tickets[r], read_targets[r], 64, 2'b00, seen, resp, poison);
        tb_check(resp == 2'b10, $sformatf("FIXED read %0d answered RRESP %0d, expected SLVERR", r,
                                          resp));
        tb_check(!poison, $sformatf("FIXED read %0d returned RUSER set", r));
        tb_check(seen.size() == 64, $sformatf("FIXED read %0d returned %0d bytes", r, seen.size()));
        foreach (seen[i])
          if (seen[i] != 8'h00)
            tb_fail($sformatf("FIXED read %0d byte %0d is %h, expected zero", r, i, seen[i]));
      end
      stop_watch = 1'b1;
    end
    begin
      // Handshakes seen from the ports, sampled between edges
      while (!stop_watch) begin
        @(negedge clk);
        if (io_slice_awvalid && slice_io_awready) aw_cycles.push_back(cycle);
        if (io_slice_arvalid && slice_io_arready) ar_cycles.push_back(cycle);
      end
    end
  join

  $display("AW taken in cycle %0d, ARs in cycles %0d and %0d", aw_cycles[0], ar_cycles[0],
           ar_cycles[1]);
  tb_check(aw_cycles.size() == 1 && ar_cycles.size() == 2,
           $sformatf("%0d AW and %0d AR handshakes for one write and two reads", aw_cycles.size(),
                     ar_cycles.size()));
  tb_check(aw_cycles[0] == ar_cycles[0] && ar_cycles[1] == ar_cycles[0] + 1,
           $sformatf("window not reached: AW in cycle %0d, ARs in cycles %0d and %0d",
                     aw_cycles[0], ar_cycles[0], ar_cycles[1]));

  // Nothing else happens
  wait_cycles(20);
  tb_check(count_mem(1'b1, line_of(write_target), start) == 0, "FIXED write reached memory");
  for (int r = 0; r < 2; r++)
    tb_check(count_mem(1'b0, line_of(read_targets[r]), start) == 0,
             $sformatf("FIXED read %0d read memory", r));
  tb_check(snp_log.size() == 0 || longint'(snp_log[$].cycle) < start, "error bursts sent snoops");

  reg_read(NB_ERR_IO_REG, count_after);
  reg_read(NB_IRQ_STATUS, irq);
  tb_check(irq[IrqIo], "IO interrupt status bit not set by the error bursts");
  tb_check(count_after - count_before == 32'd3,
           $sformatf("NB_ERR_IO rose by %0d for three error bursts, expected 3",
                     count_after - count_before));
endtask

`NB_TOP_TEST(top_io_fixed_error_count)
