// Core 6's verdict is published at its 128th sample eviction and not before.
// Evictions in ordinary sets and read hits in between do not count.

task automatic top_policy_verdict_128();
  logic [63:0] value;
  logic [63:0] state;
  logic poison;
  logic [31:0] count;
  logic [31:0] counters;
  int plain;
  int wb_index;
  int ack_index;
  longint start;

  wait_init();
  u_mem.mem_set_read_latency(8, 16);
  policy_reference_on();
  state = random_state(43);
  plain = 0;

  for (int eviction = 1; eviction <= 128; eviction++) begin
    nb_addr_t line_address;
    int kind;
    line_address = llc_line(policy_sample_sets[eviction % 4], eviction, 7);
    kind = random_below(state, 4);

    // A mix of classes: prefetched, read, written, and read twice
    if (kind == 0) u_l2.l2_prefetch(6, line_address);
    else if (kind == 2) l2_store(6, line_address, store_value(6, eviction, line_address));
    else l2_load(6, line_address, value, poison);
    if (kind == 3) l2_load(6, line_address, value, poison);
    policy_settle();

    // An ordinary-set eviction between the sample ones
    if (eviction % 3 == 0) begin
      nb_addr_t other;
      other = llc_line(policy_plain_sets[eviction % 4], eviction, 7);
      l2_load(6, other, value, poison);
      policy_settle();
      l2_evict(6, other);
      policy_settle();
      plain++;
    end

    start = cycle;
    l2_evict(6, line_address);
    policy_settle();
    policy_check_core_counters(6, $sformatf("after sample eviction %0d", eviction));

    if (eviction < 128) begin
      reg_read(NB_VERDICT_COUNT, count);
      tb_check(count == 0 && verdict_log.size() == 0,
               $sformatf("verdict published after %0d sample evictions", eviction));
      reg_read(NB_LEARN_COUNTERS + 12'(16 * 6 + 8), counters);
      tb_check(counters[14:8] == 7'(eviction), $sformatf(
               "sample eviction count %0d after %0d sample evictions", counters[14:8], eviction));
    end else begin
      // The pulse trails the WbAck of the 128th by at most 8 cycles
      wb_index = find_wb(6, line_of(line_address), start);
      tb_check(wb_index >= 0, "no message for the 128th sample eviction");
      ack_index = find_rsp(6, wb_log[wb_index].msg.txn, longint'(wb_log[wb_index].cycle));
      tb_check(ack_index >= 0, "no WbAck for the 128th sample eviction");
      tb_check(verdict_log.size() == 1, $sformatf("%0d verdict pulses after the 128th sample eviction",
                                                  verdict_log.size()));
      tb_check(verdict_log[0] >= wb_log[wb_index].cycle &&
               verdict_log[0] <= rsp_log[ack_index].cycle + 8,
               $sformatf("verdict pulse in cycle %0d, WbAck in cycle %0d", verdict_log[0],
                         rsp_log[ack_index].cycle));
      reg_read(NB_VERDICT_COUNT, count);
      tb_check(count == 1, $sformatf("NB_VERDICT_COUNT reads %0d", count));
    end
  end
  policy_check_all_registers("after the verdict");
  u_l2.u_ref.ref_compare_all();
  $display("policy verdict: 128 sample evictions and %0d ordinary ones", plain);
endtask

`NB_TOP_TEST(top_policy_verdict_128)
