// A full flush while sixteen cores keep loading and storing. When the flush
// reports done, every word that was written before the flush started must
// be in memory at least as new as it was then, and the traffic must have
// kept running during the flush. A final flush then compares memory alone.

task automatic top_flush_under_traffic();
  int sets[$];
  int count_at_start[longint];
  longint stores_at_start;
  bit running_at_start;
  longint stores_at_done;
  longint start;
  bit traffic_done;
  int stale;

  wait_init();
  sets = '{30, 31, 32, 33, 34, 35, 160, 161};
  owner_setup(sets, 24, 22);
  l2_set_capacity(8);
  l2_set_backpressure(10, 10, 10);
  u_mem.mem_set_read_latency(20, 100);
  u_mem.mem_set_write_latency(10, 100);
  u_mem.mem_set_reorder(1'b1);
  traffic_done = 1'b0;

  fork
    begin
      for (int core = 0; core < NB_CORES; core++) begin
        fork
          automatic int worker = core;
          owner_traffic(worker, 600, 50, 400 + worker);
        join_none
      end
      wait fork;
      traffic_done = 1'b1;
    end
    begin
      wait_cycles(3000);
      foreach (owner_count[key]) count_at_start[key] = owner_count[key];
      stores_at_start = owner_stores;
      running_at_start = !traffic_done;
      start = cycle;
      full_flush();
      stores_at_done = owner_stores;
      $display("flush took %0d cycles under traffic, %0d stores during it", cycle - start,
               stores_at_done - stores_at_start);
      // The flush takes longer the more traffic runs beside it, so the traffic
      // need not outlast it. Stores must run while it walks.
      tb_check(running_at_start && (stores_at_done - stores_at_start) >= 100,
               "window not reached: the traffic did not run through the flush");

      // Memory holds every word at least as new as at the start. A store
      // counted at the start may still have been on its way, so a word is
      // stale only when memory is older than the value before it.
      stale = 0;
      foreach (count_at_start[key]) begin
        logic [63:0] value;
        int number;
        value = memory_word(nb_addr_t'(key));
        if (value == owner_base[key]) number = 0;
        else number = int'(value[55:32]);
        if (count_at_start[key] >= 2 && number < count_at_start[key] - 1) begin
          stale++;
          if (stale <= 5)
            $display("word %h: memory holds write %0d, %0d were made before the flush", key,
                     number, count_at_start[key]);
        end
      end
      tb_check(stale == 0, $sformatf("%0d words in memory older than at the flush start", stale));
    end
  join
  wait fork;
  owner_final_reads();
  l2_set_backpressure(0, 0, 0);
  final_flush_compare();
endtask

`NB_TOP_TEST(top_flush_under_traffic)
