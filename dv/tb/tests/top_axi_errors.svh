// AXI write errors (SLVERR and DECERR on B) and read errors (on R) on the
// memory port while twelve cores run checked traffic on other lines, and an
// error B followed at once by another

// A line whose write to memory failed keeps the value memory had before, and
// that is what every later read must return
task automatic axi_write_lost(input nb_addr_t address, input longint start,
                              input logic [NB_BEATS-1:0][NB_DATA_W-1:0] before_data,
                              input logic [NB_BEATS-1:0] before_poison, input logic [1:0] code,
                              input int expected_errors, input string what);
  logic [NB_BEATS-1:0][NB_DATA_W-1:0] after_data;
  logic [NB_BEATS-1:0] after_poison;
  logic [1:0] codes[$];

  wait_line_written(line_of(address), start, what);
  void'(mem_b_codes(line_of(address), start, codes));
  spec_check(codes.size() == 1 && codes[0] == code,
             $sformatf("%s: %0d memory writes of %h with responses %p, expected one with %0d",
                       what, codes.size(), address, codes, code));
  u_mem.mem_read_line(line_of(address), after_data, after_poison);
  tb_check(after_data == before_data && after_poison == before_poison,
           $sformatf("%s: memory model stored the data of a failed write", what));
  u_l2.u_sb.sb_set_golden_line(line_of(address), before_data, before_poison);
  error_count_expect(NB_ERR_AXI_WRITE_REG, expected_errors, what);
  irq_expect_and_clear(IRQ_AXI_WRITE, what);
  first_error_line_expect(ERR_KIND_AXI_WRITE, 1'b1, address, what);
  clear_first_error();
endtask

task automatic wait_until_write_pending(input nb_line_addr_t line, input string what);
  int waited;
  waited = 0;
  while (!u_mem.mem_write_pending(line)) begin
    @(posedge clk);
    waited++;
    if (waited > 20000) tb_fail($sformatf("%s: no memory write of %h", what, line));
  end
endtask

task automatic axi_read_failed(input nb_addr_t address, input int expected_errors,
                               input string what);
  error_count_expect(NB_ERR_AXI_READ, expected_errors, what);
  irq_expect_and_clear(IRQ_AXI_READ, what);
  first_error_line_expect(ERR_KIND_AXI_READ, 1'b1, address, what);
  clear_first_error();
endtask

task automatic top_axi_errors();
  int sets[$];
  int region;
  int write_errors;
  int read_error_beats;
  logic [7:0] payload[$];

  wait_init();
  region = 13;
  // Poison is the expected answer of a failed read
  u_l2.l2_set_poison_allowed(1'b1);
  reg_write(NB_IRQ_ENABLE, (32'(1) << IRQ_AXI_READ) | (32'(1) << IRQ_AXI_WRITE));
  clear_first_error();
  sets = '{48, 49, 50, 51};
  owner_setup(sets, 12, 14);
  l2_set_capacity(8);
  u_mem.mem_set_read_latency(20, 90);
  u_mem.mem_set_write_latency(10, 60);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_set_backpressure(10, 10, 10, 10, 10);
  write_errors = 0;
  read_error_beats = 0;
  for (int i = 0; i < 64; i++) payload.push_back(8'(8'h5A + 3 * i));

  fork
    begin
      for (int core = 0; core < 12; core++) begin
        fork
          automatic int worker = core;
          owner_traffic(worker, 150, 40, 700 + worker);
        join_none
      end
      wait fork;
    end

    begin
      // SLVERR on a dirty WriteBack that bypasses the LLC, because its
      // partition has an empty way mask
      begin
        nb_addr_t address;
        logic [NB_BEATS-1:0][NB_DATA_W-1:0] before_data;
        logic [NB_BEATS-1:0] before_poison;
        longint start;
        address = llc_line(100, 1, region);
        set_partition(3, 16'h0000, 16'hFFFF);
        u_l2.l2_set_partition(12, 4'd3);
        u_mem.mem_read_line(line_of(address), before_data, before_poison);
        u_mem.mem_inject_write_error_resp(line_of(address), AXI_SLVERR);
        start = cycle;
        l2_store(12, address, store_value(12, 1, address));
        evict_wait(12, address);
        u_l2.l2_set_partition(12, 4'd0);
        write_errors++;
        axi_write_lost(address, start, before_data, before_poison, AXI_SLVERR, write_errors,
                       "SLVERR on a bypassed WriteBack");
        spec_check(llc_way_of(address) < 0, "bypassed WriteBack left a copy in the LLC");
        load_expect(13, address, before_data[0][63:0], "line whose WriteBack got SLVERR");
        u_mem.mem_inject_write_error(line_of(address), 1'b0);
      end

      // DECERR on an I/O write without the stash hint, which goes to memory.
      // The I/O master's B is OKAY, because the data was handed to the memory
      // port.
      begin
        nb_addr_t address;
        logic [NB_BEATS-1:0][NB_DATA_W-1:0] before_data;
        logic [NB_BEATS-1:0] before_poison;
        longint start;
        address = llc_line(101, 1, region);
        u_mem.mem_read_line(line_of(address), before_data, before_poison);
        u_mem.mem_inject_write_error_resp(line_of(address), AXI_DECERR);
        start = cycle;
        io_write_checked(address, payload, 1'b0, 4'd0, 8'd3, "I/O write whose memory write fails");
        write_errors++;
        axi_write_lost(address, start, before_data, before_poison, AXI_DECERR, write_errors,
                       "DECERR on an I/O write to memory");
        load_expect(13, address + 8, before_data[0][127:64], "line whose I/O write got DECERR");
        u_mem.mem_inject_write_error(line_of(address), 1'b0);
      end

      // SLVERR and DECERR on R: both beats come back poisoned
      for (int kind = 0; kind < 2; kind++) begin
        nb_addr_t address;
        string what;
        what = kind == 0 ? "SLVERR on R" : "DECERR on R";
        address = llc_line(103 + kind, 1, region);
        u_mem.mem_inject_read_error_resp(line_of(address), kind == 0 ? AXI_SLVERR : AXI_DECERR);
        scoreboard_add_poison(address, 2'b11);
        expect_poison(13 + kind, address, 1'b1, {what, ", beat 0"});
        expect_poison(13 + kind, address + 32, 1'b1, {what, ", beat 1"});
        u_mem.mem_inject_read_error(line_of(address), 1'b0);
        read_error_beats += 2;
        axi_read_failed(address, read_error_beats, what);
      end

      // A coherent I/O read of a line whose memory read fails returns poison
      // with RRESP OKAY
      begin
        nb_addr_t address;
        logic [7:0] data[$];
        logic [1:0] resp;
        logic poison;
        address = llc_line(105, 1, region);
        u_mem.mem_inject_read_error_resp(line_of(address), AXI_DECERR);
        u_io.io_read(address, 64, 8'd4, 2'b01, data, resp, poison);
        u_mem.mem_inject_read_error(line_of(address), 1'b0);
        spec_check(resp == 2'b00 && poison, $sformatf(
                   "I/O read over a failed memory read: RRESP %0d poison %0d", resp, poison));
        read_error_beats += 2;
        axi_read_failed(address, read_error_beats, "DECERR on R under an I/O read");
      end
    end
  join

  // SLVERR on a write of the full flush, once the traffic has stopped so
  // that the flush helper can check for outstanding writes. The flush still
  // ends.
  begin
    nb_addr_t address;
    logic [NB_BEATS-1:0][NB_DATA_W-1:0] before_data;
    logic [NB_BEATS-1:0] before_poison;
    nb_llc_entry_t entry;
    int way;
    longint start;
    address = llc_line(102, 1, region);
    l2_store(14, address, store_value(14, 1, address));
    evict_wait(14, address);
    tb_check(llc_entry_of(address, entry, way) && entry.dirty,
             "the dirty WriteBack did not allocate into the LLC");
    u_mem.mem_read_line(line_of(address), before_data, before_poison);
    u_mem.mem_inject_write_error_resp(line_of(address), AXI_SLVERR);
    start = cycle;
    full_flush();
    write_errors++;
    axi_write_lost(address, start, before_data, before_poison, AXI_SLVERR, write_errors,
                   "SLVERR on a full-flush write");
    load_expect(13, address, before_data[0][63:0], "line whose flush write got SLVERR");
    u_mem.mem_inject_write_error(line_of(address), 1'b0);
  end

  // SLVERR on a B that memory answers at once with the B of another write.
  // The error goes to the error log on its own line, so BREADY stays high
  // and the second B is taken without waiting. Both writes are bypassed
  // WriteBacks, held until both are due and then answered in order.
  begin
    nb_addr_t failing;
    nb_addr_t other;
    logic [NB_BEATS-1:0][NB_DATA_W-1:0] before_data;
    logic [NB_BEATS-1:0] before_poison;
    longint start;
    failing = llc_line(106, 1, region);
    other   = llc_line(107, 1, region);
    while (u_mem.mem_writes_outstanding() != 0) @(posedge clk);
    u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
    u_mem.mem_set_reorder(1'b0);
    u_mem.mem_read_line(line_of(failing), before_data, before_poison);
    u_mem.mem_inject_write_error_resp(line_of(failing), AXI_SLVERR);
    set_partition(3, 16'h0000, 16'hFFFF);
    u_l2.l2_set_partition(12, 4'd3);
    l2_store(12, failing, store_value(12, 2, failing));
    l2_store(12, other, store_value(12, 3, other));
    u_mem.mem_hold_b(1'b1);
    start = cycle;

    // The writes reach memory in this order while B is held
    fork
      l2_evict(12, failing);
    join_none
    wait_until_write_pending(line_of(failing), "bypassed WriteBack with SLVERR");
    wait_cycles(100);
    fork
      l2_evict(12, other);
    join_none
    wait_until_write_pending(line_of(other), "bypassed WriteBack after it");
    wait_cycles(100);

    hold_clear();
    hold_counting = 1'b1;
    u_mem.mem_hold_b(1'b0);
    write_errors++;
    axi_write_lost(failing, start, before_data, before_poison, AXI_SLVERR, write_errors,
                   "SLVERR on the first B of a pair");
    wait_line_written(line_of(other), start, "second write of the B pair");
    wait fork;
    hold_counting = 1'b0;
    $display("BREADY after the SLVERR: %s", hold_text(HOLD_MEM_B));
    tb_check(hold_cycles[HOLD_MEM_B] == 0,
             $sformatf("B waited on BREADY after the SLVERR: %s", hold_text(HOLD_MEM_B)));
    tb_check(mem_b_log.size() >= 2 && mem_b_log[$-1].resp == AXI_SLVERR &&
             mem_b_log[$].resp == 2'b00 && mem_b_log[$].cycle == mem_b_log[$-1].cycle + 1,
             "window not reached: the B pair was not taken in consecutive cycles, SLVERR first");
    u_l2.l2_set_partition(12, 4'd0);
    u_mem.mem_inject_write_error(line_of(failing), 1'b0);
    load_expect(13, failing, before_data[0][63:0], "line whose WriteBack got SLVERR in a B pair");
    load_expect(13, other, store_value(12, 3, other), "line written after the SLVERR");
  end

  // Every failed transfer seen at the port, and nothing else failed
  begin
    int bad_b;
    int bad_r;
    bad_b = 0;
    bad_r = 0;
    foreach (mem_b_log[i]) if (mem_b_log[i].resp != 2'b00) bad_b++;
    foreach (mem_r_log[i]) if (mem_r_log[i].resp != 2'b00) bad_r++;
    $display("AXI errors: %0d B responses and %0d R bursts not OKAY, %0d loads and %0d stores of checked traffic",
             bad_b, bad_r, owner_loads, owner_stores);
    tb_check(bad_b == write_errors, $sformatf("%0d failed B responses, %0d injected", bad_b,
                                               write_errors));
    tb_check(bad_r == read_error_beats / 2, $sformatf("%0d failed R bursts, %0d injected", bad_r,
                                                       read_error_beats / 2));
  end
  owner_final_reads();
  spec_verdict();
endtask

`NB_TOP_TEST(top_axi_errors)
