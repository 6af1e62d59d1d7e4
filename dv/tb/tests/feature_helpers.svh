// Helpers for the partition, I/O, atomic and maintenance tests

`ifndef NB_FEATURE_HELPERS_SVH
`define NB_FEATURE_HELPERS_SVH

// ---------------------------------------------------------------------------
// I/O writes and reads, told to the scoreboard
// ---------------------------------------------------------------------------

localparam int IO_MAX_LINES = 8;

typedef struct {
  int            ticket;
  int            count;
  nb_line_addr_t lines [IO_MAX_LINES];
  int            sb_ids[IO_MAX_LINES];
} io_posted_t;

longint io_writes_done = 0;
longint io_reads_done = 0;

function automatic logic [63:0] payload_word(input logic [7:0] payload[$], input int offset);
  logic [63:0] word;
  for (int i = 0; i < 8; i++) word[8*i+:8] = payload[offset+i];
  return word;
endfunction

function automatic void payload_fill(output logic [7:0] payload[$], input int bytes,
                                     input logic [7:0] first, input logic [7:0] step);
  payload.delete();
  for (int i = 0; i < bytes; i++) payload.push_back(8'(first + 8'(i) * step));
endfunction

// The scoreboard takes each line operation as pending from the post until B
task automatic io_post(input nb_addr_t address, input logic [7:0] payload[$], input bit stash,
                       input nb_part_t part, input logic [NB_IO_ID_W-1:0] id,
                       output io_posted_t posted);
  nb_ref_features_pkg::io_line_op_t ops[$];
  nb_ref_features_pkg::io_payload_ops(address, payload, ops);
  if (ops.size() > IO_MAX_LINES) tb_fail("I/O write helper: burst spans too many lines");
  posted.count = ops.size();
  foreach (ops[i]) begin
    posted.lines[i]  = ops[i].line;
    posted.sb_ids[i] = u_l2.u_sb.sb_io_write_begin(ops[i].line, ops[i].data, 64'(ops[i].strb));
  end
  u_io.io_write_post(address, payload.size(), payload, stash, part, id, 2'b01, posted.ticket);
endtask

task automatic io_finish(input io_posted_t posted, output logic [1:0] resp);
  u_io.io_write_wait(posted.ticket, resp);
  if (resp == 2'b00) begin
    for (int i = 0; i < posted.count; i++)
    u_l2.u_sb.sb_io_write_end(posted.lines[i], posted.sb_ids[i]);
  end
  io_writes_done++;
endtask

task automatic io_write_checked(input nb_addr_t address, input logic [7:0] payload[$],
                                input bit stash, input nb_part_t part,
                                input logic [NB_IO_ID_W-1:0] id, input string what);
  io_posted_t posted;
  logic [1:0] resp;
  io_post(address, payload, stash, part, id, posted);
  io_finish(posted, resp);
  if (resp != 2'b00) tb_fail($sformatf("%s: I/O write at %h answered BRESP %0d", what, address, resp));
endtask

// A whole-line coherent read, checked against the scoreboard's history
task automatic io_read_line_checked(input nb_addr_t address, input logic [NB_IO_ID_W-1:0] id,
                                    output logic [7:0] data[$], input string what);
  logic [1:0] resp;
  logic poison;
  logic [511:0] line_data;
  longint unsigned issued;
  issued = $time;
  u_io.io_read({address[NB_ADDR_W-1:6], 6'd0}, 64, id, 2'b01, data, resp, poison);
  io_reads_done++;
  if (resp != 2'b00) tb_fail($sformatf("%s: I/O read at %h answered RRESP %0d", what, address, resp));
  if (poison) tb_fail($sformatf("%s: I/O read at %h returned poison", what, address));
  foreach (data[i]) line_data[8*i+:8] = data[i];
  u_l2.u_sb.sb_io_read_line(line_of(address), line_data, 2'b00, issued);
endtask

// ---------------------------------------------------------------------------
// Backdoor views of one line
// ---------------------------------------------------------------------------

function automatic bit llc_entry_of(input nb_addr_t address, output nb_llc_entry_t entry,
                                    output int way);
  llc_row_t row;
  entry = '0;
  way = llc_way_of(address);
  if (way < 0) return 1'b0;
  row = llc_row_read(int'(address[7:6]), llc_set_of(address) >> 2);
  entry = nb_llc_entry_t'(row[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
  return 1'b1;
endfunction

function automatic bit sf_entry_of(input nb_addr_t address, output nb_sf_entry_t entry);
  sf_row_t row;
  int way;
  int sf_set;
  entry = '0;
  way = sf_way_of(address);
  if (way < 0) return 1'b0;
  sf_set = int'(address[NB_LINE_OFFSET_W+:NB_SF_SET_W]) % (2 * LLC_SETS);
  row = sf_row_read(int'(address[7:6]), sf_set >> 2);
  entry = nb_sf_entry_t'(row[way*SF_WAY_BITS+:NB_SF_ENTRY_W]);
  return 1'b1;
endfunction

function automatic nb_llc_entry_t llc_entry_at(input int set, input int way);
  llc_row_t row;
  row = llc_row_read(set % NB_BANKS, set / NB_BANKS);
  return nb_llc_entry_t'(row[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
endfunction

// Line address of an LLC entry. The stored tag starts at address bit 14, so
// its low bits overlap the set index at full size and agree with it.
function automatic nb_line_addr_t llc_entry_line(input nb_llc_entry_t entry, input int set);
  return {entry.tag, 8'(set)};
endfunction

// Every LLC way and SF entry in the whole slice
function automatic void array_census(output int llc_valid, output int llc_dirty,
                                     output int sf_valid);
  llc_valid = 0;
  llc_dirty = 0;
  sf_valid  = 0;
  for (int bank = 0; bank < NB_BANKS; bank++) begin
    for (int row = 0; row < LLC_SETS / NB_BANKS; row++) begin
      llc_row_t image;
      image = llc_row_read(bank, row);
      for (int way = 0; way < NB_LLC_WAYS; way++) begin
        nb_llc_entry_t entry;
        entry = nb_llc_entry_t'(image[way*LLC_WAY_BITS+:NB_LLC_ENTRY_W]);
        if (entry.valid) llc_valid++;
        if (entry.valid && entry.dirty) llc_dirty++;
      end
    end
    for (int row = 0; row < SF_ROWS_PER_BANK; row++) begin
      sf_row_t image;
      image = sf_row_read(bank, row);
      for (int way = 0; way < NB_SF_WAYS; way++) begin
        nb_sf_entry_t entry;
        entry = nb_sf_entry_t'(image[way*SF_WAY_BITS+:NB_SF_ENTRY_W]);
        if (entry.valid) sf_valid++;
      end
    end
  end
endfunction

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_DATA_CE_REG = 12'h200;
localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_TAG_CE_REG = 12'h208;
localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_SF_CE_REG = 12'h210;
localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_IO_REG = 12'h224;
localparam logic [NB_APB_ADDR_W-1:0] NB_ERR_FIRST_INFO_REG = 12'h234;
localparam logic [NB_APB_ADDR_W-1:0] NB_SCRUB_CTRL_REG = 12'h308;
localparam logic [NB_APB_ADDR_W-1:0] NB_MAINT_START_LO_REG = 12'h404;
localparam logic [NB_APB_ADDR_W-1:0] NB_MAINT_START_HI_REG = 12'h408;
localparam logic [NB_APB_ADDR_W-1:0] NB_MAINT_END_LO_REG = 12'h40C;
localparam logic [NB_APB_ADDR_W-1:0] NB_MAINT_END_HI_REG = 12'h410;
localparam logic [2:0] MAINT_RANGE_CLEAN = 3'd1;
localparam logic [2:0] MAINT_RANGE_CLEAN_INVALIDATE = 3'd2;
localparam logic [2:0] MAINT_SETWAY_CLEAN = 3'd3;
localparam int IRQ_MAINT_DONE = 8;
localparam int IRQ_RECLAIM_DONE = 10;

function automatic logic [NB_APB_ADDR_W-1:0] part_occupancy_reg(input int part);
  return NB_PART_BASE + 12'(16 * part + 8);
endfunction

// A range command over [first, last] line addresses, waited for
task automatic maint_range_wait(input logic [2:0] op, input nb_addr_t first, input nb_addr_t last,
                           input int limit, input string what);
  logic [31:0] status;
  reg_write(NB_MAINT_START_LO_REG, {first[31:6], 6'd0});
  reg_write(NB_MAINT_START_HI_REG, {16'd0, first[47:32]});
  reg_write(NB_MAINT_END_LO_REG, {last[31:6], 6'd0});
  reg_write(NB_MAINT_END_HI_REG, {16'd0, last[47:32]});
  reg_write(NB_MAINT_CMD, 32'(op));
  reg_read(NB_STATUS, status);
  if (status[STATUS_MAINT_REJECTED]) tb_fail($sformatf("%s: command rejected", what));
  wait_status(STATUS_MAINT_DONE, limit, what);
endtask

// ---------------------------------------------------------------------------
// Partition monitor
// ---------------------------------------------------------------------------

// Every cycle the monitor reads the tag rows of the watched sets through the
// backdoor. A line that appears in a way must lie in a mask its partition had
// in force since the transfer that brought it, and may raise the partition's
// count only while the count is below a limit in force over that time. A
// partition with no reclaim pending must hold its mask and limit at every
// cycle. Traffic of a monitored test stays inside the watched sets, so the
// counts are the partitions' whole occupancy.
typedef struct {
  longint      cycle;
  logic [15:0] mask;
  int          limit;
} part_setting_t;

bit            part_monitor_on = 1'b0;
int            part_watch_sets[$];
part_setting_t part_history[NB_PARTS][$];
bit            part_reclaim_pending[NB_PARTS];
int            part_count[NB_PARTS];
nb_llc_entry_t part_view[int][NB_LLC_WAYS];
longint        part_allocations = 0;
longint        part_replacements_own = 0;
longint        part_monitor_cycles = 0;
longint        part_allocations_at_limit = 0;

function automatic void part_history_reset();
  for (int p = 0; p < NB_PARTS; p++) begin
    part_setting_t setting;
    setting.cycle = 0;
    setting.mask  = 16'hFFFF;
    setting.limit = 16'hFFFF;
    part_history[p].delete();
    part_history[p].push_back(setting);
    part_reclaim_pending[p] = 1'b0;
  end
endfunction

function automatic part_setting_t part_now(input int p);
  return part_history[p][$];
endfunction

// Union of masks and largest limit in force at any time from since to now
function automatic logic [15:0] part_mask_since(input int p, input longint since);
  logic [15:0] mask;
  mask = '0;
  for (int i = part_history[p].size() - 1; i >= 0; i--) begin
    mask |= part_history[p][i].mask;
    if (part_history[p][i].cycle <= since) break;
  end
  return mask;
endfunction

function automatic int part_limit_since(input int p, input longint since);
  int limit;
  limit = 0;
  for (int i = part_history[p].size() - 1; i >= 0; i--) begin
    if (part_history[p][i].limit > limit) limit = part_history[p][i].limit;
    if (part_history[p][i].cycle <= since) break;
  end
  return limit;
endfunction

// A mask or limit write, recorded once the APB write has completed. A
// shrunk mask or lowered limit leaves a reclaim pending until wait_reclaim.
task automatic part_write(input int p, input logic [15:0] mask, input logic [15:0] limit);
  part_setting_t old_setting;
  part_setting_t setting;
  old_setting = part_now(p);
  // The mask and limit are two APB writes, so between them either pair may
  // be in force. The union of both settings covers that window.
  setting.cycle = cycle;
  setting.mask  = old_setting.mask | mask;
  setting.limit = int'(limit) > old_setting.limit ? int'(limit) : old_setting.limit;
  part_history[p].push_back(setting);
  set_partition(p, mask, limit);
  setting.cycle = cycle;
  setting.mask  = mask;
  setting.limit = int'(limit);
  part_history[p].push_back(setting);
  if ((old_setting.mask & ~mask) != 0 || int'(limit) < old_setting.limit)
    part_reclaim_pending[p] = 1'b1;
endtask

task automatic part_wait_reclaim();
  wait_reclaim();
  for (int p = 0; p < NB_PARTS; p++) part_reclaim_pending[p] = 1'b0;
endtask

// Cycle of the last WB of the line accepted at or before now, else a
// generous window that covers stashes, atomics and back-invalidations
function automatic longint part_since(input nb_line_addr_t line);
  for (int i = wb_log.size() - 1; i >= 0; i--)
  if (wb_log[i].msg.line == line) return longint'(wb_log[i].cycle);
  return cycle - 4000;
endfunction

function automatic void part_monitor_start(input int sets[$]);
  part_watch_sets = sets;
  part_view.delete();
  for (int p = 0; p < NB_PARTS; p++) part_count[p] = 0;
  foreach (part_watch_sets[i]) begin
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      nb_llc_entry_t entry;
      entry = llc_entry_at(part_watch_sets[i], way);
      part_view[part_watch_sets[i]][way] = entry;
      if (entry.valid) part_count[entry.part]++;
    end
  end
  part_monitor_on = 1'b1;
endfunction

function automatic void part_monitor_step();
  part_monitor_cycles++;
  foreach (part_watch_sets[i]) begin
    int set;
    set = part_watch_sets[i];
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      nb_llc_entry_t old_entry;
      nb_llc_entry_t new_entry;
      old_entry = part_view[set][way];
      new_entry  = llc_entry_at(set, way);
      if (new_entry == old_entry) continue;
      if (old_entry.valid && !(new_entry.valid && new_entry.tag == old_entry.tag && new_entry.part == old_entry.part))
        part_count[old_entry.part]--;
      if (new_entry.valid && !(old_entry.valid && new_entry.tag == old_entry.tag && new_entry.part == old_entry.part)) begin
        int p;
        longint since;
        p = int'(new_entry.part);
        since = part_since(llc_entry_line(new_entry, set));
        part_allocations++;
        if (!part_mask_since(p, since)[way])
          tb_fail($sformatf(
                  "partition %0d line %h allocated into way %0d of set %0d, outside mask %h",
                  p,
                  llc_entry_line(new_entry, set),
                  way,
                  set,
                  part_mask_since(p, since)
                  ));
        if (old_entry.valid && int'(old_entry.part) == p) begin
          part_replacements_own++;
        end else begin
          if (part_count[p] >= part_limit_since(p, since))
            tb_fail($sformatf(
                    "partition %0d at %0d lines took way %0d of set %0d from %s, limit %0d",
                    p,
                    part_count[p],
                    way,
                    set,
                    old_entry.valid ? $sformatf("partition %0d", old_entry.part) : "an invalid way",
                    part_limit_since(
                        p, since
                    )
                    ));
        end
        if (part_count[p] + 1 >= part_now(p).limit) part_allocations_at_limit++;
        part_count[p]++;
      end
      part_view[set][way] = new_entry;
    end
  end

  // Partitions with nothing pending hold their mask and limit at every cycle
  for (int p = 0; p < NB_PARTS; p++) begin
    if (part_reclaim_pending[p]) continue;
    if (part_count[p] > part_now(p).limit)
      tb_fail($sformatf("partition %0d holds %0d lines, limit %0d", p, part_count[p],
                        part_now(p).limit));
  end
  foreach (part_watch_sets[i]) begin
    for (int way = 0; way < NB_LLC_WAYS; way++) begin
      nb_llc_entry_t entry;
      entry = part_view[part_watch_sets[i]][way];
      if (entry.valid && !part_reclaim_pending[entry.part] && !part_now(entry.part).mask[way])
        tb_fail($sformatf(
                "partition %0d line %h sits in way %0d of set %0d, outside its mask %h",
                entry.part,
                llc_entry_line(entry, part_watch_sets[i]),
                way,
                part_watch_sets[i],
                part_now(entry.part).mask
                ));
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) part_monitor_on <= 1'b0;
  else if (part_monitor_on && init_done) part_monitor_step();
end

// With the slice quiet, the occupancy registers must equal the counts
task automatic part_check_registers(input string what);
  for (int p = 0; p < NB_PARTS; p++) begin
    logic [31:0] value;
    reg_read(part_occupancy_reg(p), value);
    if (int'(value[15:0]) != part_count[p])
      tb_fail($sformatf("%s: NB_PART_OCCUPANCY(%0d) reads %0d, the tag arrays hold %0d", what, p,
                        value[15:0], part_count[p]));
  end
endtask

`endif
