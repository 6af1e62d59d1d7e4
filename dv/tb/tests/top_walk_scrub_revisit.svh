// The patrol scrubber meets ways that reads keep busy. Every line carries a
// single-bit data error, and reads are timed from the scrubber's position so
// that many hold their way when it arrives. After one round the scrubber must
// have come back to the busy ways and corrected every line in the array.
//
// The scrubber's position and its revisits come from a hierarchical probe of
// nb_scrub, since no port or register shows them. The check reads the data
// arrays through the backdoor (flip_data_bit and data_word_clean come from
// the error tests included before this file).

task automatic top_walk_scrub_revisit();
  nb_addr_t lines[$];
  int slots[$];
  longint revisits;
  longint busy_reports;
  int fired;
  int next;
  int last_slot;
  int dirty_words;
  bit started;

  wait_init();
  max_cycles = 2000000;
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // One clean line in way 0 of 32 sets, 16 scrub slots apart and close to
  // the patrol start, so that the ports do not idle while it gets there
  for (int set = 4; set < 36; set++) begin
    nb_addr_t address;
    address = llc_line(set, 700, 19);
    load_expect(10, address, memory_word(address), "scrub line");
    evict_wait(10, address);
  end
  wait_quiet();
  for (int set = 4; set < 36; set++) begin
    nb_addr_t address;
    int way;
    address = llc_line(set, 700, 19);
    way = llc_way_of(address);
    if (way < 0) begin
      tb_fail($sformatf("line %h is not in the LLC after the fill", address));
      continue;
    end
    flip_data_bit(address + 8, 5);
    lines.push_back(address);
    slots.push_back(set * NB_LLC_WAYS + way);
  end
  last_slot = slots[$];

  // Reads a few slots ahead of the patrol, which visits {set, way} in order
  l2_set_backpressure(0, 0, 50);
  revisits = 0;
  busy_reports = 0;
  fired = 0;
  next = 0;
  started = 1'b0;
  reg_write(NB_SCRUB_CTRL_REG, 32'h0000_0001);
  forever begin
    int position;
    @(posedge clk);
    if (u_dut.u_scrub.report_busy) busy_reports++;
    if (u_dut.u_scrub.advance && u_dut.u_scrub.issued_revisit_q) revisits++;
    position = int'(u_dut.u_scrub.slot_q);
    if (position > 0 && position < slots[0]) started = 1'b1;
    if (!started) continue;
    while (next < lines.size() && position + 2 + (next % 6) >= slots[next]) begin
      if (position < slots[next]) begin
        fork
          automatic nb_addr_t address = lines[next];
          automatic int core = next % NB_CORES;
          begin
            logic [63:0] value;
            logic poison;
            l2_load(core, address, value, poison);
          end
        join_none
        fired++;
      end
      next++;
    end
    if (position > last_slot + NB_LLC_WAYS && !u_dut.u_scrub.revisit_valid_q) break;
  end
  reg_write(NB_SCRUB_CTRL_REG, 32'h0000_0000);
  wait_quiet();
  l2_set_backpressure(0, 0, 0);
  $display("scrub with timed reads: %0d reads, %0d busy ways reported, %0d revisits", fired,
           busy_reports, revisits);
  tb_check(revisits > 0, "window not reached: the scrubber revisited no busy way");

  dirty_words = 0;
  foreach (lines[i]) begin
    if (!data_word_clean(lines[i] + 8)) begin
      dirty_words++;
      if (dirty_words <= 5)
        $display("line %h (scrub slot %0d) still holds its single-bit error", lines[i], slots[i]);
    end
  end
  tb_check(dirty_words == 0, $sformatf(
           "%0d of %0d lines not corrected by one scrub round", dirty_words, lines.size()));
endtask

`NB_TOP_TEST(top_walk_scrub_revisit)
