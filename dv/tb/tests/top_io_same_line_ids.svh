// Two I/O writes to overlapping bytes of one line. With one AWID the later
// write wins. With two AWIDs either order is allowed, but each write is
// atomic for the line, so the line must equal one of the two orders.

typedef logic [511:0] io_line_t;

function automatic io_line_t io_line_apply(input io_line_t old, input nb_addr_t address,
                                           input logic [7:0] payload[$]);
  nb_ref_features_pkg::io_line_op_t ops[$];
  nb_ref_features_pkg::io_payload_ops(address, payload, ops);
  return nb_ref_features_pkg::io_merge(old, ops[0]);
endfunction

task automatic read_io_line(input nb_addr_t address, output io_line_t line);
  logic [7:0] data[$];
  logic [1:0] resp;
  logic poison;
  u_io.io_read(address, 64, 8'd90, 2'b01, data, resp, poison);
  tb_check(resp == 2'b00 && !poison, "I/O read of the line failed");
  foreach (data[i]) line[8*i+:8] = data[i];
endtask

// Set while both writes of a round were open on the I/O port in one cycle
bit same_line_watch = 1'b0;
bit same_line_both_open = 1'b0;

always @(posedge clk) begin
  if (same_line_watch && port_io_writes_open >= 2) same_line_both_open <= 1'b1;
end

task automatic top_io_same_line_ids();
  int both_orders[2];
  int rounds_open;
  wait_init();
  u_io.io_set_backpressure(30, 30, 0, 30, 0);
  u_mem.mem_set_read_latency(10, 120);
  both_orders = '{0, 0};
  rounds_open = 0;

  for (int round = 0; round < 8; round++) begin
    nb_addr_t address;
    logic [7:0] first[$];
    logic [7:0] second[$];
    io_line_t old;
    io_line_t seen;
    io_line_t first_then_second;
    io_line_t second_then_first;
    int first_ticket;
    int second_ticket;
    logic [1:0] resp;
    bit same_id;
    bit stash;

    same_id = round % 2 == 0;
    stash = (round / 2) % 2 == 1;
    address = llc_line(140 + round, 1, 17);
    // A holder makes the writes wait for a snoop in half the rounds
    if (round >= 4) l2_store(round, address + 40, store_value(round, 1, address + 40));
    wait_quiet();
    read_io_line(address, old);
    payload_fill(first, 48, 8'(8'h11 * round), 8'd1);
    payload_fill(second, 40, 8'(8'hA0 + round), 8'd3);
    first_then_second = io_line_apply(io_line_apply(old, address, first), address + 8, second);
    second_then_first = io_line_apply(io_line_apply(old, address + 8, second), address, first);

    same_line_both_open = 1'b0;
    same_line_watch = 1'b1;
    u_io.io_write_post(address, 48, first, stash, 4'd0, 8'd20, 2'b01, first_ticket);
    u_io.io_write_post(address + 8, 40, second, stash, 4'd0, same_id ? 8'd20 : 8'd21, 2'b01,
                       second_ticket);
    u_io.io_write_wait(first_ticket, resp);
    tb_check(resp == 2'b00, "first write not OKAY");
    u_io.io_write_wait(second_ticket, resp);
    tb_check(resp == 2'b00, "second write not OKAY");
    same_line_watch = 1'b0;
    if (same_line_both_open) rounds_open++;
    read_io_line(address, seen);

    if (seen == first_then_second) begin
      both_orders[0]++;
    end else if (!same_id && seen == second_then_first) begin
      both_orders[1]++;
    end else begin
      tb_fail($sformatf("round %0d (%s AWID, stash %0d): line %h, expected %h%s", round,
                        same_id ? "same" : "different", stash, seen, first_then_second,
                        same_id ? "" : $sformatf(" or %h", second_then_first)));
    end
    u_l2.u_sb.sb_set_golden_line(line_of(address), seen, 2'b00);
    load_expect(15, address + 16, seen[128+:64], "core read after the two writes");
  end
  $display("same-line writes: %0d in posting order, %0d reversed, %0d rounds with both open",
           both_orders[0], both_orders[1], rounds_open);
  tb_check(rounds_open > 0, "window not reached: no round had both writes open at once");
  u_io.io_set_backpressure(0, 0, 0, 0, 0);
  wait_quiet();
endtask

`NB_TOP_TEST(top_io_same_line_ids)
