// One write burst over lines A and B, where core 0 holds A in M and answers
// its snoops 600 cycles late. Nobody may see the new B before core 0's answer
// for A is in, first with I/O reads of B as the poll, then with core reads.

// Index of core 0's first snoop answer at or after a cycle, or -1
function automatic int burst_order_answer(longint after);
  foreach (snprsp_log[i])
  if (longint'(snprsp_log[i].cycle) >= after && snprsp_log[i].msg.core == 4'd0) return i;
  return -1;
endfunction

task automatic top_io_burst_snoop_order();
  wait_init();

  for (int round = 0; round < 2; round++) begin
    bit core_poll;
    nb_addr_t line_a;
    nb_addr_t line_b;
    logic [63:0] old_b;
    logic [63:0] new_b;
    logic [7:0] payload[$];
    io_posted_t posted;
    logic [1:0] resp;
    longint start;
    longint data_in;
    longint answer_cycle;
    longint poll_start[$];
    longint poll_end[$];
    bit poll_new[$];
    bit write_done;
    int answer;
    int in_window;
    string poller;

    core_poll = (round == 1);
    poller = core_poll ? "core 1" : "I/O read";
    line_a = llc_line(40 + 2 * round, 1, 22);
    line_b = line_a + 64;
    payload_fill(payload, 128, 8'(8'h31 + 8'(round)), 8'd3);
    new_b = payload_word(payload, 64);

    // Core 0 owns A in M, and in the core round core 1 holds B
    l2_store(0, line_a, store_value(0, round + 1, line_a));
    old_b = memory_word(line_b);
    if (core_poll) load_expect(1, line_b, old_b, "core 1 reads B before the burst");
    wait_quiet();
    l2_set_snoop_delay(0, 600, 600);

    start = cycle;
    data_in = -1;
    write_done = 1'b0;
    io_post(line_a, payload, 1'b0, 4'd0, 8'd3, posted);
    fork
      begin
        longint bursts_before;
        bursts_before = u_io.w_bursts_sent;
        while (u_io.w_bursts_sent == bursts_before) @(posedge clk);
        data_in = cycle;
      end
      begin
        io_finish(posted, resp);
        write_done = 1'b1;
      end
      begin
        while (!write_done) begin
          logic [7:0] data[$];
          logic [63:0] value;
          logic poison;
          poll_start.push_back(cycle);
          if (core_poll) begin
            l2_load(1, line_b, value, poison);
            wait_cycles(8);
          end else begin
            io_read_line_checked(line_b, 8'd7, data, "poll of B");
            value = payload_word(data, 0);
          end
          poll_end.push_back(cycle);
          poll_new.push_back(value == new_b);
          if (value != new_b && value != old_b)
            tb_fail($sformatf("%s of B returned %h, neither old %h nor new %h", poller, value,
                              old_b, new_b));
        end
      end
    join
    tb_check(resp == 2'b00, "burst not answered OKAY");

    answer = burst_order_answer(start);
    tb_check(answer >= 0, "core 0 never answered the snoop for A");
    answer_cycle = longint'(snprsp_log[answer].cycle);
    tb_check(count_snoops(0, line_of(line_a), start, cycle + 1) > 0, "A was not snooped at core 0");

    // A poll that ends at or before the answer must see the old B
    in_window = 0;
    foreach (poll_end[i]) begin
      if (poll_end[i] <= answer_cycle && poll_new[i])
        tb_fail($sformatf(
                "round %0d: %s of B returned the new data at cycle %0d, before core 0's answer for A at %0d",
                round, poller, poll_end[i], answer_cycle));
      if (data_in >= 0 && poll_start[i] >= data_in && poll_end[i] <= answer_cycle) in_window++;
    end
    $display("round %0d: %0d polls by %s, %0d of them between the burst's last W beat and core 0's answer",
             round, poll_end.size(), poller, in_window);
    tb_check(in_window > 0, $sformatf(
             "window not reached: no %s of B ran between the last W beat and core 0's answer", poller));

    l2_set_snoop_delay(0, 0, 0);
    wait_quiet();
    load_expect(2, line_a, payload_word(payload, 0), "A after the burst");
    load_expect(2, line_b, new_b, "B after the burst");
  end
endtask

`NB_TOP_TEST(top_io_burst_snoop_order)
