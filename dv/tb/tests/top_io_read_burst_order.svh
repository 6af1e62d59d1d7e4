// One I/O read burst over lines A and B, where core 0 holds A in M and
// answers its snoop 600 cycles late. While the snoop waits, core 0 stores to
// B and then to A. A read burst that returns core 0's new A must also return
// its new B, as it would if A were read before B.

task automatic top_io_read_burst_order();
  nb_addr_t line_a;
  nb_addr_t line_b;
  logic [63:0] value_a;
  logic [63:0] value_b;
  logic [7:0] data[$];
  logic [1:0] resp;
  logic poison;
  longint start;
  longint stores_done;
  int answer;
  int snoop;

  wait_init();
  line_a = llc_line(50, 1, 24);
  line_b = line_a + 64;
  value_a = store_value(0, 2, line_a);
  value_b = store_value(0, 3, line_b);
  l2_store(0, line_a, store_value(0, 1, line_a));
  wait_quiet();
  l2_set_snoop_delay(0, 600, 600);

  start = cycle;
  stores_done = -1;
  fork
    u_io.io_read(line_a, 128, 8'd9, 2'b01, data, resp, poison);
    begin
      // Once A's snoop waits at core 0, store B, then A
      snoop = -1;
      while (snoop < 0) begin
        @(posedge clk);
        foreach (snp_log[i])
        if (snoop < 0 && longint'(snp_log[i].cycle) >= start && snp_log[i].msg.core == 4'd0)
          snoop = i;
        if (cycle - start > 5000) tb_fail("A was never snooped at core 0");
      end
      l2_store(0, line_b, value_b);
      l2_store(0, line_a, value_a);
      stores_done = cycle;
    end
  join
  tb_check(resp == 2'b00 && !poison, "read burst not answered OKAY without poison");

  answer = -1;
  foreach (snprsp_log[i])
  if (answer < 0 && longint'(snprsp_log[i].cycle) >= start && snprsp_log[i].msg.core == 4'd0)
    answer = i;
  tb_check(answer >= 0, "core 0 never answered the snoop for A");
  $display("core 0 stored B and A by cycle %0d and answered for A at cycle %0d", stores_done,
           snprsp_log[answer].cycle);
  tb_check(stores_done >= 0 && stores_done < longint'(snprsp_log[answer].cycle),
           "window not reached: core 0's stores did not finish before its answer for A");

  tb_check(payload_word(data, 0) == value_a, $sformatf(
           "the burst read %h from A, expected core 0's store %h", payload_word(data, 0),
           value_a));
  tb_check(payload_word(data, 64) == value_b, $sformatf(
           "the burst read core 0's new A but %h from B, expected the earlier store %h",
           payload_word(data, 64), value_b));

  l2_set_snoop_delay(0, 0, 0);
  wait_quiet();
endtask

`NB_TOP_TEST(top_io_read_burst_order)
