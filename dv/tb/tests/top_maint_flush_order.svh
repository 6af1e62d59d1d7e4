// A full flush walks the whole LLC before the SF. The first and last LLC sets
// are full of dirty lines, and lines in M at the L2s have SF entries in the
// first and last SF sets. Every flush snoop must come after the last LLC
// line of those sets was invalidated.

`include "feature_helpers.svh"

localparam int FlushOrderRegion = 41;

longint flush_order_gone[int];
bit     flush_order_watch = 1'b0;

// Cycle at which each watched way of sets 0 and LLC_SETS-1 went invalid
always @(posedge clk) begin
  if (flush_order_watch && rst_n) begin
    for (int index = 0; index < 2 * NB_LLC_WAYS; index++) begin
      int set;
      set = index < NB_LLC_WAYS ? 0 : LLC_SETS - 1;
      if (!flush_order_gone.exists(index) && !llc_entry_at(set, index % NB_LLC_WAYS).valid)
        flush_order_gone[index] = cycle;
    end
  end
end

task automatic top_maint_flush_order();
  nb_addr_t first_lines[$];
  nb_addr_t last_lines[$];
  nb_addr_t held[4];
  logic [63:0] first_values[$];
  logic [63:0] last_values[$];
  logic [63:0] held_values[4];
  bit held_line[nb_line_addr_t];
  longint flush_start;
  longint last_gone;
  longint first_snoop;
  int snoops;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // Every way of the first and last LLC sets dirty
  setway_fill_dirty(0, NB_LLC_WAYS - 1, FlushOrderRegion, first_lines, first_values);
  setway_fill_dirty(LLC_SETS - 1, NB_LLC_WAYS - 1, FlushOrderRegion, last_lines, last_values);
  for (int way = 0; way < NB_LLC_WAYS; way++) begin
    tb_check(llc_entry_at(0, way).valid && llc_entry_at(0, way).dirty &&
             llc_entry_at(LLC_SETS - 1, way).valid && llc_entry_at(LLC_SETS - 1, way).dirty,
             $sformatf("setup: way %0d of the first or last set is not dirty", way));
  end

  // Lines in M with entries in the first two and last two SF sets
  for (int k = 0; k < 4; k++) begin
    int sf_set;
    sf_set = k < 2 ? k : 2 * LLC_SETS - 4 + k;
    held[k] = sf_line(sf_set, 3, FlushOrderRegion + 1);
    held_values[k] = store_value(8 + k, 1, held[k]);
    held_line[line_of(held[k])] = 1'b1;
    l2_store(8 + k, held[k], held_values[k]);
  end
  wait_quiet();
  for (int k = 0; k < 4; k++)
    tb_check(sf_way_of(held[k]) >= 0 && llc_way_of(held[k]) < 0, $sformatf(
             "setup: held line %0d has no SF entry or has an LLC copy", k));

  flush_order_gone.delete();
  flush_order_watch = 1'b1;
  flush_start = cycle;
  full_flush();
  flush_order_watch = 1'b0;

  last_gone = -1;
  for (int index = 0; index < 2 * NB_LLC_WAYS; index++) begin
    tb_check(flush_order_gone.exists(index), $sformatf("way %0d of set %0d is still valid", index %
                                                       NB_LLC_WAYS, index < NB_LLC_WAYS ? 0 :
                                                       LLC_SETS - 1));
    if (flush_order_gone.exists(index) && flush_order_gone[index] > last_gone)
      last_gone = flush_order_gone[index];
  end
  first_snoop = -1;
  snoops = 0;
  foreach (snp_log[i]) begin
    if (longint'(snp_log[i].cycle) < flush_start) continue;
    snoops++;
    if (first_snoop < 0) first_snoop = longint'(snp_log[i].cycle);
    tb_check(held_line.exists(snp_log[i].msg.line) && snp_log[i].msg.op == NB_SNP_INVALIDATE,
             $sformatf("flush snoop %0d of line %h is not a SnpInvalidate of a held line", snoops,
                       snp_log[i].msg.line));
  end
  $display("flush order: last LLC line of the end sets invalidated at %0d, first SF snoop at %0d, %0d snoops, flush started at %0d",
           last_gone, first_snoop, snoops, flush_start);
  tb_check(snoops == 4, $sformatf("%0d flush snoops, expected one per held line", snoops));
  tb_check(first_snoop > last_gone, $sformatf(
           "the SF walk snooped at cycle %0d, before the LLC walk had invalidated its last watched line at %0d",
           first_snoop, last_gone));
  foreach (first_lines[k])
  tb_check(memory_word(first_lines[k]) == first_values[k] &&
           memory_word(last_lines[k]) == last_values[k], $sformatf(
           "the flush lost the dirty data of way %0d in the first or last set", k));
  foreach (held[k])
  tb_check(memory_word(held[k]) == held_values[k], $sformatf(
           "the flush lost held line %0d", k));
endtask

`NB_TOP_TEST(top_maint_flush_order)
