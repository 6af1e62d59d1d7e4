// Producer and consumer over the I/O port. Core 5 holds the payload line in
// S and answers its snoops late. The I/O master writes the payload and then
// stashes the descriptor with the same AWID. Once core 5 sees the new
// descriptor, its read of the payload must return the new payload.

task automatic top_r5_io_same_id_order();
  int rounds_raced;
  rounds_raced = 0;
  wait_init();

  for (int round = 0; round < 4; round++) begin
    nb_addr_t payload_line;
    nb_addr_t descriptor_line;
    logic [7:0] payload[$];
    logic [7:0] descriptor[$];
    io_posted_t payload_write;
    io_posted_t descriptor_write;
    logic [1:0] resp;
    logic [63:0] value;
    logic poison;
    longint start;
    longint both_accepted;
    longint handshakes_before;
    int answered;

    payload_line = llc_line(70 + round, 1, 14);
    descriptor_line = llc_line(80 + round, 1, 14);
    payload_fill(payload, 64, 8'(16 * round + 1), 8'd5);
    payload_fill(descriptor, 8, 8'(8'hD0 + round), 8'd1);

    // Core 5 holds both lines in S, and core 6 shares the payload
    load_expect(5, payload_line, memory_word(payload_line), "payload before the writes");
    load_expect(6, payload_line, memory_word(payload_line), "payload before the writes");
    load_expect(5, descriptor_line, memory_word(descriptor_line), "descriptor before the writes");
    wait_quiet();
    l2_set_snoop_delay(5, 300, 400);

    start = cycle;
    handshakes_before = u_io.aw_handshakes;
    both_accepted = -1;
    fork
      begin
        while (u_io.aw_handshakes < handshakes_before + 2) @(posedge clk);
        both_accepted = cycle;
      end
    join_none
    io_post(payload_line, payload, 1'b0, 4'd0, 8'd33, payload_write);
    io_post(descriptor_line, descriptor, 1'b1, 4'd0, 8'd33, descriptor_write);

    // The consumer polls the descriptor, then reads the payload
    do begin
      l2_load(5, descriptor_line, value, poison);
      if (cycle - start > 20000) tb_fail("the descriptor never arrived");
    end while (value != payload_word(descriptor, 0));
    l2_load(5, payload_line, value, poison);
    tb_check(value == payload_word(payload, 0) && !poison, $sformatf(
             "round %0d: consumer read payload %h after the descriptor, expected %h", round,
             value, payload_word(payload, 0)));

    io_finish(payload_write, resp);
    tb_check(resp == 2'b00, "payload write not OKAY");
    io_finish(descriptor_write, resp);
    tb_check(resp == 2'b00, "descriptor write not OKAY");

    // The race needs both AWs in before core 5 answered the payload's snoop
    answered = -1;
    foreach (snprsp_log[i])
    if (answered < 0 && longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd5)
      answered = i;
    if (answered >= 0 && both_accepted >= 0 && both_accepted < longint'(snprsp_log[answered].cycle))
      rounds_raced++;
    l2_set_snoop_delay(5, 0, 0);
    wait_quiet();
  end
  $display("rounds with both writes accepted before the snoop answer: %0d", rounds_raced);
  tb_check(rounds_raced > 0, "window not reached: no round had both writes accepted before the snoop answer");
endtask

`NB_TOP_TEST(top_r5_io_same_id_order)
