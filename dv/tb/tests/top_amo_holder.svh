// Atomics from a core that already holds the line, in S (alone with a clean
// LLC copy, or beside another sharer), in E (with and without an LLC copy)
// and in M (with and without a stale LLC copy). The requester is snooped
// like every other holder and answers as its state says, the atomic
// computes on the newest data, the SF entry is freed and the result is
// placed by the atomic row of the allocation table.

`include "feature_helpers.svh"
`include "amo_helpers.svh"

task automatic top_amo_holder();
  int reached[3];
  int region;

  wait_init();
  region = 24;
  reached = '{0, 0, 0};

  for (int index = 0; index < 12; index++) begin
    nb_addr_t line;
    nb_addr_t address;
    nb_amo_op_e op;
    nb_mesi_e state;
    nb_mesi_e held;
    nb_llc_entry_t entry_before;
    nb_llc_entry_t entry_after;
    nb_core_mask_t presence;
    logic [63:0] word_before;
    logic [63:0] expected_old;
    logic [63:0] expected_word;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] old_value;
    logic [63:0] value;
    logic poison;
    logic dword;
    logic error;
    bit llc_hit;
    longint start;
    int kind;
    int way;
    int snoop;
    int answer;

    kind = index % 6;
    dword = index < 6;
    line = llc_line(200 + index, 1, region);
    address = dword ? line + 8 * (index % 4) : line + 4 * (index % 8);
    op = nb_amo_op_e'(index % 7);
    operand = 64'hC000_0000_0000_0003 + 64'(index);
    compare = 64'd0;

    // Put core 2 in the state of the case
    case (kind)
      0: begin
        l2_load(3, line, value, poison);
        l2_load(2, line, value, poison);
        evict_wait(3, line);
      end
      1: begin
        l2_load(2, line, value, poison);
        l2_load(3, line, value, poison);
      end
      2: l2_load(2, line, value, poison);
      3: l2_store(2, {address[NB_ADDR_W-1:3], 3'd0}, store_value(2, index, line));
      default: begin
        l2_load(3, line, value, poison);
        evict_wait(3, line);
        l2_load(2, line, value, poison);
        if (kind == 5) l2_store(2, {address[NB_ADDR_W-1:3], 3'd0}, store_value(2, index, line));
      end
    endcase
    wait_quiet();
    state = kind <= 1 ? NB_MESI_S : (kind == 3 || kind == 5) ? NB_MESI_M : NB_MESI_E;
    void'(u_l2.l2_holds(2, line, held));
    tb_check(held == state, $sformatf("case %0d: core 2 holds the line in %s, expected %s", index,
                                      held.name(), state.name()));
    presence = sf_presence_of(line);
    tb_check(presence[2], $sformatf("case %0d: core 2 not in presence before its atomic", index));
    llc_hit = llc_entry_of(line, entry_before, way);
    tb_check(llc_hit == (kind == 0 || kind >= 4), $sformatf(
             "case %0d: LLC copy present %0d before the atomic", index, llc_hit));

    // The newest value of the word, from memory or core 2's store
    word_before = memory_word({address[NB_ADDR_W-1:3], 3'd0});
    if (state == NB_MESI_M) word_before = store_value(2, index, line);
    expected_old = dword ? word_before :
        {32'd0, address[2] ? word_before[63:32] : word_before[31:0]};
    if (op == NB_AMO_CAS) compare = expected_old;
    if (dword) begin
      expected_word = nb_ref_features_pkg::amo_new_value(op, 1'b1, expected_old, operand, compare);
    end else begin
      logic [63:0] half;
      half = nb_ref_features_pkg::amo_new_value(op, 1'b0, expected_old, operand, compare);
      expected_word = address[2] ? {half[31:0], word_before[31:0]} :
          {word_before[63:32], half[31:0]};
    end

    start = cycle;
    l2_atomic(2, address, op, dword, operand, compare, old_value, error);
    tb_check(!error && old_value == expected_old, $sformatf(
             "case %0d: %s %0d-bit from core 2 in %s returned %h (error %0d), expected %h", index,
             op.name(), dword ? 64 : 32, state.name(), old_value, error, expected_old));

    // Core 2 was snooped and answered as its state says
    snoop_exchange(2, line_of(line), start, snoop, answer);
    tb_check(snoop >= 0 && snp_log[snoop].msg.op == NB_SNP_INVALIDATE, $sformatf(
             "case %0d: the atomic did not send SnpInvalidate to its own core", index));
    tb_check(answer >= 0, $sformatf("case %0d: core 2 never answered", index));
    tb_check(snprsp_log[answer].msg.has_data == (state != NB_MESI_S) &&
                 snprsp_log[answer].msg.dirty == (state == NB_MESI_M) &&
                 !snprsp_log[answer].msg.final_shared, $sformatf(
             "case %0d: core 2 in %s answered data %0d dirty %0d shared %0d", index, state.name(),
             snprsp_log[answer].msg.has_data, snprsp_log[answer].msg.dirty,
             snprsp_log[answer].msg.final_shared));
    if (kind == 1)
      tb_check(count_snoops(3, line_of(line), start, cycle + 1) == 1, $sformatf(
               "case %0d: the other sharer was not snooped once", index));
    reached[int'(state)-1]++;

    // Nobody holds the line, and the result sits dirty in the LLC
    wait_quiet();
    void'(u_l2.l2_holds(2, line, held));
    tb_check(held == NB_MESI_I, $sformatf("case %0d: core 2 still holds the line", index));
    tb_check(sf_way_of(line) < 0, $sformatf("case %0d: SF entry left after the atomic", index));
    tb_check(llc_entry_of(line, entry_after, way) && entry_after.dirty, $sformatf(
             "case %0d: the result is not dirty in the LLC", index));
    if (llc_hit)
      tb_check(entry_after.cls == entry_before.cls && entry_after.rrpv == entry_before.rrpv, $sformatf(
               "case %0d: an in-place result changed class %0d to %0d or RRPV %0d to %0d", index,
               entry_before.cls, entry_after.cls, entry_before.rrpv, entry_after.rrpv));
    else
      tb_check(entry_after.cls == NB_CLASS_C3 && entry_after.rrpv == 2'd2, $sformatf(
               "case %0d: allocated result has class %0d RRPV %0d, expected C3 at 2", index,
               entry_after.cls, entry_after.rrpv));
    load_expect(5 + index % 8, {address[NB_ADDR_W-1:3], 3'd0}, expected_word, $sformatf(
                "case %0d: word after the atomic", index));
    l2_flush_all();
    wait_quiet();
  end

  $display("atomics from a holder: %0d from S, %0d from E, %0d from M", reached[0], reached[1],
           reached[2]);
  tb_check(reached[0] > 0 && reached[1] > 0 && reached[2] > 0,
           "an atomic from a holder in S, E or M never happened");
endtask

`NB_TOP_TEST(top_amo_holder)
