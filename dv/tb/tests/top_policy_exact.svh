// Replacement, dead hints, bypass and learning against the reference model,
// one request in flight at a time, in dynamic and then in static mode.

task automatic top_policy_exact();
  int sets[$];
  int operations;
  int tags;
  int mark;
  int pulses_at_switch;
  int dead_messages;
  int dead_notices;
  int notices;
  logic [63:0] state;

  wait_init();
  operations = 1600;
  void'($value$plusargs("ops=%d", operations));
  tags = 24;
  max_cycles = 3_000_000;
  state = random_state(41);
  foreach (policy_sample_sets[i]) sets.push_back(policy_sample_sets[i]);
  foreach (policy_plain_sets[i]) sets.push_back(policy_plain_sets[i]);

  // Small L2s, so every few requests evict, and a short memory latency
  l2_set_capacity(6);
  u_mem.mem_set_read_latency(8, 24);
  policy_reference_on();
  mark = mem_aw_log.size();

  for (int operation = 0; operation < operations; operation++) begin
    int core;
    int set;
    int tag;
    int roll;
    nb_addr_t address;
    nb_mesi_e held;

    // Halfway through, the threshold switches to static with n = 2
    if (operation == operations / 2) begin
      pulses_at_switch = verdict_log.size();
      policy_reg_write(NB_LEARN_CTRL, 32'h0000_0021);
      policy_reg_check(NB_LEARN_CTRL, "static mode");
    end

    // Core 0 carries most of the traffic, mostly in sample sets, so that its
    // counters halve several times. Cores 1 to 3 share its lines.
    core = random_below(state, 100) < 75 ? 0 : 1 + random_below(state, 3);
    if (random_below(state, 100) < 70) set = policy_sample_sets[random_below(state, 4)];
    else set = policy_plain_sets[random_below(state, 4)];
    tag = random_below(state, 100) < 50 ? random_below(state, 6) : random_below(state, tags);
    address = llc_line(set, tag, 3) + nb_addr_t'(8 * random_below(state, 8));
    roll = random_below(state, 100);

    if (roll < 15) begin
      // Evict a line the core holds, if it holds one of the few tried
      bit found;
      found = 1'b0;
      for (int attempt = 0; attempt < 8 && !found; attempt++) begin
        nb_addr_t candidate;
        candidate = llc_line(sets[random_below(state, sets.size())], random_below(state, tags), 3);
        if (u_l2.l2_holds(core, candidate, held)) begin
          l2_evict(core, candidate);
          found = 1'b1;
        end
      end
      if (!found) begin
        logic [63:0] value;
        logic poison;
        l2_load(core, address, value, poison);
      end
    end else if (roll < 25) begin
      u_l2.l2_prefetch(core, address);
    end else if (roll < 45) begin
      l2_store(core, address, store_value(core, operation, address));
    end else begin
      logic [63:0] value;
      logic poison;
      l2_load(core, address, value, poison);
    end
    policy_settle();

    // Every row of the footprint, the verdict and the core's counters
    policy_compare_sets(sets);
    policy_check_verdict_registers($sformatf("after operation %0d", operation));
    policy_check_core_counters(core, $sformatf("after operation %0d", operation));
    if (operation % 64 == 63) begin
      policy_check_all_registers($sformatf("checkpoint after operation %0d", operation));
      policy_reg_check(NB_PART_BASE + 12'h8, "occupancy of partition 0");
      u_l2.u_ref.ref_compare_all();
      tb_check(policy_memory_writes_since(mark) == int'(u_l2.u_ref.memory_writes),
               $sformatf("%0d memory writes after operation %0d, reference model %0d",
                         policy_memory_writes_since(mark), operation, u_l2.u_ref.memory_writes));
    end
    if (operation == operations / 4) begin
      policy_reg_write(NB_STATS_CTRL, 32'h1);
      policy_check_all_registers("after a statistics clear");
    end
  end

  // The run must have seen halvings in both modes and dead evictions
  dead_messages = 0;
  dead_notices = 0;
  notices = 0;
  foreach (wb_log[i]) begin
    if (wb_log[i].msg.last || wb_log[i].msg.op == NB_WB_EVICT_NOTICE) begin
      if (wb_log[i].msg.dead) dead_messages++;
      if (wb_log[i].msg.op == NB_WB_EVICT_NOTICE) notices++;
      if (wb_log[i].msg.op == NB_WB_EVICT_NOTICE && wb_log[i].msg.dead) dead_notices++;
    end
  end
  $display("policy exact: %0d operations, %0d verdict pulses (%0d in dynamic mode), %0d dead eviction messages (%0d notices of %0d), %0d register reads",
           operations, verdict_log.size(), pulses_at_switch, dead_messages, dead_notices, notices,
           policy_register_reads);
  policy_check_all_registers("end");
  u_l2.u_ref.ref_compare_all();
  tb_check(pulses_at_switch >= 2, "fewer than two halvings in dynamic mode");
  tb_check(verdict_log.size() - pulses_at_switch >= 2, "fewer than two halvings in static mode");
  tb_check(dead_messages > 0, "no eviction message carried a dead flag");
  tb_check(dead_notices > 0, "no dead EvictNotice was sent");
endtask

`NB_TOP_TEST(top_policy_exact)
