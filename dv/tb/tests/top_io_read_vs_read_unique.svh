// An I/O read and a core's ReadUnique of a line that another core holds in
// M, issued together with the owner answering late. Either order is
// allowed: the I/O read returns the owner's line or the new writer's, and
// the line ends with the writer's store.

task automatic top_io_read_vs_read_unique();
  int overlapped;
  overlapped = 0;
  wait_init();

  for (int round = 0; round < 6; round++) begin
    nb_addr_t address;
    logic [63:0] owner_word;
    logic [63:0] writer_word;
    logic [7:0] data[$];
    longint read_start;
    longint read_end;
    int request;

    address = llc_line(150 + round, 1, 18);
    owner_word = store_value(2, round + 1, address);
    writer_word = store_value(3, round + 1, address + 8);
    l2_store(2, address, owner_word);
    wait_quiet();
    l2_set_snoop_delay(2, 40, 120);
    read_start = cycle;
    fork
      begin
        io_read_line_checked(address, 8'(round), data, "I/O read racing a ReadUnique");
        read_end = cycle;
      end
      begin
        wait_cycles(round * 3);
        l2_store(3, address + 8, writer_word);
      end
    join
    tb_check(payload_word(data, 0) == owner_word, $sformatf(
             "I/O read returned word 0 %h, expected the owner's %h", payload_word(data, 0),
             owner_word));
    request = find_req(3, line_of(address), read_start);
    if (request >= 0 && longint'(req_log[request].cycle) < read_end &&
        req_log[request].msg.op == NB_REQ_READ_UNIQUE)
      overlapped++;
    l2_set_snoop_delay(2, 0, 0);
    wait_quiet();
    load_expect(4, address, owner_word, "owner's word after the race");
    load_expect(4, address + 8, writer_word, "writer's word after the race");
  end
  tb_check(overlapped > 0, "window not reached: no ReadUnique was accepted during an I/O read");
endtask

`NB_TOP_TEST(top_io_read_vs_read_unique)
