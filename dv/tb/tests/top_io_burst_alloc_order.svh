// A stashing burst of 2-byte beats over the end of line A and the start of
// line B, both partial, so both merge with memory. Partition 3 may hold one
// line. Memory answers B's read long before A's, yet A must take the line
// and B, with no line of its own to replace, must go to memory.

task automatic top_io_burst_alloc_order();
  nb_addr_t line_a;
  nb_addr_t line_b;
  nb_addr_t start_address;
  logic [7:0] payload[$];
  logic [63:0] expected_a;
  logic [63:0] expected_b;
  logic [63:0] value;
  logic poison;
  logic [31:0] occupancy;
  io_posted_t posted;
  nb_ref_features_pkg::io_line_op_t ops[$];
  logic [1:0] resp;
  exchange_t exchange;
  longint start;
  longint read_start;
  int ar_a;
  int ar_b;

  wait_init();
  part_history_reset();
  part_write(3, 16'hFFFF, 16'd1);
  part_wait_reclaim();
  reg_read(part_occupancy_reg(3), occupancy);
  tb_check(occupancy == 0, $sformatf("partition 3 holds %0d lines before the burst", occupancy));

  line_a = llc_line(60, 1, 23);
  line_b = line_a + 64;
  start_address = line_a + 63;
  payload_fill(payload, 7, 8'hC1, 8'd1);

  // Byte 63 of A, bytes 0 to 5 of B, over memory's old data
  expected_a = memory_word(line_a + 56);
  expected_a[63:56] = payload[0];
  expected_b = memory_word(line_b);
  for (int i = 0; i < 6; i++) expected_b[8*i+:8] = payload[1+i];

  u_mem.mem_set_line_latency(line_of(line_a), 300);
  u_mem.mem_set_line_latency(line_of(line_b), 20);

  // AWSIZE 1, AWLEN 3, stash hint, partition 3
  nb_ref_features_pkg::io_payload_ops(start_address, payload, ops);
  tb_check(ops.size() == 2, "the burst does not cover two lines");
  posted.count = ops.size();
  foreach (ops[i]) begin
    posted.lines[i]  = ops[i].line;
    posted.sb_ids[i] = u_l2.u_sb.sb_io_write_begin(ops[i].line, ops[i].data, 64'(ops[i].strb));
  end
  start = cycle;
  u_io.io_write_post_sized(start_address, payload.size(), payload, 1'b1, 4'd3, 8'd5, 2'b01, 1,
                           posted.ticket);
  io_finish(posted, resp);
  tb_check(resp == 2'b00, "burst not answered OKAY");
  wait_quiet();

  // Both line operations merged with memory
  tb_check(count_mem(1'b0, line_of(line_a), start) == 1, "A was not read from memory to merge");
  tb_check(count_mem(1'b0, line_of(line_b), start) == 1, "B was not read from memory to merge");
  ar_a = -1;
  ar_b = -1;
  foreach (mem_ar_log[i]) begin
    if (longint'(mem_ar_log[i].cycle) >= start && mem_ar_log[i].line == line_of(line_a)) ar_a = i;
    if (longint'(mem_ar_log[i].cycle) >= start && mem_ar_log[i].line == line_of(line_b)) ar_b = i;
  end
  if (ar_a >= 0 && ar_b >= 0)
    $display("memory reads: A at cycle %0d, B at cycle %0d", mem_ar_log[ar_a].cycle,
             mem_ar_log[ar_b].cycle);

  // A holds partition 3's one line and B went to memory
  reg_read(part_occupancy_reg(3), occupancy);
  tb_check(occupancy == 1, $sformatf("partition 3 holds %0d lines after the burst", occupancy));
  tb_check(count_mem(1'b1, line_of(line_a), start) == 0,
           "A was written to memory, so it did not take partition 3's line");
  tb_check(count_mem(1'b1, line_of(line_b), start) == 1, "B was not written to memory");
  tb_check(memory_word(line_b) == expected_b, $sformatf("memory holds %h for B, expected %h",
                                                        memory_word(line_b), expected_b));

  // The next core read of A hits the stash, and B comes from memory
  read_start = cycle;
  l2_load(4, line_a + 56, value, poison);
  tb_check(value == expected_a && !poison, $sformatf("core 4 read %h from A, expected %h", value,
                                                     expected_a));
  exchange = last_exchange(4, line_a, read_start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4 &&
               count_mem(1'b0, line_of(line_a), read_start) == 0,
           "the read of A after the burst did not hit the stashed line");
  read_start = cycle;
  load_expect(4, line_b, expected_b, "core 4 reads B after the burst");
  tb_check(count_mem(1'b0, line_of(line_b), read_start) == 1,
           "the read of B after the burst did not come from memory");

  u_mem.mem_clear_line_latency();
  wait_quiet();
endtask

`NB_TOP_TEST(top_io_burst_alloc_order)
