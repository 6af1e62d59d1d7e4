// Full flush with dirty lines in the LLC, dirty and clean lines in the L2s:
// memory holds every written value, the LLC and SF are empty for those lines
// and the values read back.

task automatic top_flush_smoke();
  localparam int Lines = 8;
  nb_addr_t address[Lines];
  logic [63:0] stored[Lines];
  logic [31:0] value;
  nb_mesi_e state;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");

  // Lines 0 to 3 dirty in the LLC, 4 and 5 dirty in L2s, 6 and 7 clean in L2s
  for (int i = 0; i < Lines; i++) begin
    address[i] = llc_line(20 + 7 * i, 3 + i);
    stored[i]  = (i < 6) ? store_value(i, i, address[i]) : memory_word(address[i]);
    if (i < 6) l2_store(i, address[i], stored[i]);
    else load_expect(i, address[i], stored[i], "clean read");
    if (i < 4) evict_wait(i, address[i]);
  end
  wait_quiet();
  for (int i = 0; i < 4; i++) begin
    tb_check(llc_way_of(address[i]) >= 0, $sformatf("line %0d did not allocate", i));
  end

  full_flush();

  for (int i = 0; i < Lines; i++) begin
    tb_check(u_mem.mem_read_word(address[i]) == stored[i],
             $sformatf("memory holds %h for line %0d, expected %h", u_mem.mem_read_word(address[i]),
                       i, stored[i]));
    tb_check(llc_way_of(address[i]) < 0, $sformatf("line %0d still in the LLC", i));
    tb_check(sf_way_of(address[i]) < 0, $sformatf("line %0d still in the SF", i));
    tb_check(!u_l2.l2_holds(i, address[i], state), $sformatf("core %0d still holds line %0d", i, i));
  end
  reg_read(NB_PART_BASE + 8, value);
  tb_check(value == 0, $sformatf("partition 0 occupancy %0d after the flush", value));

  for (int i = 0; i < Lines; i++) begin
    load_expect(15, address[i], stored[i], $sformatf("line %0d after the flush", i));
  end
  wait_quiet();
endtask

`NB_TOP_TEST(top_flush_smoke)
