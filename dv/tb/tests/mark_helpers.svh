// Helpers for the atomic tests under a damaged mark

`ifndef NB_MARK_HELPERS_SVH
`define NB_MARK_HELPERS_SVH

`include "amo_helpers.svh"

localparam logic [NB_APB_ADDR_W-1:0] NB_DAMAGE_COUNT = 12'h244;

// Mark state of a row, read by majority as the slice reads it
function automatic bit llc_row_marked(input nb_addr_t address);
  llc_row_t row;
  logic [2:0] copies;
  row = llc_row_read(int'(address[7:6]), llc_set_of(address) >> 2);
  copies = row[LLC_ROW_BITS-3+:3];
  return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
endfunction

function automatic bit sf_row_marked(input nb_addr_t address);
  sf_row_t row;
  logic [2:0] copies;
  int sf_set;
  sf_set = int'(address[NB_LINE_OFFSET_W+:NB_SF_SET_W]) % (2 * LLC_SETS);
  row = sf_row_read(int'(address[7:6]), sf_set >> 2);
  copies = row[SF_ROW_BITS-3+:3];
  return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
endfunction

// Beats of a line's LLC copy stored with the poison pattern in any word.
// Bit 2 is set when the line is not in the LLC.
function automatic logic [2:0] llc_stored_poison(input nb_addr_t address);
  logic [2:0] poison;
  int way;
  int bank;
  way = llc_way_of(address);
  if (way < 0) return 3'b100;
  bank = int'(address[7:6]);
  poison = '0;
  for (int beat = 0; beat < NB_BEATS; beat++) begin
    data_row_t row;
    row = data_row_read(bank, (((llc_set_of(address) >> 2) * NB_LLC_WAYS) + way) * 2 + beat);
    for (int word = 0; word < 4; word++) begin
      if ((row[256+8*word+:8] ^ u_l2.u_sb.data_check_bits(row[64*word+:64])) == 8'h7F)
        poison[beat] = 1'b1;
    end
  end
  return poison;
endfunction

// W beat poison of the last memory write of a line since a cycle. The W log
// holds two beats per AW in AW order, as memory_write_words assumes.
function automatic bit last_write_poison(input nb_addr_t address, input longint since,
                                         output logic [1:0] poison);
  int last;
  last = -1;
  poison = 'x;
  foreach (mem_aw_log[i]) begin
    if (mem_aw_log[i].line == line_of(address) && longint'(mem_aw_log[i].cycle) >= since) last = i;
  end
  if (last < 0 || 2 * last + 1 >= mem_w_log.size()) return 1'b0;
  poison = {mem_w_log[2*last+1].poison, mem_w_log[2*last].poison};
  return 1'b1;
endfunction

// LLC mark on a set: a clean line of the set loses its tag way to a
// double-bit error, and a read of another line of the set finds it.
// Returns the two lines used, which a test must not reuse for its atomic.
task automatic mark_llc_set(input int set, input int region, input int core,
                            output nb_addr_t used[$]);
  logic [63:0] value;
  logic poison;
  logic [31:0] status;
  logic [31:0] count;
  logic [31:0] count_before;
  bit was_dirty;

  reg_read(NB_DAMAGE_COUNT, count_before);
  used.delete();
  for (int tag = 0; tag < 2; tag++) used.push_back(llc_line(set, tag, region));
  l2_load(core, used[0], value, poison);
  evict_wait(core, used[0]);
  wait_quiet();
  tb_check(llc_way_of(used[0]) >= 0, "setup: the clean WriteBack did not allocate");
  tb_check(!llc_row_marked(used[0]), "setup: the LLC set is marked before the error");
  inject_tag_ue_lost(used[0], was_dirty);
  tb_check(!was_dirty, "setup: the line that takes the tag error is dirty in the LLC");
  l2_load(core + 1, used[1], value, poison);
  wait_quiet();

  tb_check(llc_row_marked(used[0]), $sformatf("LLC set %0d has no damaged mark after the tag error",
                                              set));
  reg_read(NB_DAMAGE_STATUS, status);
  tb_check(status[0], "NB_DAMAGE_STATUS.LLC_MARKED not set after the tag error");
  reg_read(NB_DAMAGE_COUNT, count);
  tb_check(count[15:0] == count_before[15:0] + 16'd1 && count[31:16] == count_before[31:16],
           $sformatf("NB_DAMAGE_COUNT went from %h to %h for one LLC mark", count_before, count));
endtask

// SF mark on a set: a line held by one core loses its SF way to a
// double-bit error, and a read of another line of the set finds it. The
// holder keeps its copy with no SF entry.
task automatic mark_sf_set(input int sf_set, input int region, input int core,
                           output nb_addr_t used[$]);
  logic [63:0] value;
  logic poison;
  logic [31:0] status;
  logic [31:0] count;
  logic [31:0] count_before;

  reg_read(NB_DAMAGE_COUNT, count_before);
  used.delete();
  for (int tag = 0; tag < 2; tag++) used.push_back(sf_line(sf_set, tag, region));
  l2_load(core, used[0], value, poison);
  wait_quiet();
  tb_check(sf_way_of(used[0]) >= 0, "setup: the read made no SF entry");
  tb_check(!sf_row_marked(used[0]), "setup: the SF set is marked before the error");
  inject_sf_ue(used[0]);
  l2_load(core + 1, used[1], value, poison);
  wait_quiet();

  tb_check(sf_row_marked(used[0]), $sformatf("SF set %0d has no damaged mark after the SF error",
                                             sf_set));
  reg_read(NB_DAMAGE_STATUS, status);
  tb_check(status[1], "NB_DAMAGE_STATUS.SF_MARKED not set after the SF error");
  reg_read(NB_DAMAGE_COUNT, count);
  tb_check(count[31:16] == count_before[31:16] + 16'd1 && count[15:0] == count_before[15:0],
           $sformatf("NB_DAMAGE_COUNT went from %h to %h for one SF mark", count_before, count));
endtask

// Atomic whose DAT must come back poisoned. Returns the cycle it was issued.
task automatic atomic_expect_poison(input int core, input nb_addr_t address,
                                    input nb_amo_op_e op, input logic dword,
                                    input logic [63:0] operand, input logic [63:0] compare,
                                    input string what, output longint since);
  logic [63:0] old_value;
  logic failed;
  int dat;

  since = cycle;
  l2_atomic(core, address, op, dword, operand, compare, old_value, failed);
  tb_check(!failed, $sformatf("%s: the atomic got RSP error", what));
  dat = atomic_dat(core, address, since);
  tb_check(dat >= 0, $sformatf("%s: no DAT for the atomic", what));
  $display("%s: %s at %h old value %h poison %0d", what, op.name(), address,
           dat_log[dat].msg.data[63:0], dat_log[dat].msg.poison);
  tb_check(dat_log[dat].msg.poison, $sformatf("%s: the old value came back without poison", what));
  wait_quiet();
endtask

// The scoreboard knows no damaged marks. For a poisoned atomic it poisons
// the beat of the word only, so the test names both beats once the placed
// line has been checked in the array.
function automatic void scoreboard_mark_line(input nb_addr_t address);
  scoreboard_add_poison(address, 2'b11);
endfunction

// Both beats of a line read through one core must be poisoned. The second
// load hits in that core's own copy, which holds the poison of each beat of
// the fill.
task automatic expect_line_poisoned(input int core, input nb_addr_t address, input string what);
  expect_poison(core, {address[NB_ADDR_W-1:NB_LINE_OFFSET_W], 6'd0}, 1'b1,
                $sformatf("%s, beat 0", what));
  expect_poison(core, {address[NB_ADDR_W-1:NB_LINE_OFFSET_W], 6'd32}, 1'b1,
                $sformatf("%s, beat 1", what));
endtask

`endif
