// Core 4's L(2) counts read hits on a sample-set line that core 5 keeps
// writing back as C2. It saturates at 255 and halves to 127 at core 4's
// next verdict. E counters cannot reach saturation through events, because
// they halve every 128 increments of the core, so only L is driven there.

task automatic top_policy_saturation();
  nb_addr_t line_address;
  logic [63:0] value;
  logic poison;
  logic [31:0] live;
  int rounds;
  int pulses;

  wait_init();
  line_address = llc_line(policy_sample_sets[1], 7, 6);
  tb_check(policy_is_sample(line_address), "saturation test must run in a sample set");
  rounds = 300;
  max_cycles = 2_000_000;
  u_mem.mem_set_read_latency(8, 16);
  policy_reference_on();

  // Core 5 puts the line into the LLC as dirty C2
  l2_store(5, line_address, store_value(5, 0, line_address));
  policy_settle();
  l2_evict(5, line_address);
  policy_settle();
  tb_check(llc_way_of(line_address) >= 0, "dirty live WriteBack did not allocate");

  for (int round = 1; round <= rounds; round++) begin
    // Core 4 hits the C2 line, core 5 takes it from core 4 and writes it
    // back as C2 again
    l2_load(4, line_address, value, poison);
    policy_settle();
    l2_store(5, line_address, store_value(5, round, line_address));
    policy_settle();
    l2_evict(5, line_address);
    policy_settle();
    policy_compare_sets('{policy_sample_sets[1]});
    if (round % 25 == 0 || round >= 254 && round <= 257) begin
      policy_check_core_counters(4, $sformatf("round %0d", round));
      policy_check_core_counters(5, $sformatf("round %0d", round));
    end
  end
  reg_read(NB_LEARN_COUNTERS + 12'(16 * 4), live);
  tb_check(live[23:16] == 8'd255, $sformatf("L(2) of core 4 reads %0d after %0d hits", live[23:16],
                                            rounds));

  // Core 4's own 128 sample evictions publish its verdict and halve L(2)
  pulses = verdict_log.size();
  for (int eviction = 0; eviction < 128; eviction++) begin
    nb_addr_t other;
    other = llc_line(policy_sample_sets[eviction % 4], 32 + eviction, 6);
    l2_load(4, other, value, poison);
    policy_settle();
    l2_evict(4, other);
    policy_settle();
  end
  policy_check_all_registers("after core 4's verdict");
  reg_read(NB_LEARN_COUNTERS + 12'(16 * 4), live);
  tb_check(live[23:16] == 8'd127, $sformatf("L(2) of core 4 reads %0d after halving 255",
                                            live[23:16]));
  tb_check(verdict_log.size() > pulses, "no verdict pulse after core 4's 128th sample eviction");
  u_l2.u_ref.ref_compare_all();
endtask

`NB_TOP_TEST(top_policy_saturation)
