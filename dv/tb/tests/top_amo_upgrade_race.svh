// An atomic and an Upgrade of one line, in both orders. Cores 3 and 4 share
// the line in S. With the Upgrade first, core 3 gets UpgradeGrant and the
// atomic then takes core 3's dirty data after its CompAck. With the atomic
// first, the SF entry is freed, so core 3's Upgrade is served as a
// ReadUnique and gets DAT in M holding the atomic's result, which hits dirty
// in the LLC. Rounds change the atomic between a 64-bit add, a 32-bit signed
// minimum on the upper half and a 64-bit compare-and-swap.

`include "feature_helpers.svh"
`include "amo_helpers.svh"

task automatic top_amo_upgrade_race();
  int raced[2];
  wait_init();
  raced = '{0, 0};

  for (int round = 0; round < 6; round++) begin
    nb_addr_t line;
    nb_addr_t address;
    nb_amo_op_e op;
    logic dword;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] base_word;
    logic [63:0] expected_old;
    logic [63:0] expected_word;
    logic [63:0] store_word;
    logic [63:0] old_value;
    logic error;
    bit atomic_first;
    longint start;
    int upgrade;
    int atomic;
    int atomic_answer;
    int grant;
    int snoop;
    int answer;
    int way;
    nb_sf_entry_t sf_entry;
    nb_llc_entry_t llc_entry;

    atomic_first = round % 2 == 1;
    line = llc_line(170 + round, 1, 20);
    base_word = memory_word(line);
    store_word = store_value(3, round + 1, line + 8);
    case (round / 2)
      0: begin
        op = NB_AMO_ADD;
        dword = 1'b1;
        address = line;
        operand = 64'd9;
        compare = 64'd0;
      end
      1: begin
        op = NB_AMO_SMIN;
        dword = 1'b0;
        address = line + 4;
        operand = 64'h8000_0001;
        compare = 64'd0;
      end
      default: begin
        op = NB_AMO_CAS;
        dword = 1'b1;
        address = line;
        operand = 64'h0F0F_0F0F_0F0F_0F0F;
        compare = base_word;
      end
    endcase
    if (dword) begin
      expected_old  = base_word;
      expected_word = nb_ref_features_pkg::amo_new_value(op, dword, base_word, operand, compare);
    end else begin
      logic [63:0] high;
      expected_old = {32'd0, base_word[63:32]};
      high = nb_ref_features_pkg::amo_new_value(op, dword, expected_old, operand, compare);
      expected_word = {high[31:0], base_word[31:0]};
    end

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
          l2_atomic(5, address, op, dword, operand, compare, old_value, error);
        end
      join
      upgrade = find_req(3, line_of(line), start);
      tb_check(req_log[upgrade].msg.op == NB_REQ_UPGRADE, "core 3 did not send an Upgrade");
      grant = find_rsp(3, req_log[upgrade].msg.txn, start);
      tb_check(grant >= 0 && rsp_log[grant].msg.op == NB_RSP_UPGRADE_GRANT,
               "the Upgrade that came first got no UpgradeGrant");
      tb_check(!rsp_log[grant].msg.dirty, "UpgradeGrant dirty with no dirty LLC copy");
      tb_check(!error && old_value == expected_old, $sformatf(
               "atomic after the Upgrade returned %h, expected %h", old_value, expected_old));
      atomic = find_req(5, line_of(line), start);
      atomic_answer = find_dat(5, req_log[atomic].msg.txn, start);
      if (req_log[atomic].cycle < rsp_log[grant].cycle) begin
        int compack;
        raced[0]++;

        // The atomic waited for the CompAck, then took core 3's dirty data
        compack = find_ack(3, rsp_log[grant].msg.trk, longint'(rsp_log[grant].cycle));
        tb_check(compack >= 0 && dat_log[atomic_answer].cycle > ack_log[compack].cycle,
                 "the atomic answered before the Upgrade's CompAck");
        snoop_exchange(3, line_of(line), longint'(rsp_log[grant].cycle), snoop, answer);
        tb_check(snoop >= 0 && snp_log[snoop].msg.op == NB_SNP_INVALIDATE,
                 "the atomic did not send SnpInvalidate to the new owner");
        tb_check(answer >= 0 && snprsp_log[answer].msg.has_data && snprsp_log[answer].msg.dirty,
                 "the new owner's answer to the atomic carried no dirty data");
      end
    end else begin
      // Core 3 answers the atomic's snoop late, and its Upgrade goes meanwhile
      l2_set_snoop_delay(3, 200, 250);
      fork
        l2_atomic(5, address, op, dword, operand, compare, old_value, error);
        begin
          while (count_snoops(3, line_of(line), start, cycle + 1) == 0) @(posedge clk);
          l2_store(3, line + 8, store_word);
        end
      join
      tb_check(!error && old_value == expected_old, $sformatf(
               "atomic before the Upgrade returned %h, expected %h", old_value, expected_old));
      upgrade = -1;
      foreach (req_log[i])
      if (upgrade < 0 && longint'(req_log[i].cycle) >= start && req_log[i].msg.core == 4'd3)
        upgrade = i;
      tb_check(upgrade >= 0, "core 3 sent no request");
      atomic = find_req(5, line_of(line), start);
      atomic_answer = find_dat(5, req_log[atomic].msg.txn, start);
      if (req_log[upgrade].msg.op == NB_REQ_UPGRADE && atomic_answer >= 0 &&
          req_log[upgrade].cycle < dat_log[atomic_answer].cycle) begin
        int reply;
        raced[1]++;

        // Served as a ReadUnique on a dirty LLC hit with no other holder
        reply = find_dat(3, req_log[upgrade].msg.txn, start);
        tb_check(reply >= 0, "the Upgrade after the atomic got no DAT");
        tb_check(find_rsp(3, req_log[upgrade].msg.txn, start) < 0,
                 "the Upgrade after the atomic got an RSP");
        tb_check(dat_log[reply].msg.data[63:0] == expected_word, $sformatf(
                 "the Upgrade's DAT holds %h, expected the atomic's result %h",
                 dat_log[reply].msg.data[63:0], expected_word));
        tb_check(dat_log[reply].msg.state == NB_MESI_M && dat_log[reply].msg.c4, $sformatf(
                 "the Upgrade's DAT granted state %0d with c4 %0d, expected M (3) with c4",
                 dat_log[reply].msg.state, dat_log[reply].msg.c4));
      end
    end
    l2_set_snoop_delay(3, 0, 0);
    l2_set_snoop_delay(4, 0, 0);
    wait_quiet();

    // Core 3 owns the line after the atomic, or nobody does after the Upgrade
    if (atomic_first) begin
      tb_check(sf_entry_of(line, sf_entry) && sf_entry.excl && sf_entry.presence == 16'h0008,
               $sformatf("SF after atomic then Upgrade: presence %h excl %0d, expected core 3 alone",
                         sf_entry.presence, sf_entry.excl));
      tb_check(llc_entry_of(line, llc_entry, way) && !llc_entry.dirty,
               "the LLC copy is missing or still dirty after the read-unique hit");
    end else begin
      tb_check(sf_way_of(line) < 0, "SF entry left after the atomic that followed the Upgrade");
      tb_check(llc_entry_of(line, llc_entry, way) && llc_entry.dirty,
               "the atomic's result is not dirty in the LLC");
    end
    load_expect(6, line, expected_word, "atomic result after the race");
    load_expect(6, line + 8, store_word, "store after the race");
  end
  $display("races reached: %0d with the Upgrade first, %0d with the atomic first", raced[0],
           raced[1]);
  tb_check(raced[0] > 0, "window not reached: no atomic arrived during an Upgrade");
  tb_check(raced[1] > 0, "window not reached: no Upgrade arrived during an atomic");
endtask

`NB_TOP_TEST(top_amo_upgrade_race)
