// A dead dirty WriteBack drains to memory from a WBB while the memory holds
// its W beats. A read takes the line from that WBB, its core writes, and a
// third core's read sends the newer data to memory. The second write must
// wait for the first one's B, so memory ends with the newer line.

// Sixteen lines written back live fill every way of a set
task automatic fill_set_live(input int set, input int region, input int core);
  logic [63:0] value;
  logic poison;
  for (int tag = 0; tag < NB_LLC_WAYS; tag++) begin
    l2_load(core, llc_line(set, tag, region), value, poison);
    l2_evict(core, llc_line(set, tag, region));
  end
  wait_quiet();
endtask

task automatic top_r4_forward_wake();
  nb_addr_t line_address;
  logic [63:0] first_value;
  logic [63:0] second_value;
  logic [63:0] low_word;
  logic [63:0] high_word;
  logic [NB_VERDICT_W-1:0] verdict;
  longint start;
  longint forwarded_at;
  int set;

  wait_init();
  set = 100;
  tb_check(!sample_set(llc_line(set, 0, 4)), "test set must not be a sample set");
  fill_set_live(set, 4, 15);
  line_address = llc_line(set, NB_LLC_WAYS + 4, 4);
  first_value  = store_value(0, 1, line_address);
  second_value = store_value(1, 1, line_address + 8);
  l2_store(0, line_address, first_value);
  wait_quiet();

  // Every class of core 0 is dead, so its dirty eviction finds no invalid
  // way and goes to memory. W is held so that the WBB cannot retire.
  verdict = '0;
  verdict[3:0] = 4'hF;
  force_verdict(verdict);
  u_mem.mem_set_write_latency(100, 150);
  u_mem.mem_set_reorder(1'b1);
  u_mem.mem_hold_w(1'b1);
  start = cycle;
  evict_wait(0, line_address);
  tb_check(find_wb(0, line_of(line_address), start) >= 0 && wb_log[find_wb(
           0, line_of(line_address), start)].msg.dead, "core 0 did not evict with the dead flag");
  while (count_mem(
      1'b1, line_of(line_address), start
  ) == 0) begin
    @(posedge clk);
    if (cycle - start > 2000) tb_fail("dead dirty WriteBack never issued its memory write");
  end

  // Core 1 reads while the write cannot finish, so its data must come from
  // the WBB. If it does not arrive, W is let go so the test can end.
  forwarded_at = 0;
  fork
    begin
      load_expect(1, line_address, first_value, "read forwarded from the WBB");
      forwarded_at = cycle;
    end
    begin
      for (int waited = 0; waited < 400 && forwarded_at == 0; waited++) @(posedge clk);
      if (forwarded_at == 0) u_mem.mem_hold_w(1'b0);
    end
  join
  tb_check(u_mem.hold_w, "window not reached: the read waited for the WBB to drain");
  l2_store(1, line_address + 8, second_value);

  // Core 2's ReadShared snoops core 1 and sends the newer line to memory
  fork
    begin
      load_expect(2, line_address, first_value, "ReadShared of the newer line");
      load_expect(2, line_address + 8, second_value, "ReadShared of the newer line");
    end
    begin
      wait_cycles(200);
      u_mem.mem_hold_w(1'b0);
    end
  join
  release_verdict();
  wait_quiet();
  tb_check(
      count_mem(1'b1, line_of(line_address), start) == 2, $sformatf(
      "%0d memory writes of the line, expected 2", count_mem(1'b1, line_of(line_address), start)));
  low_word  = memory_word(line_address);
  high_word = memory_word(line_address + 8);
  if (low_word != first_value || high_word != second_value)
    tb_fail($sformatf(
            "memory holds %h %h after both writes, expected %h %h",
            low_word,
            high_word,
            first_value,
            second_value
            ));
endtask

`NB_TOP_TEST(top_r4_forward_wake)
