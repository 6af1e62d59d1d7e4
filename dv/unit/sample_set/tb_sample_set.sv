// Unit testbench of the sample-set rule, counted per 1024 sets and per bank at both sizes

module tb_sample_set;

  import nb_pkg::*;

  int unsigned seed = 1;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "tb_sample_set failed");
  endtask

  // The rule in address bits: [13:8] repeat [7:6] three times
  function automatic bit rule_from_address(nb_addr_t addr);
    return (addr[13:12] == addr[7:6]) && (addr[11:10] == addr[7:6]) && (addr[9:8] == addr[7:6]);
  endfunction

  task automatic count_size(int unsigned llc_sets);
    int per_256[];
    int per_1024[];
    int per_bank_256[][4];
    int total;
    per_256 = new[(llc_sets + 255) / 256];
    per_1024 = new[(llc_sets + 1023) / 1024];
    per_bank_256 = new[(llc_sets + 255) / 256];
    total = 0;
    for (int set = 0; set < int'(llc_sets); set++) begin
      nb_addr_t addr;
      bit       sample;
      addr   = nb_addr_t'(set) << NB_LINE_OFFSET_W;
      sample = nb_is_sample_set(nb_llc_set_of(addr[NB_ADDR_W-1:NB_LINE_OFFSET_W], llc_sets));
      if (sample !== rule_from_address(addr)) begin
        fail($sformatf("set %0h at %0d sets disagrees with the address rule", set, llc_sets));
      end
      if (sample) begin
        total++;
        per_256[set/256]++;
        per_1024[set/1024]++;
        per_bank_256[set/256][set%4]++;
      end
    end
    foreach (per_256[i]) begin
      if (per_256[i] != 4) fail($sformatf("%0d sample sets in block %0d of 256", per_256[i], i));
      for (int bank = 0; bank < 4; bank++) begin
        if (per_bank_256[i][bank] != 1)
          fail($sformatf("bank %0d has %0d in block %0d", bank, per_bank_256[i][bank], i));
      end
    end
    if (llc_sets >= 1024) begin
      foreach (per_1024[i]) begin
        if (per_1024[i] != 16)
          fail($sformatf("%0d sample sets in block %0d of 1024", per_1024[i], i));
      end
    end
    if (total != int'(llc_sets) / 64)
      fail($sformatf("%0d sample sets at %0d sets", total, llc_sets));
    $display("%0d sets: %0d sample sets", llc_sets, total);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end

    // The specification's examples: set 0x055 of bank 1 is one, and so is 0x155
    if (!nb_is_sample_set(11'h055) || !nb_is_sample_set(11'h155)) fail("example sets 0x055, 0x155");
    if (nb_is_sample_set(11'h056) || nb_is_sample_set(11'h015)) fail("neighbours of the example");

    count_size(NB_LLC_SETS_PNR);
    count_size(NB_LLC_SETS_FULL);

    // Tag bits above the set index never change the answer
    for (int i = 0; i < 4096; i++) begin
      nb_line_addr_t line;
      line = nb_line_addr_t'({$urandom(), $urandom()});
      if (nb_is_sample_set(
              nb_llc_set_of(line, NB_LLC_SETS_PNR)
          ) !== rule_from_address(
              {line, 6'b0}
          ))
        fail("random line at the pnr size");
      if (nb_is_sample_set(
              nb_llc_set_of(line, NB_LLC_SETS_FULL)
          ) !== rule_from_address(
              {line, 6'b0}
          ))
        fail("random line at the full size");
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
