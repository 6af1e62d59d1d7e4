// Every WBB busy, each one waiting for a pass that takes a spare WBB. Intake
// fills 28 WBBs with WriteBacks linked behind reads whose snoops wait at a
// held SNP port, and four back-invalidations of dirty lines take the other
// four. Once the snoops go out, the WriteBacks and the back-invalidations'
// data passes must still finish and every eviction get its WbAck.

task automatic top_wbb_spare_deadlock();
  localparam int Lines = NB_WBBS - NB_WBB_RESERVE;
  localparam int Victims = NB_WBB_RESERVE;
  localparam int Region = 24;
  localparam int VictimSet = 300;
  nb_addr_t owned[$];
  nb_addr_t dirty_held[$];
  nb_addr_t fresh[$];
  int reader_of[$];
  int loads_done;
  int exhausted_cycles;
  longint start;
  longint released;
  logic [63:0] value;
  logic poison;

  wait_init();

  // Cores 0 and 1 own the lines the WriteBacks will carry, core 2 holds
  // twelve dirty lines that fill one SF set
  for (int i = 0; i < Lines; i++) begin
    owned.push_back(sf_line(100 + i, 1, Region));
    reader_of.push_back(4 + (i % 12));
    l2_store(i % 2, owned[i], store_value(i % 2, 1, owned[i]));
  end
  for (int way = 0; way < NB_SF_WAYS; way++) begin
    dirty_held.push_back(sf_line(VictimSet, 2 + way, Region));
    l2_store(2, dirty_held[way], store_value(2, 1, dirty_held[way]));
  end
  for (int j = 0; j < Victims; j++) fresh.push_back(sf_line(VictimSet, 40 + j, Region));
  wait_quiet();

  // Reads of the owned lines snoop their owners and wait at the held port
  hold_channel(CH_SNP, 1'b1);
  start = cycle;
  loads_done = 0;
  for (int i = 0; i < Lines; i++) begin
    automatic int index = i;
    fork
      begin
        logic [63:0] fill;
        logic fill_poison;
        l2_load(reader_of[index], owned[index], fill, fill_poison);
        loads_done++;
      end
    join_none
  end
  for (int waited = 0, seen = 0; seen < Lines; waited++) begin
    seen = 0;
    for (int i = 0; i < Lines; i++) seen += int'(find_req(reader_of[i], line_of(owned[i]), start) >= 0);
    if (waited > 3000) tb_fail("the reads of the owned lines never reached the slice");
    @(posedge clk);
  end
  wait_cycles(30);

  // The owners evict, and each WriteBack links behind its line's read
  for (int i = 0; i < Lines; i++) begin
    automatic int index = i;
    fork
      l2_evict(index % 2, owned[index]);
    join_none
  end
  for (int waited = 0, seen = 0; seen < Lines; waited++) begin
    seen = 0;
    for (int i = 0; i < Lines; i++) seen += int'(find_wb(i % 2, line_of(owned[i]), start) >= 0);
    if (waited > 3000) tb_fail("the slice did not take the WriteBacks of the owned lines");
    @(posedge clk);
  end
  wait_cycles(30);

  // Reads of four new lines in the full SF set back-invalidate dirty lines
  for (int j = 0; j < Victims; j++) begin
    automatic int index = j;
    fork
      begin
        logic [63:0] fill;
        logic fill_poison;
        l2_load(3, fresh[index], fill, fill_poison);
        loads_done++;
      end
    join_none
  end
`ifdef NB_SLICE_BACKDOOR
  for (int waited = 0; u_dut.u_trk.u_alloc.wbb_cnt_q != 0; waited++) begin
    if (waited > 3000)
      tb_fail($sformatf("window not reached: %0d WBBs still free", u_dut.u_trk.u_alloc.wbb_cnt_q));
    @(posedge clk);
  end
`else
  tb_fail("the WBB count needs the slice's RTL (define NB_SLICE_BACKDOOR)");
`endif
  $display("every WBB busy at cycle %0d", cycle);

  // Let the snoops go and wait for every answer to be served
  hold_channel(CH_SNP, 1'b0);
  released = cycle;
  exhausted_cycles = 0;
  for (int waited = 0, acked = 0; acked < Lines || loads_done < Lines + Victims; waited++) begin
    acked = 0;
    for (int i = 0; i < Lines; i++) acked += int'(wbb_ack_cycle(i % 2, owned[i], start) >= 0);
`ifdef NB_SLICE_BACKDOOR
    exhausted_cycles += int'(u_dut.u_trk.u_alloc.wbb_cnt_q == 0);
`endif
    if (waited > 3000) begin
      $display("after the release: %0d of %0d WbAcks, %0d of %0d loads, %0d cycles with no WBB free",
               acked, Lines, loads_done, Lines + Victims, exhausted_cycles);
`ifdef NB_SLICE_BACKDOOR
      for (int w = NB_MSHRS; w < NB_TRACKERS; w++)
        if (u_dut.u_arb.trk_arb_pass_req[w])
          $display("WBB %0d asks for a %s pass of line %h", w, u_dut.u_arb.trk_arb_pass[w].op.name(),
                   u_dut.u_arb.trk_arb_pass[w].line);
`endif
      tb_fail("hang: WBBs wait for a spare WBB that only their own passes could free");
    end
    @(posedge clk);
  end
  $display("every eviction acknowledged %0d cycles after the release", cycle - released);
  wait_quiet();
endtask

`NB_TOP_TEST(top_wbb_spare_deadlock)
