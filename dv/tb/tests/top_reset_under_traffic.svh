// Reset in the middle of random sixteen-core traffic, a request presented
// during the walk and taken in its last cycle, more traffic, final reads of
// every word, and memory with the dirty LLC copies laid over it compared with
// the scoreboard's record.

// Core reads open at the last rising edge before a reset, as
// cp_reset_with_reads_in_flight samples them
int reads_open_at_reset = 0;

always @(posedge clk) begin
  if (rst_n) reads_open_at_reset <= u_cover_mon.reads_open;
end

task automatic top_reset_under_traffic();
  int sets[$];
  nb_addr_t first_address;
  longint start;
  int request;

  wait_init();
  sets = '{20, 21, 22, 23};
  owner_setup(sets, 24, 10);
  l2_set_capacity(10);
  l2_set_backpressure(15, 15, 15);
  u_mem.mem_set_read_latency(30, 120);
  u_mem.mem_set_write_latency(4, 60);
  u_mem.mem_set_backpressure(15, 15, 15, 10, 10);
  u_mem.mem_set_reorder(1'b1);

  // Traffic, cut by a reset
  fork
    begin
      for (int core = 0; core < NB_CORES; core++) begin
        fork
          automatic int worker = core;
          owner_traffic(worker, 1000, 40, 300 + worker);
        join_none
      end
      wait_cycles(3000);
      disable fork;
    end
  join
  $display("reset after %0d loads and %0d stores", owner_loads, owner_stores);
  apply_reset(5);
  $display("core reads open at the reset: %0d", reads_open_at_reset);
  tb_check(reads_open_at_reset > 0, "window not reached: no core read was open at the reset");

  // The L2s and LLC lost their lines, so memory is the new base
  owner_rebase();
  wait_cycles(3);
  first_address = owner_line(0);
  start = cycle;
  begin
    logic [63:0] value;
    logic poison;
    l2_load(0, first_address, value, poison);
    owner_check(0, first_address, value, poison);
  end
  request = find_req(0, line_of(first_address), start);
  tb_check(request >= 0 && longint'(req_log[request].cycle) == walk_done_cycle,
           "request presented during the walk not taken in the walk's last cycle");

  // More traffic, then flush and compare
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      owner_traffic(worker, 40, 40, 500 + worker);
    join_none
  end
  wait fork;
  owner_final_reads();
  l2_flush_all();
  wait_quiet();

  // Again from the LLC, where the flushed lines now sit
  owner_final_reads();
  l2_flush_all();
  wait_quiet();
  u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
  // Memory is compared with every dirty LLC copy laid over it, read through
  // the backdoor, because the full flush is not built yet
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_reset_under_traffic)
