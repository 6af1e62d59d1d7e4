// Four I/O streams write and read random byte ranges, with and without the
// stash hint, over lines that sixteen cores load and store at the same time.
// Each stream writes only its own block of six lines, so that the
// scoreboard's order of pending writes to a line is the slice's order; reads
// go anywhere. The scoreboard takes each write as pending from its W data to
// its B and checks every core fill and every I/O read against the line's
// history.

task automatic io_random_stream(input int stream, input int operations, input nb_addr_t base,
                                input int lines, input logic [63:0] seed_state);
  logic [63:0] state;
  state = seed_state;
  for (int op_index = 0; op_index < operations; op_index++) begin
    nb_addr_t address;
    int bytes;
    logic [7:0] payload[$];
    logic [7:0] seen[$];
    logic [1:0] resp;
    logic poison;
    logic [NB_IO_ID_W-1:0] id;
    id = NB_IO_ID_W'(stream * 2 + random_below(state, 2));
    if (random_below(state, 3) != 0) begin
      address = base + nb_addr_t'(64 * (6 * stream + random_below(state, 4))) +
                nb_addr_t'(random_below(state, 64));
      bytes = 1 + random_below(state, 65);
      for (int i = 0; i < bytes; i++) payload.push_back(8'(next_random(state)));
      io_write_noted(address, bytes, payload, random_below(state, 2) == 1, id, resp);
      tb_check(resp == 2'b00, "random I/O write not OKAY");
    end else begin
      longint unsigned issued;
      nb_addr_t first_line;
      issued = $time;
      first_line = base + nb_addr_t'(64 * random_below(state, lines));
      u_io.io_read(first_line, 64, id, 2'b01, seen, resp, poison);
      tb_check(resp == 2'b00 && !poison, "random I/O read not OKAY");
      begin
        logic [511:0] line_data;
        for (int i = 0; i < 64; i++) line_data[8*i+:8] = seen[i];
        u_l2.u_sb.sb_io_read_line(line_of(first_line), line_data, 2'b00, issued);
      end
    end
  end
endtask

task automatic top_io_random();
  int operations;
  nb_addr_t base;

  wait_init();
  operations = 40;
  void'($value$plusargs("ops=%d", operations));
  base = llc_line(64, 0, 11);
  l2_set_capacity(12);
  l2_set_backpressure(20, 20, 20);
  for (int core = 0; core < NB_CORES; core++) l2_set_snoop_delay(core, 0, 24);
  u_mem.mem_set_read_latency(30, 140);
  u_mem.mem_set_write_latency(4, 90);
  u_mem.mem_set_reorder(1'b1);
  u_io.io_set_backpressure(20, 20, 20, 20, 20);

  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      l2_random_traffic(worker, operations, base, 24, 40, seed * 16 + worker);
    join_none
  end
  for (int stream = 0; stream < 4; stream++) begin
    fork
      automatic int worker = stream;
      io_random_stream(worker, operations, base, 24, random_state(200 + worker));
    join_none
  end
  wait fork;
  l2_flush_all();
  wait_quiet();
  $display("I/O bursts: %0d writes, %0d reads", u_io.aw_handshakes, u_io.ar_handshakes);
  tb_check(u_io.aw_handshakes > 0 && u_io.ar_handshakes > 0, "no I/O write or no I/O read ran");
endtask

`NB_TOP_TEST(top_io_random)
