// The patrol scrubber finds a single-bit and a double-bit data error and a
// single-bit tag error in resident lines. The single-bit errors are
// corrected in the arrays and counted once, the double-bit error is
// rewritten with the poison pattern and counted once however many passes
// follow, and a later read returns the corrected data and the poison.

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

task automatic top_scrub_errors();
  nb_addr_t lines[$];
  logic [31:0] count;
  logic [63:0] value;
  logic poison;
  int polls;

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

  flip_data_bit(lines[0] + 16, 9);
  inject_data_ue(lines[1] + 40);
  scoreboard_add_poison(lines[1], 2'b10);
  flip_llc_tag_bits(lines[2], 7, -1);

  // Two scrub passes at the shortest interval. Only valid ways are read, so
  // a pass over six lines is short, but the walk visits every set.
  reg_write(NB_SCRUB_CTRL_REG, 32'h0010_0001);
  polls = 0;
  do begin
    wait_cycles(500);
    reg_read(NB_ERR_DATA_UE, count);
    polls++;
    if (polls > 300) tb_fail("the scrubber never found the double-bit error");
  end while (count == 0);
  // One more full pass, polling so that the watchdog sees the slice alive
  for (int waited = 0; waited < LLC_SETS * NB_LLC_WAYS * 16 + 1000; waited += 1000) begin
    wait_cycles(1000);
    reg_read(NB_ERR_DATA_UE, count);
    tb_check(count == 1, $sformatf("NB_ERR_DATA_UE rose to %0d on a later scrub pass", count));
  end
  reg_write(NB_SCRUB_CTRL_REG, 32'h0010_0000);
  wait_quiet();

  reg_read(NB_ERR_DATA_CE_REG, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_CE %0d after scrub passes over one error", count));
  reg_read(NB_ERR_DATA_UE, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_UE %0d after scrub passes over one error", count));
  reg_read(NB_ERR_TAG_CE_REG, count);
  tb_check(count == 1, $sformatf("NB_ERR_TAG_CE %0d after scrub passes over one error", count));
  tb_check(data_word_clean(lines[0] + 16), "the scrubber left the single-bit data error in place");
  tb_check(data_word_poison(lines[1] + 40), "the double-bit error was not rewritten as poison");

  load_expect(2, lines[0] + 16, memory_word(lines[0] + 16), "corrected word");
  l2_load(2, lines[1] + 40, value, poison);
  tb_check(poison, "the scrubbed double-bit error reads without poison");
  load_expect(2, lines[2], memory_word(lines[2]), "line with a corrected tag");
  reg_read(NB_ERR_DATA_UE, count);
  tb_check(count == 1, $sformatf("NB_ERR_DATA_UE %0d after a read of the poisoned word", count));
endtask

`NB_TOP_TEST(top_scrub_errors)
