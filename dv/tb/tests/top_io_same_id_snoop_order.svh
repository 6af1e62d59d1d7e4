// Two full-line write bursts back to back, the first on line A, which core 0
// holds in M and answers 600 cycles late, the second on line B, which no core
// holds. On one AWID nobody may see the new B before core 0's answer for A is
// in. With B on another AWID the order is free, so only the data is checked.

task automatic top_io_same_id_snoop_order();
  wait_init();

  for (int round = 0; round < 4; round++) begin
    bit core_poll;
    bit same_id;
    logic [NB_IO_ID_W-1:0] id_b;
    nb_addr_t line_a;
    nb_addr_t line_b;
    logic [63:0] old_a;
    logic [63:0] old_b;
    logic [63:0] new_b;
    logic [7:0] payload_a[$];
    logic [7:0] payload_b[$];
    logic [7:0] final_data[$];
    io_posted_t posted_a;
    io_posted_t posted_b;
    logic [1:0] resp_a;
    logic [1:0] resp_b;
    longint start;
    longint b_data_in;
    longint answer_cycle;
    longint poll_start[$];
    longint poll_end[$];
    bit poll_new[$];
    bit poll_reached[$];
    int bursts_before;
    bit writes_done;
    int answer;
    int in_window;
    int early;
    string poller;

    core_poll = round[0];
    same_id = round < 2;
    id_b = same_id ? 8'd3 : 8'd4;
    poller = core_poll ? "core read" : "I/O read";
    line_a = llc_line(44 + round, 1, 25);
    line_b = llc_line(52 + round, 1, 25);
    payload_fill(payload_a, 64, 8'(8'h51 + 8'(round)), 8'd5);
    payload_fill(payload_b, 64, 8'(8'h93 + 8'(round)), 8'd7);
    new_b = payload_word(payload_b, 0);

    // Core 0 owns A in M, B is in memory only
    old_a = store_value(0, round + 1, line_a);
    l2_store(0, line_a, old_a);
    old_b = memory_word(line_b);
    wait_quiet();
    l2_set_snoop_delay(0, 600, 600);

    // Burst 1 on A with AWID 3, burst 2 on B queued right behind it
    start = cycle;
    b_data_in = -1;
    writes_done = 1'b0;
    bursts_before = u_io.w_bursts_sent;
    io_post(line_a, payload_a, 1'b0, 4'd0, 8'd3, posted_a);
    io_post(line_b, payload_b, 1'b0, 4'd0, id_b, posted_b);
    fork
      begin
        while (u_io.w_bursts_sent < bursts_before + 2) @(posedge clk);
        b_data_in = cycle;
      end
      begin
        io_finish(posted_a, resp_a);
        io_finish(posted_b, resp_b);
        writes_done = 1'b1;
      end

      // Poll B until both B responses are in. Core polls rotate over cores
      // 1 to 15 so that each is a miss at the slice rather than an L2 hit.
      begin
        int polls;
        polls = 0;
        while (!writes_done) begin
          logic [7:0] data[$];
          logic [63:0] value;
          logic poison;
          longint begun;
          bit reached;
          begun = cycle;
          if (core_poll) begin
            int core;
            int request;
            core = 1 + polls % (NB_CORES - 1);
            l2_load(core, line_b, value, poison);
            request = find_req(core, line_of(line_b), begun);
            reached = request >= 0 && longint'(req_log[request].cycle) <= cycle;
            wait_cycles(8);
          end else begin
            io_read_line_checked(line_b, 8'd7, data, "poll of B");
            value = payload_word(data, 0);
            reached = 1'b1;
          end
          poll_start.push_back(begun);
          poll_end.push_back(cycle);
          poll_new.push_back(value == new_b);
          poll_reached.push_back(reached);
          if (value != new_b && value != old_b)
            tb_fail($sformatf("round %0d: %s of B returned %h, neither old %h nor new %h", round,
                              poller, value, old_b, new_b));
          polls++;
        end
      end
    join
    tb_check(resp_a == 2'b00, "burst on A not answered OKAY");
    tb_check(resp_b == 2'b00, "burst on B not answered OKAY");

    answer = -1;
    foreach (snprsp_log[i])
    if (answer < 0 && longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd0)
      answer = i;
    tb_check(answer >= 0, "core 0 never answered the snoop for A");
    answer_cycle = longint'(snprsp_log[answer].cycle);
    tb_check(count_snoops(0, line_of(line_a), start, cycle + 1) > 0, "A was not snooped at core 0");

    // Polls that ended by core 0's answer, and those that ran wholly after
    // burst 2's last W beat and reached the slice
    in_window = 0;
    early = 0;
    foreach (poll_end[i]) begin
      if (poll_end[i] <= answer_cycle && poll_new[i]) begin
        early++;
        if (same_id)
          tb_fail($sformatf(
                  "round %0d: %s of B returned the new data at cycle %0d, before core 0's answer for A at %0d",
                  round, poller, poll_end[i], answer_cycle));
      end
      if (b_data_in >= 0 && poll_start[i] >= b_data_in && poll_end[i] <= answer_cycle &&
          poll_reached[i])
        in_window++;
    end
    $display(
        "round %0d: AWID %0d for B, %0d polls by %s, %0d between burst 2's last W beat and core 0's answer at %0d, %0d saw the new B early",
        round, id_b, poll_end.size(), poller, in_window, answer_cycle, early);
    if (same_id)
      tb_check(in_window > 0, $sformatf(
               "window not reached: no %s of B ran between burst 2's last W beat and core 0's answer",
               poller));

    // Both lines hold the I/O data, and A kept none of core 0's store
    l2_set_snoop_delay(0, 0, 0);
    wait_quiet();
    io_read_line_checked(line_a, 8'd7, final_data, "A after the bursts");
    foreach (final_data[i])
    if (final_data[i] !== payload_a[i])
      tb_fail($sformatf("round %0d: byte %0d of A is %h after the bursts, expected %h", round, i,
                        final_data[i], payload_a[i]));
    io_read_line_checked(line_b, 8'd7, final_data, "B after the bursts");
    foreach (final_data[i])
    if (final_data[i] !== payload_b[i])
      tb_fail($sformatf("round %0d: byte %0d of B is %h after the bursts, expected %h", round, i,
                        final_data[i], payload_b[i]));
    load_expect(2, line_a + 56, payload_word(payload_a, 56), "A after the bursts");
    load_expect(2, line_b + 56, payload_word(payload_b, 56), "B after the bursts");
    wait_quiet();
  end
endtask

`NB_TOP_TEST(top_io_same_id_snoop_order)
