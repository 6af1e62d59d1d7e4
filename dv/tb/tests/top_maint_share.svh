// Sixteen cores keep the tag pipeline busy with LLC hits while a range
// clean-invalidate runs over 128 dirty LLC lines. Maintenance owns one slot
// in sixteen, so the command must finish within sixteen slots per line plus
// the memory writes, and the hit traffic must stay high while it runs.

task automatic top_maint_share();
  int lines_per_core;
  longint start;
  longint finish;
  longint hit_flits;
  int first;
  bit stop;
  int maint_lines;
  int bound;
  real rate;

  wait_init();
  lines_per_core = 16;
  maint_lines = 128;
  l2_set_backpressure(0, 0, 0);
  u_mem.mem_set_write_latency(60, 60);

  // Hit lines, one per set per core, and the dirty lines the command cleans
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      for (int i = 0; i < lines_per_core; i++) begin
        nb_addr_t address;
        logic [63:0] value;
        logic poison;
        address = llc_line(worker * lines_per_core + i, 1, 23);
        l2_load(worker, address, value, poison);
        l2_evict(worker, address);
      end
    join_none
  end
  wait fork;
  for (int i = 0; i < maint_lines; i++) begin
    nb_addr_t address;
    address = llc_line(i, 2, 23);
    l2_store(i % NB_CORES, address, store_value(i % NB_CORES, 1, address));
    l2_evict(i % NB_CORES, address);
  end
  wait_quiet();

  // Two readers per core over their own lines
  l2_set_capacity(4);
  stop = 1'b0;
  for (int core = 0; core < NB_CORES; core++) begin
    for (int half = 0; half < 2; half++) begin
      fork
        automatic int worker = core;
        automatic int part = half;
        begin
          logic [63:0] state;
          state = random_state(900 + 2 * worker + part);
          while (!stop) begin
            nb_addr_t address;
            logic [63:0] value;
            logic poison;
            address = llc_line(worker * lines_per_core + part * lines_per_core / 2 +
                                   random_below(state, lines_per_core / 2), 1, 23);
            l2_load(worker, address, value, poison);
            if (value !== memory_word(address) || poison)
              tb_fail($sformatf("core %0d read %h at %h", worker, value, address));
          end
        end
      join_none
    end
  end
  wait_cycles(300);

  first = dat_log.size();
  start = cycle;
  maint_range_wait(MAINT_RANGE_CLEAN_INVALIDATE, llc_line(0, 2, 23), llc_line(maint_lines - 1, 2, 23),
              4000, "range clean-invalidate under hit traffic");
  finish = cycle;
  hit_flits = 0;
  for (int i = first; i < dat_log.size(); i++) if (dat_log[i].msg.c4) hit_flits++;
  rate = real'(hit_flits) / 2.0 / real'(finish - start);
  stop = 1'b1;
  wait fork;
  wait_quiet();

  bound = maint_lines * 16 + 2000;
  $display("range command of %0d lines took %0d cycles (bound %0d), hits at %0.3f lines per cycle",
           maint_lines, finish - start, bound, rate);
  tb_check(rate >= 0.3, $sformatf(
           "window not reached: hits ran at %0.3f lines per cycle during the command", rate));
  tb_check(finish - start <= longint'(bound), $sformatf(
           "range command took %0d cycles under traffic, bound %0d", finish - start, bound));
  for (int i = 0; i < maint_lines; i++) begin
    nb_addr_t address;
    address = llc_line(i, 2, 23);
    tb_check(llc_way_of(address) < 0, $sformatf("line %h still in the LLC after the command", address));
    tb_check(memory_word(address) == store_value(i % NB_CORES, 1, address), $sformatf(
             "line %h not in memory after the command", address));
  end
endtask

`NB_TOP_TEST(top_maint_share)
