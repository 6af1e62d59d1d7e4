// A read misses on a line whose dirty data sits in a write-back buffer on
// its way to memory. First while the buffer still holds its W beats (the
// read may forward), then after the buffer has sent them with the B response
// held (the read must wait for B before memory is read). The memory model
// fails any AR of a line whose write still awaits its B.

task automatic top_miss_on_dirty_wbb();
  nb_addr_t line_x;
  nb_addr_t line_y;
  logic [63:0] x_value;
  logic [63:0] y_value;
  longint start;
  longint released;
  int set;
  int region;
  int read;
  bit done;

  wait_init();
  set = 150;
  region = 24;
  tb_check(!sample_set(llc_line(set, 0, region)), "test set must not be a sample set");
  u_mem.mem_set_read_latency(6, 10);
  fill_llc_set(set, region, 15, 101);
  force_verdict(all_dead());

  // While the buffer drains: W held and B held
  line_x = llc_line(set, 2, region);
  x_value = store_value(0, 1, line_x);
  l2_store(0, line_x, x_value);
  u_mem.mem_hold_w(1'b1);
  u_mem.mem_hold_b_line(line_of(line_x), 1'b1);
  start = cycle;
  evict_wait(0, line_x);
  wait_event(EV_MEM_WRITE, line_x, start, 500, "memory write of X");
  done = 1'b0;
  fork
    begin
      load_expect(1, line_x, x_value, "read of X while its buffer drains");
      done = 1'b1;
    end
    begin
      for (int waited = 0; waited < 400 && !done; waited++) @(posedge clk);
      u_mem.mem_hold_w(1'b0);
      wait_cycles(200);
      u_mem.mem_hold_b_line(line_of(line_x), 1'b0);
    end
  join
  $display("read of X: forwarded %0d, memory reads %0d", coh_count_line(EV_FWD_USED, line_of(line_x),
                                                                     start),
           count_mem(1'b0, line_of(line_x), start));
  wait_quiet();

  // After the buffer retired, with its B held
  line_y = llc_line(set, 4, region);
  y_value = store_value(0, 2, line_y);
  l2_store(0, line_y, y_value);
  u_mem.mem_hold_b_line(line_of(line_y), 1'b1);
  start = cycle;
  evict_wait(0, line_y);
  while (!u_mem.mem_write_pending(line_of(line_y)) || u_mem.w_queue.size() != 0) begin
    @(posedge clk);
    if (cycle - start > 1000) tb_fail("the write of Y never reached memory");
  end
  wait_cycles(20);
  fork
    load_expect(2, line_y, y_value, "read of Y while its write waits for B");
    begin
      wait_cycles(300);
      released = cycle;
      u_mem.mem_hold_b_line(line_of(line_y), 1'b0);
    end
  join
  read = find_req(2, line_of(line_y), start);
  tb_check(find_dat(2, req_log[read].msg.txn, start) >= 0 &&
           longint'(dat_log[find_dat(2, req_log[read].msg.txn, start)].cycle) > released,
           "window not reached: the read of Y finished before its write's B was released");
  release_verdict();
  wait_quiet();
  coh_print_counts("top_miss_on_dirty_wbb");
  l2_flush_all();
  wait_quiet();
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_miss_on_dirty_wbb)
