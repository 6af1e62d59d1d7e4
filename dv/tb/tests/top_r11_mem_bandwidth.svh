// A read-miss stream and a store-miss stream with dirty evictions against a
// 60-cycle memory. The AXI R channel must be busy at least 85% of the cycles.

task automatic miss_stream(input bit stores, input int region, input int window, output real busy);
  int threads_per_core;
  longint start;
  longint deadline;

  threads_per_core = 4;
  start = cycle;
  deadline = start + longint'(window) + 600;
  for (int core = 0; core < NB_CORES; core++) begin
    for (int thread = 0; thread < threads_per_core; thread++) begin
      fork
        automatic int worker = core;
        automatic int stream = core * threads_per_core + thread;
        for (int k = 0; cycle < deadline; k++) begin
          nb_addr_t address;
          logic [63:0] value;
          logic poison;
          address = nb_addr_t'(region) << 36 |
                    nb_addr_t'(k * NB_CORES * threads_per_core + stream) << NB_LINE_OFFSET_W;
          if (stores) l2_store(worker, address, store_value(worker, k + 1, address));
          else begin
            l2_load(worker, address, value, poison);
            if (value !== memory_word(address) || poison)
              tb_fail($sformatf("core %0d read %h at %h", worker, value, address));
          end
        end
      join_none
    end
  end
  wait_cycles(600);
  u_mem.mem_window_begin();
  wait_cycles(window);
  busy = u_mem.mem_window_busy();
  wait fork;
endtask

task automatic top_r11_mem_bandwidth();
  real read_busy;
  real store_busy;
  int  window;

  wait_init();
  window = 4000;
  void'($value$plusargs("window=%d", window));
  u_mem.mem_set_read_latency(60, 60);
  l2_set_capacity(16);
  l2_set_backpressure(0, 0, 0);

  miss_stream(1'b0, 12, window, read_busy);
  wait_quiet();
  $display("R channel busy %0.1f%% on a read-miss stream", read_busy * 100.0);
  miss_stream(1'b1, 13, window, store_busy);
  l2_flush_all();
  wait_quiet();
  $display("R channel busy %0.1f%% on a store-miss stream", store_busy * 100.0);
  if (read_busy < 0.85)
    tb_fail($sformatf("R channel busy %0.1f%% on reads, target 85%%", read_busy * 100.0));
  if (store_busy < 0.85)
    tb_fail($sformatf("R channel busy %0.1f%% on stores, target 85%%", store_busy * 100.0));
endtask

`NB_TOP_TEST(top_r11_mem_bandwidth)
