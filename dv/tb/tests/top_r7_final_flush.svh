// Sixteen cores store over a region larger than their L2s, so that at the
// flush some lines are M in an L2, some dirty in the LLC and some only in
// memory, and a few SF sets are full. The final flush must write every dirty
// line to memory without refilling the LLC from its back-invalidations.

task automatic top_r7_final_flush();
  int sets[$];
  int held_m;
  longint start;

  wait_init();
  sets = '{20, 21, 22, 23, 150, 151};
  owner_setup(sets, 24, 21);
  l2_set_capacity(10);
  u_mem.mem_set_write_latency(20, 120);
  u_mem.mem_set_reorder(1'b1);
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      owner_traffic(worker, 40, 70, 300 + worker);
    join_none
  end
  wait fork;
  wait_quiet();

  // Lines held in M by L2s when the flush starts
  held_m = 0;
  for (int index = 0; index < owner_lines(); index++) begin
    nb_sf_entry_t entry;
    if (sf_entry_of(owner_line(index), entry) && entry.excl) held_m++;
  end
  $display("at the flush: %0d owner lines have an exclusive holder", held_m);
  tb_check(held_m > 0, "window not reached: no L2 held a line exclusively at the flush");

  start = cycle;
  final_flush_compare();

  // Every word reads back from memory with no LLC hit
  owner_final_reads();
  foreach (dat_log[i])
  if (longint'(dat_log[i].cycle) > start && dat_log[i].msg.c4 && dat_log[i].msg.op == NB_DAT_READ)
    tb_fail("a read after the final flush hit in the LLC");
endtask

`NB_TOP_TEST(top_r7_final_flush)
