// Errors written into the tag, SF and data arrays by backdoor while all
// sixteen cores run. The injections go into sets the traffic never touches,
// so no backdoor write races a pipeline write. Single-bit errors must be
// corrected and counted once, double-bit errors must return poison and be
// logged, the first-error record must name each error, and every core must
// keep finishing accesses throughout.

// Flip data bits of one way of an LLC tag row, or of an SF row
task automatic flip_llc_tag_bits(input nb_addr_t address, input int first_bit, input int second_bit);
  llc_row_t row;
  int way;
  way = llc_way_of(address);
  if (way < 0) tb_fail($sformatf("line %h not in the LLC for tag injection", address));
  row = llc_row_read(int'(address[7:6]), llc_set_of(address) >> 2);
  row[way*LLC_WAY_BITS+first_bit] ^= 1'b1;
  if (second_bit >= 0) row[way*LLC_WAY_BITS+second_bit] ^= 1'b1;
  llc_row_write(int'(address[7:6]), llc_set_of(address) >> 2, row);
endtask

task automatic flip_sf_bits(input nb_addr_t address, input int first_bit, input int second_bit);
  sf_row_t row;
  int way;
  int row_index;
  way = sf_way_of(address);
  if (way < 0) tb_fail($sformatf("line %h has no SF entry for injection", address));
  row_index = (int'(address[NB_LINE_OFFSET_W+:NB_SF_SET_W]) % (2 * LLC_SETS)) >> 2;
  row = sf_row_read(int'(address[7:6]), row_index);
  row[way*SF_WAY_BITS+first_bit] ^= 1'b1;
  if (second_bit >= 0) row[way*SF_WAY_BITS+second_bit] ^= 1'b1;
  sf_row_write(int'(address[7:6]), row_index, row);
endtask

task automatic flip_data_bit(input nb_addr_t address, input int bit_index);
  data_row_t row;
  int way;
  int row_index;
  way = llc_way_of(address);
  if (way < 0) tb_fail($sformatf("line %h not in the LLC for data injection", address));
  row_index = (((llc_set_of(address) >> 2) * NB_LLC_WAYS) + way) * 2 + int'(address[5]);
  row = data_row_read(int'(address[7:6]), row_index);
  row[64*int'(address[4:3])+bit_index] ^= 1'b1;
  data_row_write(int'(address[7:6]), row_index, row);
endtask

task automatic expect_count(input logic [NB_APB_ADDR_W-1:0] address, input int expected,
                            input string name);
  logic [31:0] value;
  reg_read(address, value);
  if (int'(value) != expected) tb_fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
endtask

task automatic top_uc5_error_injection();
  localparam int OPERATIONS = 150;
  localparam int WINDOW = 2000;
  // A core's one access may wait behind other cores' operations on its line,
  // so a single core is allowed two windows before it counts as stalled
  localparam int CORE_LIMIT = 2 * WINDOW;
  int sets[$];
  nb_addr_t probe[$];
  bit stop;
  longint last_count;
  longint checked_windows;
  int finished[NB_CORES];
  int seen[NB_CORES];
  int idle[NB_CORES];
  int longest_idle;
  logic [63:0] value;
  logic poison;
  logic [31:0] irq;
  int corrected_data;
  int corrected_tag;
  int corrected_sf;
  int injections;
  int way;
  bit was_dirty;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  scoreboard_allow_poison(1'b1);
  sets = '{8, 9, 10, 11, 200, 201};
  owner_setup(sets, 32, 24);
  l2_set_capacity(12);
  // Cores 13 and 15 hold the SF probe lines through their own traffic, so
  // they get room for every line and never evict a probe
  u_l2.g_core[13].u_l2.set_capacity(256);
  u_l2.g_core[15].u_l2.set_capacity(256);
  u_mem.mem_set_read_latency(20, 80);

  // Probe lines: twelve clean lines in the LLC in sets 100 to 111, and
  // four lines held in S by cores 13 and 15 for the SF injections
  for (int i = 0; i < 12; i++) begin
    probe.push_back(llc_line(100 + i, 1, 25));
    load_expect(14, probe[i], memory_word(probe[i]), "probe line");
    evict_wait(14, probe[i]);
  end
  for (int i = 0; i < 4; i++) begin
    probe.push_back(llc_line(112 + i, 1, 25));
    load_expect(15, probe[12+i], memory_word(probe[12+i]), "SF probe line");
    load_expect(13, probe[12+i], memory_word(probe[12+i]), "SF probe line");
  end
  wait_quiet();

  // Traffic on all sixteen cores, one access per call so that each core's
  // progress is counted
  stop = 1'b0;
  foreach (finished[core]) begin
    finished[core] = 0;
    seen[core] = 0;
    idle[core] = 0;
  end
  longest_idle = 0;
  injections = 0;
  fork
    begin
      for (int core = 0; core < NB_CORES; core++) begin
        fork
          automatic int worker = core;
          for (int operation = 0; operation < OPERATIONS; operation++) begin
            owner_traffic(worker, 1, 40, 500 + NB_CORES * operation + worker);
            finished[worker]++;
          end
        join_none
      end
      wait fork;
      stop = 1'b1;
    end

    // Progress of the slice and of every core with work left
    begin
      last_count = 0;
      checked_windows = 0;
      while (!stop) begin
        wait_cycles(WINDOW);
        if (stop) break;
        if (owner_loads + owner_stores == last_count)
          tb_fail("the slice stalled: no core finished an access in 2000 cycles");
        last_count = owner_loads + owner_stores;
        for (int core = 0; core < NB_CORES; core++) begin
          if (finished[core] >= OPERATIONS || finished[core] != seen[core]) idle[core] = 0;
          else idle[core] += WINDOW;
          if (idle[core] > longest_idle) longest_idle = idle[core];
          if (idle[core] >= CORE_LIMIT)
            tb_fail($sformatf("core %0d finished no access in %0d cycles (%0d of %0d done)", core,
                              idle[core], finished[core], OPERATIONS));
          seen[core] = finished[core];
        end
        checked_windows++;
      end
    end

    begin
      wait_cycles(500);

      // Single-bit data errors: one word of each of probe lines 0 to 3
      corrected_data = 0;
      for (int i = 0; i < 4; i++) begin
        nb_addr_t address;
        address = probe[i] + nb_addr_t'(8 * i);
        way = llc_way_of(probe[i]);
        clear_first_error();
        flip_data_bit(address, 5 + 7 * i);
        corrected_data++;
        load_expect(12, address, memory_word(address), "read of a corrected data word");
        first_error_expect(ERR_KIND_DATA_CE, probe[i], way,
                           $sformatf("data single-bit error in probe line %0d", i));
      end

      // Single-bit tag errors: a tag bit of probe line 4, a check bit of line 5
      clear_first_error();
      way = llc_way_of(probe[4]);
      flip_llc_tag_bits(probe[4], 3, -1);
      load_expect(12, probe[4], memory_word(probe[4]), "read after a tag single-bit error");
      first_error_expect(ERR_KIND_TAG_CE, probe[4], way, "tag single-bit error");
      clear_first_error();
      way = llc_way_of(probe[5]);
      flip_llc_tag_bits(probe[5], NB_LLC_ENTRY_W + 2, -1);
      load_expect(12, probe[5], memory_word(probe[5]), "read after a tag check-bit error");
      first_error_expect(ERR_KIND_TAG_CE, probe[5], way, "tag check-bit error");
      corrected_tag = 2;

      // Single-bit SF errors: a presence bit of one entry, a tag bit of another
      clear_first_error();
      way = sf_way_of(probe[12]);
      flip_sf_bits(probe[12], 33 + 15, -1);
      load_expect(12, probe[12], memory_word(probe[12]), "read after an SF single-bit error");
      first_error_expect(ERR_KIND_SF_CE, probe[12], way, "SF presence-bit error");
      clear_first_error();
      way = sf_way_of(probe[13]);
      flip_sf_bits(probe[13], 4, -1);
      load_expect(12, probe[13], memory_word(probe[13]), "read after an SF single-bit error");
      first_error_expect(ERR_KIND_SF_CE, probe[13], way, "SF tag-bit error");
      corrected_sf = 2;
      injections += corrected_data + corrected_tag + corrected_sf;

      wait_cycles(200);
      expect_count(NB_ERR_DATA_CE_REG, corrected_data, "NB_ERR_DATA_CE");
      expect_count(NB_ERR_TAG_CE_REG, corrected_tag, "NB_ERR_TAG_CE");
      expect_count(NB_ERR_SF_CE_REG, corrected_sf, "NB_ERR_SF_CE");

      // The corrected rows were written back, so reading again counts nothing
      for (int i = 0; i < 4; i++)
        load_expect(13, probe[i] + nb_addr_t'(8 * i), memory_word(probe[i] + nb_addr_t'(8 * i)),
                    "second read of a corrected data word");
      expect_count(NB_ERR_DATA_CE_REG, corrected_data, "NB_ERR_DATA_CE after a second read");

      // Double-bit data error: poison on every read, logged once
      clear_first_error();
      way = llc_way_of(probe[6]);
      inject_data_ue(probe[6]);
      scoreboard_add_poison(probe[6], 2'b01);
      injections++;
      expect_poison(12, probe[6], 1'b1, "read of a double-bit data error");
      first_error_expect(ERR_KIND_DATA_UE, probe[6], way, "data double-bit error");
      expect_poison(13, probe[6], 1'b1, "second read of a double-bit data error");
      expect_count(NB_ERR_DATA_UE, 1, "NB_ERR_DATA_UE");
      reg_read(NB_IRQ_STATUS, irq);
      tb_check(irq[IRQ_DATA_UE], "no DATA_UE interrupt status");

      // Double-bit tag error: the read of another line in the set finds it,
      // and the lost line then comes from memory poisoned by the damaged mark
      clear_first_error();
      way = llc_way_of(probe[7]);
      inject_tag_ue_lost(probe[7], was_dirty);
      tb_check(!was_dirty, "setup: probe line 7 is dirty in the LLC");
      injections++;
      l2_load(12, llc_line(107, 2, 25), value, poison);
      if (poison) poisoned_reads++;
      first_error_expect(ERR_KIND_TAG_UE, probe[7], way, "tag double-bit error");
      expect_poison(12, probe[7], 1'b1, "read of a line lost to a tag double-bit error");

      // Double-bit SF error: a line with no SF entry in the damaged SF set
      // (tags 3 and 5 share probe line 14's SF set) reads poisoned
      clear_first_error();
      way = sf_way_of(probe[14]);
      inject_sf_ue(probe[14]);
      injections++;
      l2_load(12, llc_line(114, 3, 25), value, poison);
      if (poison) poisoned_reads++;
      first_error_expect(ERR_KIND_SF_UE, probe[14], way, "SF double-bit error");
      expect_poison(12, llc_line(114, 5, 25), 1'b1, "read of a line in the damaged SF set");

      wait_cycles(200);
      expect_count(NB_ERR_TAG_UE, 1, "NB_ERR_TAG_UE");
      expect_count(NB_ERR_SF_UE, 1, "NB_ERR_SF_UE");
      reg_read(NB_IRQ_STATUS, irq);
      tb_check(irq[IRQ_TAG_UE] && irq[IRQ_SF_UE], "no TAG_UE or SF_UE interrupt status");
    end
  join
  $display("error injection: %0d progress windows checked, %0d loads, %0d stores, longest core wait %0d cycles",
           checked_windows, owner_loads, owner_stores, longest_idle);
  tb_check(checked_windows >= 2, "window not reached: the injections did not overlap the traffic");
  owner_final_reads();
  report_error_events(injections);
  first_error_verdict();
endtask

`NB_TOP_TEST(top_uc5_error_injection)
