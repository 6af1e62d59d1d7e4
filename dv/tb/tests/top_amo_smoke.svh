// Atomics on a line that misses everywhere, on a line held in M by another
// core, on a line its own requester holds, on an LLC hit for every operation
// at both sizes, a misaligned atomic, and two atomics of two cores at once.

// Reference result of an atomic, written from the operation table
function automatic logic [63:0] amo_expect(nb_amo_op_e op, logic dword, logic [63:0] old,
                                           logic [63:0] operand, logic [63:0] compare);
  logic [63:0] mask;
  logic [63:0] a;
  logic [63:0] b;
  logic signed [63:0] a_signed;
  logic signed [63:0] b_signed;
  logic [63:0] result;
  mask = dword ? '1 : 64'h0000_0000_FFFF_FFFF;
  a = old & mask;
  b = operand & mask;
  a_signed = dword ? a : {{32{a[31]}}, a[31:0]};
  b_signed = dword ? b : {{32{b[31]}}, b[31:0]};
  case (op)
    NB_AMO_ADD:  result = a + b;
    NB_AMO_SWAP: result = b;
    NB_AMO_CAS:  result = (a == (compare & mask)) ? b : a;
    NB_AMO_SMIN: result = (a_signed < b_signed) ? a : b;
    NB_AMO_SMAX: result = (a_signed > b_signed) ? a : b;
    NB_AMO_UMIN: result = (a < b) ? a : b;
    default:     result = (a > b) ? a : b;
  endcase
  return result & mask;
endfunction

// Word of a line as the test expects it, 32 or 64 bits at a byte offset
function automatic logic [63:0] word_at(logic [63:0] dword_value, nb_addr_t address, logic dword);
  if (dword) return dword_value;
  return address[2] ? {32'd0, dword_value[63:32]} : {32'd0, dword_value[31:0]};
endfunction

task automatic amo_check(input int core, input nb_addr_t address, input nb_amo_op_e op,
                         input logic dword, input logic [63:0] operand,
                         input logic [63:0] compare, input logic [63:0] expected_old,
                         input string what);
  logic [63:0] old_value;
  logic error;
  l2_atomic(core, address, op, dword, operand, compare, old_value, error);
  tb_check(!error, $sformatf("%s: error answer", what));
  tb_check(old_value == expected_old, $sformatf(
           "%s: old value %h, expected %h", what, old_value, expected_old));
endtask

task automatic top_amo_smoke();
  nb_addr_t miss_line;
  nb_addr_t owned_line;
  nb_addr_t own_line;
  nb_addr_t hit_line;
  nb_addr_t pair_line[2];
  logic [63:0] value;
  logic [63:0] old_value;
  logic [63:0] stored;
  logic [63:0] word;
  logic [63:0] next_word;
  logic error;
  longint start;
  exchange_t exchange;
  int dat_index;
  int overlap;
  nb_amo_op_e ops[7];
  logic [63:0] operands[4];

  wait_init();
  miss_line  = llc_line(21, 3);
  owned_line = llc_line(22, 3);
  own_line   = llc_line(23, 3);
  hit_line   = llc_line(24, 3);

  // 32-bit add on a line held nowhere; the result allocates in the LLC
  value = memory_word(miss_line + 64'h20);
  word = word_at(value, miss_line + 64'h24, 1'b0);
  start = cycle;
  amo_check(0, miss_line + 64'h24, NB_AMO_ADD, 1'b0, 64'd5, 64'd0, word, "add on a miss");
  dat_index = find_dat(0, req_log[find_req(0, line_of(miss_line), start)].msg.txn, start);
  tb_check(dat_index >= 0, "no DAT for the atomic");
  tb_check(dat_log[dat_index].msg.op == NB_DAT_ATOMIC && dat_log[dat_index].msg.last &&
           dat_log[dat_index].msg.state == NB_MESI_I && !dat_log[dat_index].msg.c4,
           "atomic DAT not one flit with op ATOMIC, state I, c4 clear");
  tb_check(dat_log[dat_index].msg.data[255:64] == '0, "atomic DAT not zero above the old value");
  next_word = amo_expect(NB_AMO_ADD, 1'b0, word, 64'd5, 64'd0);
  start = cycle;
  load_expect(1, miss_line + 64'h20, {next_word[31:0], value[31:0]}, "read after add");
  exchange = last_exchange(1, miss_line, start);
  tb_check(exchange.dat >= 0 && dat_log[exchange.dat].msg.c4, "atomic result not in the LLC");
  tb_check(dat_log[exchange.dat].msg.state == NB_MESI_M, "dirty atomic result not granted M");
  tb_check(count_mem(1'b0, line_of(miss_line), start) == 0, "read after atomic went to memory");

  // 64-bit swap on a line core 2 holds in M: core 2 is invalidated and its
  // data is the old value
  stored = store_value(2, 1, owned_line);
  l2_store(2, owned_line, stored);
  start = cycle;
  amo_check(3, owned_line, NB_AMO_SWAP, 1'b1, 64'h1122_3344_5566_7788, 64'd0, stored,
            "swap on an M line");
  tb_check(count_snoops(2, line_of(owned_line), start, cycle) >= 1, "M holder not invalidated");
  load_expect(4, owned_line, 64'h1122_3344_5566_7788, "read after swap");
  load_expect(2, owned_line, 64'h1122_3344_5566_7788, "old holder re-reads after swap");

  // Atomic from a core that holds the line itself
  stored = store_value(5, 1, own_line);
  value = memory_word(own_line + 64'h8);
  l2_store(5, own_line, stored);
  amo_check(5, own_line + 64'h8, NB_AMO_ADD, 1'b1, 64'd7, 64'd0, value, "add by the holder");
  load_expect(5, own_line, stored, "holder's own store kept");
  load_expect(6, own_line + 64'h8, value + 64'd7, "read after own add");

  // Every operation at both sizes on an LLC hit, with signed and unsigned
  // orders that differ
  stored = 64'hFFFF_FFF0_8000_0010;
  l2_store(7, hit_line, stored);
  l2_evict(7, hit_line);
  wait_quiet();
  ops = '{NB_AMO_ADD, NB_AMO_SWAP, NB_AMO_CAS, NB_AMO_SMIN, NB_AMO_SMAX, NB_AMO_UMIN, NB_AMO_UMAX};
  operands = '{64'h0000_0000_0000_0003, 64'hFFFF_FFFF_FFFF_FFFE, 64'h7FFF_FFFF_0000_0001,
               64'h8000_0000_8000_0000};
  value = stored;
  foreach (ops[op_index]) begin
    for (int size = 0; size < 2; size++) begin
      foreach (operands[operand_index]) begin
        logic [63:0] compare;
        nb_addr_t address;
        address = hit_line + ((size == 0) ? 64'h4 : 64'h0);
        word = word_at(value, address, 1'(size));
        compare = (operand_index % 2 == 0) ? word : 64'h1234;
        amo_check(8 + operand_index, address, ops[op_index], 1'(size), operands[operand_index],
                  compare, word, $sformatf("%s size %0d operand %0d", ops[op_index].name(),
                                           size, operand_index));
        next_word = amo_expect(ops[op_index], 1'(size), word, operands[operand_index], compare);
        if (size == 1) value = next_word;
        else value = {next_word[31:0], value[31:0]};
      end
    end
  end
  load_expect(12, hit_line, value, "read after the operation sweep");

  // A misaligned atomic gets the error answer and changes nothing
  l2_atomic(13, hit_line + 64'h4, NB_AMO_ADD, 1'b1, 64'd1, 64'd0, old_value, error);
  tb_check(error, "misaligned 64-bit atomic not answered with an error");
  load_expect(13, hit_line, value, "line changed by a misaligned atomic");

  // Two cores, two lines, at once: both must be in flight together
  pair_line[0] = llc_line(30, 4);
  pair_line[1] = llc_line(31, 4);
  operands[0] = memory_word(pair_line[0]);
  operands[1] = memory_word(pair_line[1]);
  start = cycle;
  fork
    amo_check(14, pair_line[0], NB_AMO_ADD, 1'b1, 64'd1, 64'd0, operands[0], "first of two");
    amo_check(15, pair_line[1], NB_AMO_ADD, 1'b1, 64'd2, 64'd0, operands[1], "second of two");
  join
  overlap = 0;
  begin
    int first_req;
    int second_req;
    int first_dat;
    int second_dat;
    first_req = find_req(14, line_of(pair_line[0]), start);
    second_req = find_req(15, line_of(pair_line[1]), start);
    first_dat = find_dat(14, req_log[first_req].msg.txn, start);
    second_dat = find_dat(15, req_log[second_req].msg.txn, start);
    if (req_log[second_req].cycle < dat_log[first_dat].cycle &&
        req_log[first_req].cycle < dat_log[second_dat].cycle)
      overlap = 1;
  end
  tb_check(overlap == 1, "the two atomics were never in flight together");
  load_expect(0, pair_line[0], operands[0] + 64'd1, "first pair line");
  load_expect(0, pair_line[1], operands[1] + 64'd2, "second pair line");
  wait_quiet();
endtask

`NB_TOP_TEST(top_amo_smoke)
