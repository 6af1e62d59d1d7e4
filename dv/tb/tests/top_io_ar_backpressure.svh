// Four I/O streams queue two-line reads back to back while IO_CAP is one, so
// every AR waits on a low ARREADY. Cores write the same lines meanwhile, and
// every line an I/O read returns is checked against the line's history, which
// also catches reads of one ARID returned out of AR order.

task automatic io_ar_stream(input int stream, input int bursts, input int lines);
  int tickets[$];
  nb_addr_t addresses[$];
  longint unsigned posted[$];
  logic [63:0] state;
  state = random_state(1500 + stream);
  for (int burst = 0; burst < bursts; burst++) begin
    int ticket;
    nb_addr_t address;
    // Two lines of one 4 KiB page, so the burst never crosses it
    address = owner_line(random_below(state, lines));
    if (address[11:6] == 6'h3F) address -= 64;
    u_io.io_read_post(address, 128, 8'(stream), 2'b01, ticket);
    tickets.push_back(ticket);
    addresses.push_back(address);
    posted.push_back($time);
  end
  foreach (tickets[i]) begin
    logic [7:0] data[$];
    logic [1:0] resp;
    logic poison;
    u_io.io_read_wait(tickets[i], addresses[i], 128, 2'b01, data, resp, poison);
    io_reads_done++;
    if (resp != 2'b00 || poison)
      tb_fail($sformatf("I/O read at %h: RRESP %0d poison %0d", addresses[i], resp, poison));
    for (int half = 0; half < 2; half++) begin
      logic [511:0] line_data;
      for (int i = 0; i < 64; i++) line_data[8*i+:8] = data[64*half+i];
      u_l2.u_sb.sb_io_read_line(line_of(addresses[i]) + nb_line_addr_t'(half), line_data, 2'b00,
                                posted[i]);
    end
  end
endtask

task automatic top_io_ar_backpressure();
  int sets[$];
  logic [31:0] caps;

  wait_init();
  sets = '{64, 65, 66, 67};
  owner_setup(sets, 8, 17);
  reg_read(NB_MSHR_CAPS_REG, caps);
  reg_write(NB_MSHR_CAPS_REG, {caps[31:6], 6'd1});
  u_mem.mem_set_read_latency(20, 60);
  hold_clear();
  hold_counting = 1'b1;

  for (int core = 0; core < 8; core++) begin
    fork
      automatic int worker = core;
      owner_traffic(worker, 150, 50, 1600 + worker);
    join_none
  end
  for (int stream = 0; stream < 4; stream++) begin
    fork
      automatic int index = stream;
      io_ar_stream(index + 1, 12, owner_lines());
    join_none
  end
  wait fork;
  hold_counting = 1'b0;

  $display("I/O AR: %0d bursts read, %s", io_reads_done, hold_text(HOLD_IO_AR));
  tb_check(hold_transfers[HOLD_IO_AR] >= 10, $sformatf(
           "window not reached: %0d ARs taken after two or more held cycles",
           hold_transfers[HOLD_IO_AR]));
  reg_write(NB_MSHR_CAPS_REG, caps);
  owner_final_reads();
endtask

`NB_TOP_TEST(top_io_ar_backpressure)
