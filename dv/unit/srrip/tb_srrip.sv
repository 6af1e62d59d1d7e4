// Unit testbench of the SRRIP and SF victim choices against models written from the rules

module tb_srrip;

  import nb_pkg::*;

  // SRRIP
  logic        [NB_LLC_WAYS-1:0]                way_valid;
  logic        [NB_LLC_WAYS-1:0][NB_RRPV_W-1:0] way_rrpv;
  logic        [NB_LLC_WAYS-1:0]                candidate;
  logic                                         take_invalid;
  logic                                         victim_found;
  logic                                         victim_invalid;
  nb_llc_way_t                                  victim_way;
  logic        [NB_LLC_WAYS-1:0][NB_RRPV_W-1:0] aged_rrpv;

  nb_srrip dut_srrip (
    .way_valid     (way_valid),
    .way_rrpv      (way_rrpv),
    .candidate     (candidate),
    .take_invalid  (take_invalid),
    .victim_found  (victim_found),
    .victim_invalid(victim_invalid),
    .victim_way    (victim_way),
    .aged_rrpv     (aged_rrpv)
  );

  // SF victim
  logic       [NB_SF_WAYS-1:0] sf_valid;
  logic       [NB_SF_WAYS-1:0] sf_nru;
  logic       [NB_SF_WAYS-1:0] sf_busy;
  nb_sf_way_t                  sf_pointer;
  logic                        sf_found;
  logic                        sf_invalid;
  nb_sf_way_t                  sf_way;

  nb_sf_victim dut_sf (
    .way_valid     (sf_valid),
    .way_nru       (sf_nru),
    .way_busy      (sf_busy),
    .pointer       (sf_pointer),
    .victim_found  (sf_found),
    .victim_invalid(sf_invalid),
    .victim_way    (sf_way)
  );

  int unsigned seed = 1;
  int          checks = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (seed %0d)", reason, seed);
    $fatal(1, "tb_srrip failed");
  endtask

  // Replacement rule: the lowest invalid candidate when invalid ways may be
  // taken, else raise every valid candidate until one reaches 3 and take the
  // lowest of those. Written as that loop, not as a closed form.
  task automatic check_srrip();
    int want_way;
    bit want_invalid;
    int rrpv[NB_LLC_WAYS];
    bit any;
    want_way = -1;
    want_invalid = 1'b0;
    for (int w = 0; w < NB_LLC_WAYS; w++) rrpv[w] = int'(way_rrpv[w]);
    if (take_invalid) begin
      for (int w = NB_LLC_WAYS - 1; w >= 0; w--) begin
        if (candidate[w] && !way_valid[w]) begin
          want_way = w;
          want_invalid = 1'b1;
        end
      end
    end
    if (want_way < 0) begin
      any = 1'b0;
      for (int w = 0; w < NB_LLC_WAYS; w++) if (candidate[w] && way_valid[w]) any = 1'b1;
      if (any) begin
        while (want_way < 0) begin
          for (int w = 0; w < NB_LLC_WAYS && want_way < 0; w++) begin
            if (candidate[w] && way_valid[w] && rrpv[w] == 3) want_way = w;
          end
          if (want_way < 0) begin
            for (int w = 0; w < NB_LLC_WAYS; w++) if (candidate[w] && way_valid[w]) rrpv[w]++;
          end
        end
      end
    end
    #1;
    checks++;
    if (victim_found !== (want_way >= 0)) fail("victim found");
    if (want_way < 0) return;
    if (victim_invalid !== want_invalid) fail("victim invalid");
    if (int'(victim_way) != want_way) begin
      fail($sformatf("victim way %0d, expected %0d", victim_way, want_way));
    end
    for (int w = 0; w < NB_LLC_WAYS; w++) begin
      if (int'(aged_rrpv[w]) != rrpv[w]) fail($sformatf("aged RRPV of way %0d", w));
    end
  endtask

  // SF rule: lowest free way, else first clear NRU bit from the pointer, else
  // first remaining way from the pointer, all over ways that are not busy
  task automatic check_sf();
    int want_way;
    bit want_invalid;
    want_way = -1;
    want_invalid = 1'b0;
    for (int w = 0; w < NB_SF_WAYS && want_way < 0; w++) begin
      if (!sf_busy[w] && !sf_valid[w]) begin
        want_way = w;
        want_invalid = 1'b1;
      end
    end
    for (int k = 0; k < NB_SF_WAYS && want_way < 0; k++) begin
      int w;
      w = (int'(sf_pointer) + k) % NB_SF_WAYS;
      if (!sf_busy[w] && !sf_nru[w]) want_way = w;
    end
    for (int k = 0; k < NB_SF_WAYS && want_way < 0; k++) begin
      int w;
      w = (int'(sf_pointer) + k) % NB_SF_WAYS;
      if (!sf_busy[w]) want_way = w;
    end
    #1;
    checks++;
    if (sf_found !== (want_way >= 0)) fail("SF victim found");
    if (want_way < 0) return;
    if (sf_invalid !== want_invalid) fail("SF victim invalid");
    if (int'(sf_way) != want_way)
      fail($sformatf("SF victim way %0d, expected %0d", sf_way, want_way));
  endtask

  task automatic random_srrip(int valid_pct, int cand_pct);
    for (int w = 0; w < NB_LLC_WAYS; w++) begin
      way_valid[w] = ($urandom_range(99, 0) < valid_pct);
      way_rrpv[w]  = 2'($urandom_range(3, 0));
      candidate[w] = ($urandom_range(99, 0) < cand_pct);
    end
    take_invalid = ($urandom_range(3, 0) != 0);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));

    // The specification's example: ways 0 to 3 allowed and valid with RRPVs
    // 1, 2, 0, 2 give victim 1 and RRPVs 2, 3, 1, 3 before the insertion
    way_valid = '0;
    way_rrpv = '0;
    candidate = '0;
    take_invalid = 1'b1;
    for (int w = 0; w < 4; w++) begin
      way_valid[w] = 1'b1;
      candidate[w] = 1'b1;
    end
    way_rrpv[0] = 2'd1;
    way_rrpv[1] = 2'd2;
    way_rrpv[2] = 2'd0;
    way_rrpv[3] = 2'd2;
    check_srrip();
    if (victim_way != 4'd1 || aged_rrpv[0] != 2'd2 || aged_rrpv[2] != 2'd1 || aged_rrpv[3] != 2'd3) begin
      fail("specification example");
    end

    // Every RRPV pattern of four candidate ways, the others not candidates
    for (int pattern = 0; pattern < 256; pattern++) begin
      way_valid = '1;
      candidate = 16'h0F0F & 16'(($urandom_range(3, 0) == 0) ? 16'hFFFF : 16'h0F0F);
      for (int w = 0; w < NB_LLC_WAYS; w++) way_rrpv[w] = 2'($urandom_range(3, 0));
      for (int w = 0; w < 4; w++) way_rrpv[w] = 2'(pattern >> (2 * w));
      take_invalid = 1'b1;
      check_srrip();
    end

    // Nothing allowed, everything invalid, everything at 3
    candidate = '0;
    check_srrip();
    candidate = '1;
    way_valid = '0;
    check_srrip();
    take_invalid = 1'b0;
    check_srrip();
    way_valid = '1;
    way_rrpv  = '1;
    check_srrip();

    // Random rows at several densities
    for (int i = 0; i < 60000; i++) begin
      random_srrip((i % 3 == 0) ? 100 : 85, (i % 5 == 0) ? 30 : 90);
      check_srrip();
    end

    // SF: every pointer with random rows, then every valid and busy pattern
    for (int i = 0; i < 40000; i++) begin
      for (int w = 0; w < NB_SF_WAYS; w++) begin
        sf_valid[w] = ($urandom_range(9, 0) != 0);
        sf_nru[w]   = ($urandom_range(1, 0) != 0);
        sf_busy[w]  = ($urandom_range(5, 0) == 0);
      end
      if (i % 4 == 0) sf_nru = '1;
      sf_pointer = nb_sf_way_t'(i % NB_SF_WAYS);
      check_sf();
    end
    sf_nru = 12'h5A5;
    sf_pointer = 4'd7;
    for (int pattern = 0; pattern < (1 << NB_SF_WAYS); pattern++) begin
      sf_valid = NB_SF_WAYS'(pattern);
      sf_busy  = NB_SF_WAYS'(pattern * 7);
      check_sf();
    end

    $display("%0d choices checked", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
