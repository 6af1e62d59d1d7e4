// Random ReadShared hits from all cores over lines resident in the LLC in
// all four banks. DAT must carry at least 90% of one line every two cycles.

task automatic top_hit_bandwidth();
  int lines_per_core;
  int window;
  longint start;
  longint hit_flits;
  longint other_flits;
  real rate;

  wait_init();
  lines_per_core = 16;
  window = 4000;
  void'($value$plusargs("window=%d", window));
  l2_set_backpressure(0, 0, 0);

  // Each core owns lines_per_core lines, one per set, put into the LLC by a
  // clean WriteBack
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      for (int i = 0; i < lines_per_core; i++) begin
        nb_addr_t address;
        logic [63:0] value;
        logic poison;
        address = llc_line(worker * lines_per_core + i, 1, 11);
        l2_load(worker, address, value, poison);
        l2_evict(worker, address);
      end
    join_none
  end
  wait fork;
  wait_quiet();

  // Two readers per core, each over its own half, with a small L2 so that
  // almost every load goes to the slice
  l2_set_capacity(4);
  start = cycle;
  for (int core = 0; core < NB_CORES; core++) begin
    for (int half = 0; half < 2; half++) begin
      fork
        automatic int worker = core;
        automatic int part = half;
        begin
          logic [63:0] state;
          state = random_state(700 + 2 * worker + part);
          while (cycle - start < longint'(window) + 200) begin
            nb_addr_t address;
            logic [63:0] value;
            logic poison;
            address = llc_line(
                worker * lines_per_core + part * lines_per_core / 2 + random_below(
                    state, lines_per_core / 2
                ),
                1,
                11
            );
            l2_load(worker, address, value, poison);
            if (value !== memory_word(address) || poison)
              tb_fail($sformatf("core %0d read %h at %h", worker, value, address));
          end
        end
      join_none
    end
  end

  // Measure after a warm-up, counting only flits of hits
  wait_cycles(200);
  begin
    int first;
    longint window_start;
    window_start = cycle;
    first = dat_log.size();
    wait_cycles(window);
    hit_flits   = 0;
    other_flits = 0;
    for (int i = first; i < dat_log.size(); i++) begin
      if (dat_log[i].msg.c4) hit_flits++;
      else other_flits++;
    end
    rate = real'(hit_flits) / 2.0 / real'(cycle - window_start);
  end
  wait fork;
  wait_quiet();
  $display(
      "hit bandwidth %0.3f lines per cycle, %0.1f%% of one line every two cycles (%0d non-hit flits)",
      rate, rate * 200.0, other_flits);
  if (rate < 0.45) tb_fail($sformatf("hit bandwidth %0.3f lines per cycle, target 0.45", rate));
endtask

`NB_TOP_TEST(top_hit_bandwidth)
