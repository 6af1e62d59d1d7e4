// Every atomic operation at 32 and 64 bits, on signed and unsigned edges,
// with the old line taken from an L2 owner, the LLC or memory in turn, and
// misaligned atomics that must get an error and change nothing. Expected
// values come from the atomic functions of the feature reference.

typedef struct {
  nb_amo_op_e  op;
  logic        dword;
  logic [63:0] old;
  logic [63:0] operand;
  logic [63:0] compare;
} amo_case_t;

function automatic amo_case_t amo_case(input nb_amo_op_e op, input logic dword,
                                       input logic [63:0] old, input logic [63:0] operand,
                                       input logic [63:0] compare = '0);
  amo_case_t c;
  c.op = op;
  c.dword = dword;
  c.old = old;
  c.operand = operand;
  c.compare = compare;
  return c;
endfunction

task automatic top_amo_ops();
  amo_case_t cases[$];
  int index;

  wait_init();
  for (int op = 0; op < 7; op++) begin
    nb_amo_op_e amo;
    amo = nb_amo_op_e'(op);
    // 32-bit edges
    cases.push_back(amo_case(amo, 1'b0, 64'h0000_0000_7FFF_FFFF, 64'h0000_0000_8000_0000,
                             64'h0000_0000_7FFF_FFFF));
    cases.push_back(amo_case(amo, 1'b0, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_0000_0001,
                             64'h0000_0000_0000_0001));
    cases.push_back(amo_case(amo, 1'b0, 64'h0000_0000_FFFF_FFFE, 64'h1234_5678_0000_0005,
                             64'h0000_0000_FFFF_FFFE));
    // 64-bit edges
    cases.push_back(amo_case(amo, 1'b1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000,
                             64'h7FFF_FFFF_FFFF_FFFF));
    cases.push_back(amo_case(amo, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0002,
                             64'h0000_0000_0000_0000));
    cases.push_back(amo_case(amo, 1'b1, 64'h0000_0001_0000_0000, 64'h0000_0000_FFFF_FFFF,
                             64'h0000_0001_0000_0000));
  end

  index = 0;
  foreach (cases[i]) begin
    amo_case_t c;
    nb_addr_t line;
    nb_addr_t address;
    logic [63:0] neighbour;
    logic [63:0] word_before;
    logic [63:0] old_value;
    logic [63:0] expected_word;
    logic error;
    int source;

    c = cases[i];
    source = i % 3;
    line = llc_line(160 + i % 64, 1 + i / 64, 19);
    // 32-bit cases alternate between the low and high half of a dword, and
    // every third case sits in beat 1
    address = line + nb_addr_t'(8 * (i % 4)) + nb_addr_t'((i % 3 == 2) ? 32 : 0);
    if (!c.dword && i % 2 == 1) address += 4;
    neighbour = store_value(0, i, line);

    // The old word is stored by core 0, which keeps it in M or writes it
    // back to the LLC, or it is written into memory before anyone reads it
    word_before = c.dword ? c.old : (address[2] ? {c.old[31:0], neighbour[31:0]} :
                                                  {neighbour[63:32], c.old[31:0]});
    if (source < 2) begin
      l2_store(0, {address[NB_ADDR_W-1:3], 3'd0}, word_before);
      if (source == 1) evict_wait(0, address);
    end else begin
      logic [1:0][NB_DATA_W-1:0] data;
      logic [1:0] poison;
      u_mem.mem_read_line(line_of(address), data, poison);
      data[address[5]][64*int'(address[4:3])+:64] = word_before;
      u_mem.mem_write_line(line_of(address), data, 2'b00);
    end
    wait_quiet();

    l2_atomic(1 + i % 8, address, c.op, c.dword, c.operand, c.compare, old_value, error);
    tb_check(!error, $sformatf("case %0d: aligned atomic answered with an error", i));
    tb_check(old_value == (c.dword ? c.old : {32'd0, c.old[31:0]}), $sformatf(
             "case %0d: %s %0d-bit returned old %h, expected %h", i, c.op.name(),
             c.dword ? 64 : 32, old_value, c.dword ? c.old : {32'd0, c.old[31:0]}));
    expected_word = nb_ref_features_pkg::amo_new_value(c.op, c.dword, c.old, c.operand, c.compare);
    if (c.dword) begin
      load_expect(9 + i % 6, address, expected_word, $sformatf(
                  "case %0d: %s 64-bit result", i, c.op.name()));
    end else begin
      logic [63:0] dword_after;
      dword_after = address[2] ? {expected_word[31:0], neighbour[31:0]} :
          {neighbour[63:32], expected_word[31:0]};
      load_expect(9 + i % 6, {address[NB_ADDR_W-1:3], 3'd0}, dword_after, $sformatf(
                  "case %0d: %s 32-bit result and its neighbour", i, c.op.name()));
    end
    index++;
  end

  // Misaligned: an error answer, no snoop of the M holder, no change
  begin
    nb_addr_t line;
    logic [63:0] value;
    logic [63:0] old_value;
    logic error;
    longint start;
    line = llc_line(240, 1, 19);
    value = store_value(2, 1, line);
    l2_store(2, line, value);
    wait_quiet();
    start = cycle;
    l2_atomic(3, line + 2, NB_AMO_ADD, 1'b0, 64'd1, 64'd0, old_value, error);
    tb_check(error, "misaligned 32-bit atomic got no error");
    l2_atomic(3, line + 4, NB_AMO_SWAP, 1'b1, 64'd1, 64'd0, old_value, error);
    tb_check(error, "misaligned 64-bit atomic got no error");
    tb_check(count_snoops(2, line_of(line), start, cycle + 1) == 0,
             "a misaligned atomic snooped the holder");
    load_expect(4, line, value, "line after misaligned atomics");
  end
  $display("atomic cases checked: %0d", index);
endtask

`NB_TOP_TEST(top_amo_ops)
