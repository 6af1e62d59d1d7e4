// A memory write of a line, with its B held back and responses reordered,
// must not be overtaken by a read of that line: dirty snoop data sent to
// memory by a ReadShared, an I/O write that bypasses the LLC, and an atomic
// result that bypasses the LLC because no partition may allocate.

`include "feature_helpers.svh"

// Whether a write of the line, issued at or after a cycle, still had no B at
// another cycle, from the logs
function automatic bit write_open_at(nb_line_addr_t line, longint since, longint at);
  foreach (mem_aw_log[i]) begin
    if (mem_aw_log[i].line == line && longint'(mem_aw_log[i].cycle) >= since) begin
      bit closed;
      closed = 1'b0;
      foreach (mem_b_log[j])
      if (mem_b_log[j].id == mem_aw_log[i].id && mem_b_log[j].cycle > mem_aw_log[i].cycle &&
            longint'(mem_b_log[j].cycle) <= at)
        closed = 1'b1;
      if (!closed) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Waits for the first memory AW of a line at or after a cycle
task automatic wait_memory_write(input nb_addr_t address, input longint since, input string what);
  longint waited;
  waited = 0;
  while (count_mem(1'b1, line_of(address), since) == 0) begin
    @(posedge clk);
    waited++;
    if (waited > 5000) tb_fail($sformatf("%s never reached memory", what));
  end
endtask

task automatic top_r1_mem_write_order();
  nb_addr_t snoop_line;
  nb_addr_t io_line;
  nb_addr_t atomic_line;
  logic [63:0] owner_value;
  logic [63:0] reader_value;
  logic [63:0] old_value;
  logic [7:0] payload[$];
  logic [1:0] resp;
  io_posted_t io_write;
  logic error;
  longint start;
  int request;

  wait_init();
  u_mem.mem_set_write_latency(300, 300);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_set_read_latency(20, 80);
  snoop_line = llc_line(60, 1);
  io_line = llc_line(61, 1);
  atomic_line = llc_line(62, 1);

  // Dirty data from a SnpShared goes to memory. The ReadUnique that follows
  // misses everywhere and must read memory only after that write's B.
  owner_value = store_value(0, 1, snoop_line);
  l2_store(0, snoop_line, owner_value);
  start = cycle;
  load_expect(1, snoop_line, owner_value, "ReadShared of a dirty line");
  reader_value = store_value(2, 1, snoop_line + 8);
  l2_store(2, snoop_line + 8, reader_value);
  request = find_req(2, line_of(snoop_line), start);
  tb_check(request >= 0, "no ReadUnique sent");
  tb_check(write_open_at(line_of(snoop_line), start, longint'(req_log[request].cycle)),
           "window not reached: no memory write of the line was open at the ReadUnique");
  load_expect(3, snoop_line, owner_value, "after write ordering");
  load_expect(3, snoop_line + 8, reader_value, "after write ordering");

  // I/O write without stash to a line held nowhere goes to memory. The core
  // read is sent as soon as the write's AW reaches memory, while its B is
  // held back, so it must wait for that B.
  for (int i = 0; i < 64; i++) payload.push_back(8'(i * 7 + 3));
  start = cycle;
  io_post(io_line, payload, 1'b0, 4'd0, 8'd5, io_write);
  wait_memory_write(io_line, start, "I/O write");
  load_expect(4, io_line, payload_word(payload, 0), "read after I/O write");
  request = find_req(4, line_of(io_line), start);
  tb_check(write_open_at(line_of(io_line), start, longint'(req_log[request].cycle)),
           "window not reached: the I/O write's memory B came before the core read");
  io_finish(io_write, resp);
  tb_check(resp == 2'b00, "I/O write not OKAY");

  // With every way mask zero nothing allocates, so the atomic result goes
  // to memory. Widening the masks afterwards starts no reclaim walk.
  wait_quiet();
  for (int part = 0; part < NB_PARTS; part++) set_partition(part, 16'h0000, 16'hFFFF);
  wait_reclaim();
  owner_value = store_value(5, 1, atomic_line);
  l2_store(5, atomic_line, owner_value);
  wait_quiet();
  start = cycle;
  fork
    begin
      l2_atomic(6, atomic_line, NB_AMO_ADD, 1'b1, 64'd5, 64'd0, old_value, error);
      tb_check(!error && old_value == owner_value, $sformatf(
               "atomic returned %h error %0d", old_value, error));
    end
    begin
      wait_memory_write(atomic_line, start, "atomic result");
      load_expect(7, atomic_line, owner_value + 64'd5, "read after atomic to memory");
    end
  join
  request = find_req(7, line_of(atomic_line), start);
  tb_check(write_open_at(line_of(atomic_line), start, longint'(req_log[request].cycle)),
           "window not reached: the atomic's memory write was closed before the read");
  wait_quiet();
  for (int part = 0; part < NB_PARTS; part++) set_partition(part, 16'hFFFF, 16'hFFFF);
endtask

`NB_TOP_TEST(top_r1_mem_write_order)
