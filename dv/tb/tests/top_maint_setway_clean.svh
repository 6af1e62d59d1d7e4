// Set/way clean of dirty lines at chosen sets and ways, of a clean way and an
// invalid way, and of a way that a waiting atomic owns

`include "feature_helpers.svh"
`include "amo_helpers.svh"

// Fills ways 0 to last of an empty set with dirty lines, one core each
task automatic setway_fill_dirty(input int set, input int last, input int region,
                                 output nb_addr_t lines[$], output logic [63:0] values[$]);
  lines.delete();
  values.delete();
  for (int tag = 0; tag <= last; tag++) begin
    nb_addr_t address;
    address = llc_line(set, tag, region);
    lines.push_back(address);
    values.push_back(store_value(tag % NB_CORES, 100 + set, address));
    l2_store(tag % NB_CORES, address, values[$]);
    evict_wait(tag % NB_CORES, address);
  end
  wait_quiet();
endtask

task automatic setway_clean(input int set, input int way, input string what);
  reg_write(NB_MAINT_SETWAY, (32'(way) << 16) | 32'(set));
  maint_command(MAINT_SETWAY_CLEAN, what);
endtask

task automatic top_maint_setway_clean();
  int sets[$];
  int target_ways[$];
  nb_addr_t lines[$];
  logic [63:0] values[$];
  nb_addr_t target;
  nb_addr_t holder_line;
  logic [63:0] owner_value;
  logic [63:0] old_value;
  logic [63:0] words[$];
  logic error;
  llc_row_t row_before;
  llc_row_t row_after;
  nb_llc_entry_t entry;
  nb_llc_entry_t expected;
  nb_sf_entry_t sf_before;
  nb_sf_entry_t sf_after;
  exchange_t exchange;
  longint start;
  longint command_written;
  int way;
  int answer;
  int cleaned;
  int writes;
  int hits;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  amo_busy_log.delete();
  amo_watch = 1'b1;
  cleaned = 0;
  hits = 0;

  // Dirty lines in one set of each bank, cleaned at ways 0, 3, 9 and 15
  sets = '{40, 41, 42, 43};
  target_ways = '{0, 3, 9, 15};
  foreach (sets[i]) begin
    int set;
    set = sets[i];
    setway_fill_dirty(set, target_ways[i], 23, lines, values);
    target = lines[$];
    way = llc_way_of(target);
    tb_check(llc_entry_of(target, entry, way) && way == target_ways[i] && entry.dirty, $sformatf(
             "set %0d: the last dirty line sits in way %0d dirty %0d, expected dirty in way %0d",
             set, way, entry.dirty, target_ways[i]));
    row_before = llc_row_read(set % NB_BANKS, set / NB_BANKS);
    start = cycle;
    setway_clean(set, target_ways[i], $sformatf("set/way clean of set %0d way %0d", set,
                                                target_ways[i]));
    cleaned++;

    // Memory holds the line, only its dirty bit changed, the other dirty
    // lines of the set stay dirty and untouched
    tb_check(memory_word(target) == values[$], $sformatf(
             "set %0d way %0d: memory holds %h after the set/way clean, expected %h", set,
             target_ways[i], memory_word(target), values[$]));
    writes = count_mem(1'b1, line_of(target), start);
    tb_check(writes == 1, $sformatf("set %0d way %0d: %0d memory writes of the line, expected 1",
                                    set, target_ways[i], writes));
    expected = nb_llc_entry_t'(row_before[target_ways[i]*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
    expected.dirty = 1'b0;
    row_after = llc_row_read(set % NB_BANKS, set / NB_BANKS);
    entry = nb_llc_entry_t'(row_after[target_ways[i]*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
    tb_check(entry == expected, $sformatf(
             "set %0d way %0d: entry %h after the set/way clean, expected %h", set, target_ways[i],
             entry, expected));
    for (int other = 0; other < NB_LLC_WAYS; other++) begin
      if (other == target_ways[i]) continue;
      tb_check(row_after[other*LLC_WAY_BITS+:NB_LLC_ENTRY_W] ==
               row_before[other*LLC_WAY_BITS+:NB_LLC_ENTRY_W], $sformatf(
               "set %0d: way %0d changed under a set/way clean of way %0d", set, other,
               target_ways[i]));
    end
    for (int k = 0; k + 1 < lines.size(); k++)
      tb_check(count_mem(1'b1, line_of(lines[k]), start) == 0, $sformatf(
               "set %0d: the set/way clean of way %0d wrote line %h", set, target_ways[i],
               lines[k]));

    // A read now hits the clean copy, so it is granted E with c4
    start = cycle;
    load_expect(5, target, values[$], "read after the set/way clean");
    exchange = last_exchange(5, target, start);
    tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4 &&
             dat_log[exchange.dat].msg.state == NB_MESI_E, $sformatf(
             "set %0d way %0d: the read after the clean was not a hit granted E", set,
             target_ways[i]));
    if (exchange.dat >= 0 && dat_log[exchange.dat].msg.c4) hits++;
    tb_check(llc_entry_of(target, entry, way) && way == target_ways[i] && !entry.dirty,
             "the hit moved the line or made it dirty");
    evict_wait(5, target);
  end
  wait_quiet();

  // A clean line that core 6 holds: no snoop, no memory write, SF untouched
  holder_line = llc_line(44, 1, 23);
  load_expect(6, holder_line, memory_word(holder_line), "line for the clean way");
  evict_wait(6, holder_line);
  load_expect(6, holder_line, memory_word(holder_line), "holder of the clean way");
  wait_quiet();
  way = llc_way_of(holder_line);
  tb_check(way >= 0 && sf_entry_of(holder_line, sf_before), "clean way or its SF entry missing");
  row_before = llc_row_read(44 % NB_BANKS, 44 / NB_BANKS);
  start = cycle;
  setway_clean(44, way, "set/way clean of a clean way");
  cleaned++;
  tb_check(count_mem(1'b1, line_of(holder_line), start) == 0, "a clean way was written to memory");
  tb_check(count_snoops(6, line_of(holder_line), start, cycle + 1) == 0,
           "a set/way clean snooped an L2");
  tb_check(sf_entry_of(holder_line, sf_after) && sf_after == sf_before,
           "a set/way clean changed the SF entry");
  row_after = llc_row_read(44 % NB_BANKS, 44 / NB_BANKS);
  tb_check(row_after[NB_LLC_WAYS*LLC_WAY_BITS-1:0] == row_before[NB_LLC_WAYS*LLC_WAY_BITS-1:0],
           "a set/way clean of a clean way changed the row");

  // An invalid way: nothing happens and the command still ends
  start = cycle;
  setway_clean(45, 7, "set/way clean of an invalid way");
  cleaned++;
  tb_check(mem_aw_log.size() == 0 || longint'(mem_aw_log[$].cycle) < start,
           "a set/way clean of an invalid way wrote memory");

  // Busy way: an atomic hits the LLC copy and owns its way while core 1,
  // which holds the line in M, delays its snoop answer. The command waits
  // for the atomic and then cleans its result.
  target = llc_line(46, 2, 23);
  load_expect(0, target, memory_word(target), "line for the busy way");
  evict_wait(0, target);
  owner_value = store_value(1, 7, target);
  l2_store(1, target, owner_value);
  wait_quiet();
  way = llc_way_of(target);
  tb_check(way >= 0, "the busy-way line is not in the LLC");
  l2_set_snoop_delay(1, 300, 300);
  amo_busy_log.delete();
  start = cycle;
  fork
    l2_atomic(9, target, NB_AMO_ADD, 1'b1, 64'd5, 64'd0, old_value, error);
    begin
      while (count_snoops(1, line_of(target), start, cycle + 1) == 0) @(posedge clk);
      reg_write(NB_MAINT_SETWAY, (32'(way) << 16) | 32'd46);
      reg_write(NB_MAINT_CMD, 32'(MAINT_SETWAY_CLEAN));
      command_written = cycle;
    end
  join
  tb_check(!error && old_value == owner_value, $sformatf(
           "atomic under the set/way clean returned %h error %0d, expected %h", old_value, error,
           owner_value));
  answer = atomic_dat(9, target, start);
  tb_check(answer >= 0 && command_written < longint'(dat_log[answer].cycle),
           "window not reached: the set/way clean came after the atomic's answer");
  wait_status(STATUS_MAINT_DONE, 5000, "set/way clean of a busy way");
  cleaned++;
  wait_quiet();
  l2_set_snoop_delay(1, 0, 0);
  $display("set/way clean: %0d commands, %0d hits after a clean, %0d busy-way reports", cleaned,
           hits, amo_busy_log.size());
  tb_check(amo_busy_log.size() > 0, "window not reached: the set/way pass never found its way busy");
  tb_check(llc_entry_of(target, entry, way) && !entry.dirty, $sformatf(
           "the atomic's line after the set/way clean: way %0d dirty %0d, expected clean",
           llc_way_of(target), entry.dirty));
  memory_write_words(line_of(target), 0, start, words);
  tb_check(words.size() == 1 && words[0] === owner_value + 64'd5, $sformatf(
           "memory writes of the atomic's line were {%s}, expected only its result",
           words_text(words)));
  foreach (mem_aw_log[i])
  if (mem_aw_log[i].line == line_of(target) && longint'(mem_aw_log[i].cycle) >= start)
    tb_check(answer >= 0 && mem_aw_log[i].cycle > dat_log[answer].cycle,
             "the set/way clean wrote the line before the atomic answered");
  start = cycle;
  load_expect(10, target, owner_value + 64'd5, "read of the atomic's result after the clean");
  exchange = last_exchange(10, target, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4 &&
           dat_log[exchange.dat].msg.state == NB_MESI_E,
           "the read after the busy-way clean was not a hit granted E");
  tb_check(hits == sets.size(), $sformatf("%0d of %0d reads after a clean hit", hits, sets.size()));
  amo_watch = 1'b0;
endtask

`NB_TOP_TEST(top_maint_setway_clean)
