// Memory holds every B response back for long stretches while sixteen cores
// evict dirty lines through two ways per set, so the slice runs at its write
// cap with writes waiting for their B. Reads and the final memory image are
// checked, and the memory model fails any read or write of a line whose
// earlier write still waits for its B.

task automatic top_mem_b_backpressure();
  int sets[$];
  int write_cap;
  int stretches;
  bit traffic_done;
  longint writes_before;

  wait_init();
  write_cap = 8;
  sets = '{60, 61, 62, 63};
  owner_setup(sets, 16, 16);
  l2_set_capacity(6);
  set_partition(2, 16'h0003, 16'hFFFF);
  wait_reclaim();
  for (int core = 0; core < NB_CORES; core++) u_l2.l2_set_partition(core, 4'd2);
  reg_write(NB_MEM_CAPS_REG, {18'd0, 6'(write_cap), 2'd0, 6'd48});
  u_mem.mem_set_read_latency(10, 40);
  u_mem.mem_set_write_latency(4, 20);
  u_mem.mem_set_reorder(1'b1);
  hold_clear();
  hold_counting = 1'b1;
  writes_before = u_mem.aw_count;
  stretches = 0;
  traffic_done = 1'b0;

  fork
    begin
      for (int core = 0; core < NB_CORES; core++) begin
        fork
          automatic int worker = core;
          owner_traffic(worker, 250, 50, 1300 + worker);
        join_none
      end
      wait fork;
      traffic_done = 1'b1;
    end
    begin
      logic [63:0] state;
      state = random_state(1399);
      while (!traffic_done) begin
        u_mem.mem_hold_b(1'b1);
        wait_cycles(300 + random_below(state, 400));
        u_mem.mem_hold_b(1'b0);
        stretches++;
        wait_cycles(40 + random_below(state, 80));
      end
    end
  join
  u_mem.mem_hold_b(1'b0);

  $display("B held by memory in %0d stretches for %0d cycles, %0d memory writes, at most %0d outstanding (cap %0d)",
           stretches, u_mem.b_held_cycles, u_mem.aw_count - writes_before,
           u_mem.max_writes_outstanding, write_cap);
  $display("BREADY held low by the slice: %s", hold_text(HOLD_MEM_B));
  tb_check(u_mem.b_held_cycles >= 1000, $sformatf(
           "window not reached: B held back for only %0d cycles with a write due",
           u_mem.b_held_cycles));
  tb_check(u_mem.aw_count - writes_before >= 200, $sformatf(
           "window not reached: only %0d memory writes", u_mem.aw_count - writes_before));
  spec_check(u_mem.max_writes_outstanding <= write_cap, $sformatf(
             "%0d memory writes outstanding, WRITE_CAP %0d", u_mem.max_writes_outstanding,
             write_cap));
  tb_check(u_mem.max_writes_outstanding == write_cap, $sformatf(
           "window not reached: the slice never had %0d writes outstanding", write_cap));

  owner_final_reads();
  hold_counting = 1'b0;
  for (int core = 0; core < NB_CORES; core++) u_l2.l2_set_partition(core, 4'd0);
  spec_verdict();
endtask

`NB_TOP_TEST(top_mem_b_backpressure)
