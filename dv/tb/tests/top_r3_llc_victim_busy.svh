// An atomic and a stash that own an LLC way while they wait for an owner's
// snoop answer race a write-back allocation into the same full set, and a
// set/way clean-invalidate is aimed at the atomic's way. No other operation
// may take or touch the busy way.

`include "feature_helpers.svh"
`include "amo_helpers.svh"

// Fill a set with sixteen clean lines, all at RRPV 0 after a read hit, so
// the plain victim choice would take way 0 (the target line).
task automatic fill_set_hit(input int set, input int region, input int first_core,
                            output nb_addr_t lines[$]);
  logic [63:0] value;
  logic poison;
  lines.delete();
  for (int tag = 0; tag < NB_LLC_WAYS; tag++) lines.push_back(llc_line(set, tag, region));
  foreach (lines[i]) begin
    l2_load(first_core, lines[i], value, poison);
    evict_wait(first_core, lines[i]);
  end
  wait_quiet();
  foreach (lines[i]) l2_load(first_core + 1 + i % 4, lines[i], value, poison);
  wait_quiet();
endtask

task automatic top_r3_llc_victim_busy();
  nb_addr_t lines[$];
  nb_addr_t target;
  nb_addr_t newcomer;
  logic [63:0] owner_value;
  logic [63:0] newcomer_value;
  logic [63:0] old_value;
  logic [7:0] payload[$];
  logic [1:0] resp;
  logic error;
  logic [63:0] words[$];
  nb_llc_entry_t entry;
  int way;
  int answer;
  bit stash_done;
  io_posted_t stash_write;
  longint command_written;
  longint start;

  wait_init();

  // Atomic against a write-back allocation
  fill_set_hit(90, 3, 0, lines);
  target = lines[0];
  newcomer = llc_line(90, NB_LLC_WAYS + 1, 3);
  owner_value = store_value(1, 1, target);
  l2_store(1, target, owner_value);
  newcomer_value = store_value(8, 1, newcomer);
  l2_store(8, newcomer, newcomer_value);
  wait_quiet();
  l2_set_snoop_delay(1, 300, 300);
  start = cycle;
  fork
    begin
      l2_atomic(9, target, NB_AMO_ADD, 1'b1, 64'd17, 64'd0, old_value, error);
      tb_check(!error && old_value == owner_value, $sformatf(
               "atomic returned %h error %0d, expected %h", old_value, error, owner_value));
    end
    begin
      while (count_snoops(1, line_of(target), start, cycle + 1) == 0) @(posedge clk);
      evict_wait(8, newcomer);
      tb_check(find_dat(9, req_log[find_req(9, line_of(target), start)].msg.txn, start) < 0,
               "window not reached: the atomic finished before the write-back took effect");
    end
  join
  l2_set_snoop_delay(1, 0, 0);
  wait_quiet();

  // The result stays dirty in way 0, the newcomer took another way, and
  // nothing of the target went to memory
  tb_check(llc_entry_of(target, entry, way) && way == 0 && entry.dirty, $sformatf(
           "atomic result in way %0d dirty %0d, expected dirty in way 0", way, entry.dirty));
  tb_check(llc_way_of(newcomer) > 0, $sformatf("the newcomer is in way %0d", llc_way_of(newcomer)));
  tb_check(count_mem(1'b1, line_of(target), start) == 0,
           "the target went to memory although its atomic hit in the LLC");
  load_expect(10, target, owner_value + 64'd17, "atomic result");
  load_expect(11, newcomer, newcomer_value, "allocated line");

  // Stash against a write-back allocation
  fill_set_hit(91, 3, 0, lines);
  target = lines[0];
  newcomer = llc_line(91, NB_LLC_WAYS + 1, 3);
  owner_value = store_value(1, 2, target);
  l2_store(1, target, owner_value);
  newcomer_value = store_value(8, 2, newcomer);
  l2_store(8, newcomer, newcomer_value);
  wait_quiet();
  l2_set_snoop_delay(1, 300, 300);
  for (int i = 0; i < 8; i++) payload.push_back(8'(8'h51 + i));
  start = cycle;
  fork
    begin
      stash_done = 1'b0;
      io_post(target + 8, payload, 1'b1, 4'd0, 8'd3, stash_write);
      io_finish(stash_write, resp);
      stash_done = 1'b1;
      tb_check(resp == 2'b00, "stash not OKAY");
    end
    begin
      while (count_snoops(1, line_of(target), start, cycle + 1) == 0) @(posedge clk);
      evict_wait(8, newcomer);
      tb_check(!stash_done, "window not reached: the stash finished before the write-back");
    end
  join
  l2_set_snoop_delay(1, 0, 0);
  wait_quiet();
  load_expect(10, target, owner_value, "stashed line, owner's word");
  load_expect(
      10, target + 8, {
      payload[7], payload[6], payload[5], payload[4], payload[3], payload[2], payload[1], payload[0]
      }, "stashed line, I/O word");
  load_expect(11, newcomer, newcomer_value, "allocated line");

  // Set/way clean-invalidate aimed at the way an atomic owns
  fill_set_hit(92, 3, 0, lines);
  target = lines[0];
  owner_value = store_value(1, 3, target);
  l2_store(1, target, owner_value);
  wait_quiet();
  l2_set_snoop_delay(1, 300, 300);
  start = cycle;
  fork
    l2_atomic(9, target, NB_AMO_SWAP, 1'b1, 64'h5157_5157_5157_5157, 64'd0, old_value, error);
    begin
      while (count_snoops(1, line_of(target), start, cycle + 1) == 0) @(posedge clk);
      // The target was allocated first into an empty set, so it sits in way 0
      reg_write(NB_MAINT_SETWAY, {12'd0, 4'd0, 5'd0, 11'(92)});
      reg_write(NB_MAINT_CMD, 32'(MAINT_SETWAY_CLEAN_INVALIDATE));
      command_written = cycle;
    end
  join
  tb_check(!error && old_value == owner_value, "atomic under set/way returned a wrong old value");
  tb_check(command_written < longint'(dat_log[find_dat(9, req_log[find_req(9, line_of(target), start)].msg.txn, start)].cycle),
           "window not reached: the set/way command came after the atomic's answer");
  wait_status(STATUS_MAINT_DONE, 5000, "set/way clean-invalidate");
  wait_quiet();
  // The command waited for the atomic, then cleaned its result to memory
  tb_check(llc_way_of(target) < 0, "the set/way clean-invalidate left the atomic's line in way 0");
  tb_check(memory_word(target) == 64'h5157_5157_5157_5157, $sformatf(
           "memory holds %h after the set/way clean-invalidate, expected the atomic's result",
           memory_word(target)));
  // One memory write, the clean-invalidate's, after the atomic answered
  memory_write_words(line_of(target), 0, start, words);
  tb_check(words.size() == 1 && words[0] === 64'h5157_5157_5157_5157, $sformatf(
           "memory writes of the target were {%s}, expected only the atomic's result",
           words_text(words)));
  answer = atomic_dat(9, target, start);
  foreach (mem_aw_log[i])
  if (mem_aw_log[i].line == line_of(target) && longint'(mem_aw_log[i].cycle) >= start)
    tb_check(mem_aw_log[i].cycle > dat_log[answer].cycle,
             "the set/way write of the target reached memory before the atomic answered");
  l2_set_snoop_delay(1, 0, 0);
  wait_quiet();
  load_expect(10, target, 64'h5157_5157_5157_5157, "atomic result after set/way");
endtask

`NB_TOP_TEST(top_r3_llc_victim_busy)
