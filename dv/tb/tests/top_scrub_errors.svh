// The patrol scrubber finds a single-bit and a double-bit data error and a
// single-bit tag error in resident lines, one at a time, and the first-error
// record names each. The single-bit errors are corrected in the arrays and
// counted once, the double-bit error is rewritten with the poison pattern and
// counted once however many passes follow, and a later read returns the
// corrected data and the poison.

function automatic bit data_word_clean(input nb_addr_t address);
  data_row_t row;
  int way;
  int row_index;
  int word;
  way = llc_way_of(address);
  row_index = (((llc_set_of(address) >> 2) * NB_LLC_WAYS) + way) * 2 + int'(address[5]);
  word = int'(address[4:3]);
  row = data_row_read(int'(address[7:6]), row_index);
  return (u_l2.u_ref.hsiao(8, 64, row[64*word+:64]) ^ row[256+8*word+:8]) == 8'h00;
endfunction

function automatic bit data_word_poison(input nb_addr_t address);
  data_row_t row;
  int way;
  int row_index;
  int word;
  way = llc_way_of(address);
  row_index = (((llc_set_of(address) >> 2) * NB_LLC_WAYS) + way) * 2 + int'(address[5]);
  word = int'(address[4:3]);
  row = data_row_read(int'(address[7:6]), row_index);
  return (u_l2.u_ref.hsiao(8, 64, row[64*word+:64]) ^ row[256+8*word+:8]) == 8'h7F;
endfunction

// Scrubs at the shortest interval until a counter reaches one. The scrubber
// is stopped before each injection, because a scrub pass that reads a tag
// row before the backdoor write and writes it back after would undo it.
task automatic scrub_until_counted(input logic [NB_APB_ADDR_W-1:0] counter, input string what);
  logic [31:0] count;
  int polls;
  reg_write(NB_SCRUB_CTRL_REG, 32'h0010_0001);
  polls = 0;
  do begin
    wait_cycles(500);
    reg_read(counter, count);
    polls++;
    if (polls > 300) tb_fail($sformatf("the scrubber never found the %s", what));
  end while (count == 0);
  tb_check(count == 1, $sformatf("%s counted %0d times on its first scrub", what, count));
endtask

task automatic scrub_stop();
  reg_write(NB_SCRUB_CTRL_REG, 32'h0010_0000);
  wait_quiet();
endtask

task automatic top_scrub_errors();
  nb_addr_t lines[$];
  logic [31:0] count;
  int way;
  int injections;

  wait_init();
  max_cycles = 2000000;
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  u_l2.l2_set_poison_allowed(1'b1);
  for (int i = 0; i < 6; i++) begin
    lines.push_back(llc_line(190 + i, 1, 27));
    load_expect(1, lines[i], memory_word(lines[i]), "scrub line");
    evict_wait(1, lines[i]);
  end
  wait_quiet();
  injections = 0;

  // Single-bit data error
  clear_first_error();
  way = llc_way_of(lines[0]);
  flip_data_bit(lines[0] + 16, 9);
  injections++;
  scrub_until_counted(NB_ERR_DATA_CE_REG, "single-bit data error");
  scrub_stop();
  first_error_expect(ERR_KIND_DATA_CE, lines[0], way, "scrubbed single-bit data error");

  // Double-bit data error
  clear_first_error();
  way = llc_way_of(lines[1]);
  inject_data_ue(lines[1] + 40);
  scoreboard_add_poison(lines[1], 2'b10);
  injections++;
  scrub_until_counted(NB_ERR_DATA_UE, "double-bit data error");
  scrub_stop();
  first_error_expect(ERR_KIND_DATA_UE, lines[1], way, "scrubbed double-bit data error");

  // Single-bit tag error
  clear_first_error();
  way = llc_way_of(lines[2]);
  flip_llc_tag_bits(lines[2], 7, -1);
  injections++;
  scrub_until_counted(NB_ERR_TAG_CE_REG, "single-bit tag error");
  first_error_expect(ERR_KIND_TAG_CE, lines[2], way, "scrubbed single-bit tag error");

  // One more full pass, polling so that the watchdog sees the slice alive
  for (int waited = 0; waited < LLC_SETS * NB_LLC_WAYS * 16 + 1000; waited += 1000) begin
    wait_cycles(1000);
    reg_read(NB_ERR_DATA_UE, count);
    tb_check(count == 1, $sformatf("NB_ERR_DATA_UE rose to %0d on a later scrub pass", count));
  end
  scrub_stop();

  reg_read(NB_ERR_DATA_CE_REG, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_CE %0d after scrub passes over one error", count));
  reg_read(NB_ERR_DATA_UE, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_UE %0d after scrub passes over one error", count));
  reg_read(NB_ERR_TAG_CE_REG, count);
  tb_check(count == 1, $sformatf("NB_ERR_TAG_CE %0d after scrub passes over one error", count));
  tb_check(data_word_clean(lines[0] + 16), "the scrubber left the single-bit data error in place");
  tb_check(data_word_poison(lines[1] + 40), "the double-bit error was not rewritten as poison");

  load_expect(2, lines[0] + 16, memory_word(lines[0] + 16), "corrected word");
  expect_poison(2, lines[1] + 40, 1'b1, "the scrubbed double-bit error");
  load_expect(2, lines[2], memory_word(lines[2]), "line with a corrected tag");
  reg_read(NB_ERR_DATA_UE, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_UE %0d after a read of the poisoned word", count));

  report_error_events(injections);
  first_error_verdict();
endtask

`NB_TOP_TEST(top_scrub_errors)
