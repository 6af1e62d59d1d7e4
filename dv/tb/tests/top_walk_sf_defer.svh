// A full flush meets SF sets that live reads own. Cores 2 and 4 hold a line
// each in M, cores 3 and 5 read them when the SF walk is a few dozen sets
// short of the line's set, and the owners hold their SnpShared answers. The SF walk must pass the owned sets, cover
// the rest of the array, and come back to them once the answers are given.
//
// The deferral and the revisit are counted from the walk's reports
// (pipe_maint_valid_p5 and pipe_maint_p5 of the microarchitecture): an SF
// probe of the set that finds a busy entry, then a later probe of the same
// set that finds none. The ports must agree. Marker lines that core 6 holds
// in other SF sets, on both sides of the owned ones, are all back-invalidated
// while the answers are held, and both holders of each owned line get
// SnpInvalidate after the answer and before FLUSH_DONE.

localparam int SF_DEFER_REGION = 21;
localparam int SF_DEFER_LEAD = 48;

// The tracker checker fails a tracker that stays busy for 4,096 cycles, so the
// answers are held for 3,300 cycles at most
localparam int SF_DEFER_HOLD_LIMIT = 3300;

bit sf_defer_probe_on = 1'b0;
int sf_defer_walk_set = -1;
int sf_defer_busy_probes[int];
int sf_defer_clear_probes[int];

`ifdef NB_SLICE_BACKDOOR
always @(posedge clk) begin
  if (rst_n && sf_defer_probe_on && u_dut.pipe_maint_valid_p5 &&
      !u_dut.pipe_maint_p5.scrub && u_dut.pipe_maint_p5.kind == NB_MAINT_SF_PROBE) begin
    int set;
    set = int'(u_dut.pipe_maint_p5.index) % (2 * LLC_SETS);
    sf_defer_walk_set = set;
    if (u_dut.pipe_maint_p5.sf_busy != '0) sf_defer_busy_probes[set]++;
    else if (sf_defer_busy_probes.exists(set)) sf_defer_clear_probes[set]++;
  end
end
`else
always @(posedge clk) begin
  if (rst_n && sf_defer_probe_on)
    tb_fail("the walk report probe needs the slice's RTL (define NB_SLICE_BACKDOOR)");
end
`endif

function automatic bit sf_defer_invalidated(input int core, input nb_addr_t address,
                                            input longint after, input longint end_cycle);
  foreach (snp_log[i])
  if (longint'(snp_log[i].cycle) >= after && longint'(snp_log[i].cycle) < end_cycle &&
        int'(snp_log[i].msg.core) == core && snp_log[i].msg.line == line_of(address) &&
        snp_log[i].msg.op == NB_SNP_INVALIDATE)
    return 1'b1;
  return 1'b0;
endfunction

function automatic int sf_defer_answers(input int core, input longint after);
  int count;
  count = 0;
  foreach (snprsp_log[i])
  if (longint'(snprsp_log[i].cycle) >= after && int'(snprsp_log[i].msg.core) == core &&
        snprsp_log[i].msg.last)
    count++;
  return count;
endfunction

task automatic top_walk_sf_defer();
  int owned_sets[2];
  int owners[2];
  int readers[2];
  nb_addr_t owned[2];
  logic [63:0] values[2];
  logic [63:0] seen[2];
  logic poisons[2];
  int loads_done;
  longint snooped[2];
  bit passed[2];
  bit revisited[2];
  nb_addr_t markers[$];
  int marker_sets[$];
  longint flush_start;
  longint flush_done;
  longint released;
  int invalidated;
  int events;
  int llc_valid;
  int llc_dirty;
  int sf_valid;
  nb_mesi_e state;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  owned_sets = '{400, 460};
  owners     = '{2, 4};
  readers    = '{3, 5};

  // Owned lines in M, and markers in E spread over the SF sets
  for (int i = 0; i < 2; i++) begin
    owned[i]  = sf_line(owned_sets[i], 900, SF_DEFER_REGION);
    values[i] = store_value(owners[i], 1, owned[i]);
    l2_store(owners[i], owned[i], values[i]);
  end
  for (int set = 5; set < 2 * LLC_SETS; set += 37) marker_sets.push_back(set);
  foreach (owned_sets[i]) begin
    marker_sets.push_back(owned_sets[i] - 1);
    marker_sets.push_back(owned_sets[i] + 1);
  end
  marker_sets.push_back(2 * LLC_SETS - 1);
  foreach (marker_sets[i]) begin
    markers.push_back(sf_line(marker_sets[i], 901, SF_DEFER_REGION));
    load_expect(6, markers[i], memory_word(markers[i]), "marker fill");
  end
  sf_inclusion_point();

  // Each read waits for its owner's answer, which the owner holds
  for (int i = 0; i < 2; i++) l2_set_snoop_delay(owners[i], 1000000, 1000000);
  loads_done = 0;
  for (int i = 0; i < 2; i++) snooped[i] = -1;

  // Flush, and give the answers once every marker is invalidated
  sf_defer_probe_on = 1'b1;
  flush_start = cycle;
  flush_done  = 0;
  released    = 0;
  fork
    begin
      full_flush();
      flush_done = cycle;
    end
    begin
      bit started[2];
      longint held_from;

      // Each read starts when the walk is a few dozen sets short of its set
      started   = '{1'b0, 1'b0};
      held_from = 0;
      while (snooped[0] < 0 || snooped[1] < 0) begin
        @(posedge clk);
        tb_check(flush_done == 0, "window not reached: the flush ended before the reads snooped");
        for (int i = 0; i < 2; i++) begin
          if (!started[i] && sf_defer_walk_set >= owned_sets[i] - SF_DEFER_LEAD) begin
            started[i] = 1'b1;
            if (held_from == 0) held_from = cycle;
            fork
              automatic int index = i;
              begin
                l2_load(readers[index], owned[index], seen[index], poisons[index]);
                loads_done++;
              end
            join_none
          end
          if (started[i] && snooped[i] < 0 && u_l2.l2_held_snoops(owners[i]) > 0) begin
            snooped[i] = cycle;
            tb_check(sf_defer_walk_set < owned_sets[i], $sformatf(
                     "window not reached: the walk was at SF set %0d when the read of set %0d snooped",
                     sf_defer_walk_set, owned_sets[i]));
          end
        end
        tb_check(held_from == 0 || cycle - held_from < 1000, "the reads did not snoop their owners");
      end

      // Give the answers once every marker is invalidated
      invalidated = 0;
      while (invalidated < markers.size() && flush_done == 0 &&
             cycle - held_from < longint'(SF_DEFER_HOLD_LIMIT)) begin
        wait_cycles(16);
        invalidated = 0;
        foreach (markers[i]) if (sf_defer_invalidated(6, markers[i], flush_start, cycle)) invalidated++;
      end
      for (int i = 0; i < 2; i++)
        passed[i] = invalidated == markers.size() && u_l2.l2_held_snoops(owners[i]) > 0 &&
            sf_defer_answers(owners[i], snooped[i]) == 0;
      $display("%0d of %0d markers invalidated %0d cycles into the flush, answers held %0d %0d",
               invalidated, markers.size(), cycle - flush_start, passed[0], passed[1]);
      tb_check(flush_done == 0, "FLUSH_DONE while the reads still waited for their snoop answers");
      tb_check(invalidated == markers.size(), $sformatf(
               "window not reached: %0d of %0d markers invalidated while the owned SF sets were held for %0d cycles",
               invalidated, markers.size(), SF_DEFER_HOLD_LIMIT));
      released = cycle;
      for (int i = 0; i < 2; i++) begin
        l2_set_snoop_delay(owners[i], 0, 0);
        u_l2.l2_release_snoops(owners[i]);
      end
    end
  join
  while (loads_done < 2) @(posedge clk);
  l2_wait_idle();

  sf_defer_probe_on = 1'b0;

  // The walk came back to each owned set after its answer
  events = 0;
  for (int i = 0; i < 2; i++) begin
    int busy;
    int clear;
    busy  = sf_defer_busy_probes.exists(owned_sets[i]) ? sf_defer_busy_probes[owned_sets[i]] : 0;
    clear = sf_defer_clear_probes.exists(owned_sets[i]) ? sf_defer_clear_probes[owned_sets[i]] : 0;
    revisited[i] = sf_defer_invalidated(owners[i], owned[i], released, flush_done) &&
        sf_defer_invalidated(readers[i], owned[i], released, flush_done);
    if (busy > 0 && clear > 0) events++;
    $display("SF set %0d: %0d probes found it busy, %0d later probes found it free, passed while owned %0d, holders invalidated after the answer %0d",
             owned_sets[i], busy, clear, passed[i], revisited[i]);
  end
  $display("flush %0d cycles, answers released at cycle %0d, %0d SF sets deferred and revisited, %0d SF sets found busy in all",
           flush_done - flush_start, released - flush_start, events, sf_defer_busy_probes.num());
  tb_check(events > 0, "window not reached: no SF set deferred and revisited");
  tb_check(events == 2, $sformatf("%0d of 2 owned SF sets deferred and revisited", events));
  for (int i = 0; i < 2; i++) begin
    tb_check(passed[i], $sformatf(
             "the walk did not invalidate every marker while the answer for %h was held",
             owned[i]));
    tb_check(revisited[i], $sformatf(
             "holders of %h (cores %0d and %0d) not both invalidated between the answer and FLUSH_DONE",
             owned[i], owners[i], readers[i]));
  end

  // Outcome: the reads saw the owners' data, memory has it, and nothing is
  // left in an L2, the LLC or the SF
  for (int i = 0; i < 2; i++) begin
    tb_check(seen[i] == values[i] && !poisons[i], $sformatf(
             "core %0d read %h at %h (poison %0d), expected %h", readers[i], seen[i], owned[i],
             poisons[i], values[i]));
    tb_check(memory_word(owned[i]) == values[i], $sformatf(
             "memory holds %h at %h after the flush, expected %h", memory_word(owned[i]),
             owned[i], values[i]));
  end
  for (int core = 0; core < NB_CORES; core++) begin
    foreach (owned[i])
      tb_check(!u_l2.l2_holds(core, owned[i], state), $sformatf(
               "core %0d still holds %h in state %0d after FLUSH_DONE", core, owned[i], state));
    foreach (markers[i])
      tb_check(!u_l2.l2_holds(core, markers[i], state), $sformatf(
               "core %0d still holds marker %h after FLUSH_DONE", core, markers[i]));
  end
  array_census(llc_valid, llc_dirty, sf_valid);
  tb_check(llc_valid == 0 && sf_valid == 0, $sformatf(
           "%0d LLC lines and %0d SF entries left after the flush", llc_valid, sf_valid));
endtask

`NB_TOP_TEST(top_walk_sf_defer)
