// An atomic and an Upgrade of one line, in both orders. Cores 3 and 4 share
// the line in S. With the Upgrade first, core 3 gets UpgradeGrant and the
// atomic then takes core 3's data. With the atomic first, the SF entry is
// freed, so core 3's Upgrade gets DAT that holds the atomic's result.

task automatic top_amo_upgrade_race();
  int raced[2];
  wait_init();
  raced = '{0, 0};

  for (int round = 0; round < 6; round++) begin
    nb_addr_t line;
    logic [63:0] base_word;
    logic [63:0] store_word;
    logic [63:0] old_value;
    logic error;
    bit atomic_first;
    longint start;
    int upgrade;
    int atomic;
    int atomic_answer;

    atomic_first = round % 2 == 1;
    line = llc_line(170 + round, 1, 20);
    base_word = memory_word(line);
    store_word = store_value(3, round + 1, line + 8);
    load_expect(3, line, base_word, "sharer 3");
    load_expect(4, line, base_word, "sharer 4");
    wait_quiet();
    start = cycle;

    if (!atomic_first) begin
      // Core 4 answers the Upgrade's snoop late, and the atomic arrives meanwhile
      l2_set_snoop_delay(4, 200, 250);
      fork
        l2_store(3, line + 8, store_word);
        begin
          while (find_req(3, line_of(line), start) < 0) @(posedge clk);
          wait_cycles(10);
          l2_atomic(5, line, NB_AMO_ADD, 1'b1, 64'd9, 64'd0, old_value, error);
        end
      join
      upgrade = find_req(3, line_of(line), start);
      tb_check(req_log[upgrade].msg.op == NB_REQ_UPGRADE, "core 3 did not send an Upgrade");
      tb_check(find_rsp(3, req_log[upgrade].msg.txn, start) >= 0 &&
                   rsp_log[find_rsp(3, req_log[upgrade].msg.txn, start)].msg.op ==
                   NB_RSP_UPGRADE_GRANT, "the Upgrade that came first got no UpgradeGrant");
      tb_check(!error && old_value == base_word, $sformatf(
               "atomic after the Upgrade returned %h, expected %h", old_value, base_word));
      atomic = find_req(5, line_of(line), start);
      atomic_answer = find_dat(5, req_log[atomic].msg.txn, start);
      if (req_log[atomic].cycle < rsp_log[find_rsp(3, req_log[upgrade].msg.txn, start)].cycle)
        raced[0]++;
    end else begin
      // Core 3 answers the atomic's snoop late, and its Upgrade goes meanwhile
      l2_set_snoop_delay(3, 200, 250);
      fork
        l2_atomic(5, line, NB_AMO_ADD, 1'b1, 64'd9, 64'd0, old_value, error);
        begin
          while (count_snoops(3, line_of(line), start, cycle + 1) == 0) @(posedge clk);
          l2_store(3, line + 8, store_word);
        end
      join
      tb_check(!error && old_value == base_word, $sformatf(
               "atomic before the Upgrade returned %h, expected %h", old_value, base_word));
      upgrade = -1;
      foreach (req_log[i])
      if (upgrade < 0 && longint'(req_log[i].cycle) >= start && req_log[i].msg.core == 4'd3)
        upgrade = i;
      tb_check(upgrade >= 0, "core 3 sent no request");
      atomic = find_req(5, line_of(line), start);
      atomic_answer = find_dat(5, req_log[atomic].msg.txn, start);
      if (req_log[upgrade].msg.op == NB_REQ_UPGRADE && atomic_answer >= 0 &&
          req_log[upgrade].cycle < dat_log[atomic_answer].cycle) begin
        int answer;
        raced[1]++;
        answer = find_dat(3, req_log[upgrade].msg.txn, start);
        tb_check(answer >= 0, "the Upgrade after the atomic got no DAT");
        tb_check(dat_log[answer].msg.data[63:0] == base_word + 64'd9, $sformatf(
                 "the Upgrade's DAT holds %h, expected the atomic's result %h",
                 dat_log[answer].msg.data[63:0], base_word + 64'd9));
      end
    end
    l2_set_snoop_delay(3, 0, 0);
    l2_set_snoop_delay(4, 0, 0);
    wait_quiet();
    load_expect(6, line, base_word + 64'd9, "atomic result after the race");
    load_expect(6, line + 8, store_word, "store after the race");
  end
  $display("races reached: %0d with the Upgrade first, %0d with the atomic first", raced[0],
           raced[1]);
  tb_check(raced[0] > 0, "window not reached: no atomic arrived during an Upgrade");
  tb_check(raced[1] > 0, "window not reached: no Upgrade arrived during an atomic");
endtask

`NB_TOP_TEST(top_amo_upgrade_race)
