// Error events of two different kinds in one cycle: a data, AXI, protocol or
// I/O error beside an error of another kind. Each pair is swept over the
// offset between its two stimuli, so that the register block sees both kinds
// in one cycle at one offset and each kind first at the others, and every
// trial checks the counters and the first-error record.

localparam int KIND_PAIR_REGION = 27;
localparam int KIND_PAIR_READ_LATENCY = 20;
localparam int ERR_KIND_IO = 9;
localparam int KIND_PAIR_ACK_TRK = 79;

typedef enum int {
  PAIR_DATA_CE,
  PAIR_AXI_READ,
  PAIR_AXI_WRITE,
  PAIR_PROTOCOL_ACK,
  PAIR_PROTOCOL_ATOMIC,
  PAIR_PROTOCOL_NOTICE,
  PAIR_IO_FIXED
} pair_stimulus_e;

typedef struct {
  pair_stimulus_e                     what;
  nb_addr_t                           address;
  int                                 way;
  int                                 core;
  logic [NB_BEATS-1:0][NB_DATA_W-1:0] before_data;
  logic [NB_BEATS-1:0]                before_poison;
  io_posted_t                         posted;
} pair_stimulus_t;

typedef struct {
  longint cycle;
  int     source;
  int     kind;
} error_probe_t;

string        kind_pair_problems    [$];
bit           error_probe_on = 1'b0;
error_probe_t error_probe_log       [$];
string        error_port_log        [$];

// Port transfers that carry the errors of a trial, for the report
always @(negedge clk) begin
  if (rst_n && error_probe_on) begin
    if (mem_slice_rvalid && slice_mem_rready && mem_slice_rresp != 2'b00)
      error_port_log.push_back($sformatf("R error %0d", cycle));
    if (mem_slice_bvalid && slice_mem_bready && mem_slice_bresp != 2'b00)
      error_port_log.push_back($sformatf("B error %0d", cycle));
    if (io_slice_arvalid && slice_io_arready)
      error_port_log.push_back($sformatf("I/O AR %0d", cycle));
    if (raw_req_taken) error_port_log.push_back($sformatf("raw REQ %0d", cycle));
    if (l2_slice_ack_valid && slice_l2_ack_ready && l2_slice_ack_msg.core == raw_core)
      error_port_log.push_back($sformatf("raw ACK %0d", cycle));
  end
end

// Error events as the register block's checker sees them. The ports show
// when a transfer carried an error, not when the register block took it.
`ifdef NB_SLICE_BACKDOOR
always @(negedge clk) begin
  if (rst_n && error_probe_on) begin
    for (int source = 0; source < $size(u_dut.u_regs.u_chk.source_valid); source++) begin
      if (u_dut.u_regs.u_chk.source_valid[source]) begin
        error_probe_t entry;
        entry.cycle  = cycle;
        entry.source = source;
        entry.kind   = int'(u_dut.u_regs.u_chk.source_event[source].kind);
        error_probe_log.push_back(entry);
      end
    end
  end
end
`else
always @(negedge clk) begin
  if (rst_n && error_probe_on)
    tb_fail("the error event probe needs the slice's RTL (define NB_SLICE_BACKDOOR)");
end
`endif

function automatic int pair_kind(input pair_stimulus_e what);
  case (what)
    PAIR_DATA_CE:   return ERR_KIND_DATA_CE;
    PAIR_AXI_READ:  return ERR_KIND_AXI_READ;
    PAIR_AXI_WRITE: return ERR_KIND_AXI_WRITE;
    PAIR_IO_FIXED:  return ERR_KIND_IO;
    default:        return ERR_KIND_PROTOCOL;
  endcase
endfunction

// Counter steps of one stimulus. An AXI read error counts each of its two
// failed beats.
function automatic int pair_count(input pair_stimulus_e what);
  return what == PAIR_AXI_READ ? 2 : 1;
endfunction

function automatic void kind_pair_problem(input string what);
  $display("[%0t] KIND-PAIR PROBLEM %s", $time, what);
  kind_pair_problems.push_back(what);
endfunction

// First-error record of a stimulus, by the kind table of the specification
function automatic void pair_record(input pair_stimulus_t stimulus, output logic [31:0] info,
                                    output logic [31:0] low, output logic [31:0] high);
  int kind;
  bit has_address;
  kind = pair_kind(stimulus.what);
  has_address = stimulus.what != PAIR_PROTOCOL_ACK;
  info = {1'b1, has_address, 26'd0, 4'(kind)};
  if (stimulus.what == PAIR_DATA_CE)
    info = {
      1'b1,
      1'b1,
      10'd0,
      10'(llc_set_of(stimulus.address) >> 2),
      2'(stimulus.address[7:6]),
      4'(stimulus.way),
      4'(kind)
    };
  low  = has_address ? {stimulus.address[31:6], 6'd0} : 32'd0;
  high = has_address ? {16'd0, stimulus.address[47:32]} : 32'd0;
endfunction

// Set, tag and region of each trial's line, so that no two trials share one
function automatic nb_addr_t pair_line(input int trial, input int region_step);
  return llc_line(16 + trial % 200, 1 + trial / 200, KIND_PAIR_REGION + region_step);
endfunction

// Everything a stimulus needs before the trial starts
task automatic pair_prepare(input pair_stimulus_e what, input int trial,
                            output pair_stimulus_t stimulus);
  logic [7:0] payload[$];
  stimulus.what = what;
  stimulus.way = -1;
  stimulus.core = -1;
  stimulus.address = '0;
  case (what)
    PAIR_DATA_CE: begin
      // A clean line in the LLC that no L2 holds, with one flipped bit in
      // word 0 of beat 0
      stimulus.address = pair_line(trial, 0);
      stimulus.core = 2 + trial % 4;
      load_expect(1, stimulus.address, memory_word(stimulus.address), "data error line");
      evict_wait(1, stimulus.address);
      wait_quiet();
      stimulus.way = llc_way_of(stimulus.address);
      tb_check(stimulus.way >= 0, $sformatf("setup: line %h did not allocate", stimulus.address));
      flip_data_bit(stimulus.address, 17);
    end
    PAIR_AXI_READ: begin
      stimulus.address = pair_line(trial, 1);
      stimulus.core = 6 + trial % 4;
      u_mem.mem_set_line_latency(line_of(stimulus.address), KIND_PAIR_READ_LATENCY);
      u_mem.mem_inject_read_error_resp(line_of(stimulus.address), AXI_SLVERR);
      scoreboard_add_poison(stimulus.address, 2'b11);
    end
    PAIR_AXI_WRITE: begin
      // An I/O write without the stash hint goes to memory, whose B is held
      // until the trial lets it go
      stimulus.address = pair_line(trial, 2);
      u_mem.mem_read_line(line_of(stimulus.address), stimulus.before_data, stimulus.before_poison);
      u_mem.mem_inject_write_error_resp(line_of(stimulus.address), AXI_SLVERR);
      u_mem.mem_hold_b(1'b1);
      payload_fill(payload, 64, 8'(trial), 8'd7);
      io_post(stimulus.address, payload, 1'b0, 4'd0, 8'd40, stimulus.posted);
      wait_until_write_pending(line_of(stimulus.address), "I/O write of an AXI write error");
      wait_cycles(40);
    end
    PAIR_PROTOCOL_ATOMIC: stimulus.address = pair_line(trial, 3);
    PAIR_PROTOCOL_NOTICE: stimulus.address = pair_line(trial, 5);
    PAIR_IO_FIXED: stimulus.address = pair_line(trial, 4);
    default: ;
  endcase
endtask

// The stimulus itself, up to its answer
task automatic pair_start(input pair_stimulus_t stimulus);
  logic [63:0] value;
  logic poison;
  longint accepted;
  case (stimulus.what)
    PAIR_DATA_CE: begin
      l2_load(stimulus.core, stimulus.address, value, poison);
      if (value !== memory_word(stimulus.address) || poison)
        kind_pair_problem($sformatf(
                          "read of %h with a single-bit error returned %h poison %0d",
                          stimulus.address,
                          value,
                          poison
                          ));
    end
    PAIR_AXI_READ: begin
      l2_load(stimulus.core, stimulus.address, value, poison);
      if (!poison)
        kind_pair_problem(
            $sformatf("read of %h over a failed memory read returned no poison", stimulus.address));
    end
    PAIR_AXI_WRITE: begin
      logic [1:0] resp;
      u_mem.mem_hold_b(1'b0);
      io_finish(stimulus.posted, resp);
      if (resp != 2'b00)
        kind_pair_problem($sformatf("I/O write of %h answered BRESP %0d", stimulus.address, resp));
    end
    PAIR_PROTOCOL_ACK: raw_send_ack(nb_trk_t'(KIND_PAIR_ACK_TRK), accepted);
    PAIR_PROTOCOL_ATOMIC: begin
      nb_req_msg_t msg;
      int answer;
      raw_wait_credit();
      msg = raw_request(NB_REQ_ATOMIC, stimulus.address);
      msg.amo_op = nb_amo_op_e'(3'd7);
      msg.amo_dword = 1'b1;
      msg.amo_operand = 64'h1;
      raw_send_req(msg, accepted);
      raw_wait_rsp(msg.txn, accepted, answer);
      if (rsp_log[answer].msg.op != NB_RSP_ERROR)
        kind_pair_problem(
            $sformatf("atomic with reserved amo_op answered with RSP op %0d", rsp_log[answer].msg.op
            ));
    end
    PAIR_PROTOCOL_NOTICE: begin
      // A stale EvictNotice, of a line the raw core does not hold, whose one
      // flit is not marked last
      nb_wb_msg_t flits[$];
      int ack;
      flits.push_back(raw_flit(NB_WB_EVICT_NOTICE, stimulus.address, 1'b0, NB_CLASS_C4, '0, 1'b0));
      raw_evict(flits, ack);
      if (rsp_log[ack].msg.op != NB_RSP_WB_ACK)
        kind_pair_problem(
            $sformatf("EvictNotice without last answered with RSP op %0d", rsp_log[ack].msg.op));
    end
    PAIR_IO_FIXED: begin
      logic [7:0] seen[$];
      logic [1:0] resp;
      int ticket;
      u_io.io_read_post(stimulus.address, 64, 8'd41, 2'b00, ticket);
      u_io.io_read_wait(ticket, stimulus.address, 64, 2'b00, seen, resp, poison);
      if (resp != 2'b10)
        kind_pair_problem(
            $sformatf("FIXED read of %h answered RRESP %0d, expected SLVERR", stimulus.address, resp
            ));
    end
    default: ;
  endcase
endtask

// Undo the memory model's error injection, and give the scoreboard the line
// that a failed write left in memory
task automatic pair_finish(input pair_stimulus_t stimulus);
  case (stimulus.what)
    PAIR_AXI_READ: begin
      u_mem.mem_inject_read_error(line_of(stimulus.address), 1'b0);
      u_mem.mem_clear_line_latency();
    end
    PAIR_AXI_WRITE: begin
      u_l2.u_sb.sb_set_golden_line(line_of(stimulus.address), stimulus.before_data,
                                   stimulus.before_poison);
      u_mem.mem_inject_write_error(line_of(stimulus.address), 1'b0);
    end
    default: ;
  endcase
endtask

// One trial. The higher kind's stimulus starts offset cycles after the
// lower kind's, or before it when offset is negative. Returns 1 when the
// first cycle with an event of the trial held both kinds.
task automatic kind_pair_trial(input pair_stimulus_e lower, input pair_stimulus_e higher,
                               input int offset, input int trial, output bit met,
                               output string sources);
  pair_stimulus_t stimuli[2];
  logic [31:0] counts_before[ERROR_COUNTERS];
  logic [31:0] counts_after[ERROR_COUNTERS];
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] want_info;
  logic [31:0] want_low;
  logic [31:0] want_high;
  longint first_cycle;
  bit first_has[2];
  int recorded;
  string name;

  name = $sformatf("%s beside %s, offset %0d", lower.name(), higher.name(), offset);
  pair_prepare(lower, 2 * trial, stimuli[0]);
  pair_prepare(higher, 2 * trial + 1, stimuli[1]);
  clear_first_error();
  read_error_counters(counts_before);

  error_probe_log.delete();
  error_port_log.delete();
  error_probe_on = 1'b1;
  fork
    begin
      if (offset < 0) wait_cycles(-offset);
      pair_start(stimuli[0]);
    end
    begin
      if (offset > 0) wait_cycles(offset);
      pair_start(stimuli[1]);
    end
  join
  wait_quiet();
  error_probe_on = 1'b0;
  foreach (stimuli[i]) pair_finish(stimuli[i]);
  read_error_counters(counts_after);

  // Every counter moves by its own events and by nothing else
  for (int index = 0; index < ERROR_COUNTERS; index++) begin
    int expected;
    expected = 0;
    foreach (stimuli[i])
    if (pair_kind(stimuli[i].what) == index) expected += pair_count(stimuli[i].what);
    if (counts_after[index] - counts_before[index] != 32'(expected))
      kind_pair_problem($sformatf(
                        "%s: error counter %h moved by %0d, expected %0d",
                        name,
                        error_counter_reg(
                            index
                        ),
                        counts_after[index] - counts_before[index],
                        expected
                        ));
  end

  // What the register block took, and in which cycle
  met = 1'b0;
  sources = "";
  first_cycle = -1;
  foreach (error_probe_log[i]) begin
    if (first_cycle < 0 || error_probe_log[i].cycle < first_cycle)
      first_cycle = error_probe_log[i].cycle;
    if (error_probe_log[i].kind != pair_kind(lower) && error_probe_log[i].kind != pair_kind(higher))
      kind_pair_problem($sformatf(
                        "%s: an error of kind %0d from source %0d",
                        name,
                        error_probe_log[i].kind,
                        error_probe_log[i].source
                        ));
  end
  if (first_cycle < 0) begin
    kind_pair_problem($sformatf("%s: the register block saw no error event", name));
    return;
  end
  first_has = '{1'b0, 1'b0};
  foreach (error_probe_log[i]) begin
    if (error_probe_log[i].cycle != first_cycle) continue;
    sources = $sformatf("%s %0d:%0d", sources, error_probe_log[i].source, error_probe_log[i].kind);
    if (error_probe_log[i].kind == pair_kind(lower)) first_has[0] = 1'b1;
    if (error_probe_log[i].kind == pair_kind(higher)) first_has[1] = 1'b1;
  end
  met = first_has[0] && first_has[1];
  if (met) begin
    sources = $sformatf("register block %0d, sources:kinds%s, ports:", first_cycle, sources);
    foreach (error_port_log[i]) sources = {sources, " ", error_port_log[i]};
  end

  // The first error is recorded, and of two in one cycle the lower kind
  recorded = first_has[0] ? 0 : 1;
  pair_record(stimuli[recorded], want_info, want_low, want_high);
  reg_read(NB_ERR_FIRST_INFO_REG, info);
  reg_read(NB_ERR_FIRST_ADDR_LO, low);
  reg_read(NB_ERR_FIRST_ADDR_HI, high);
  if (info != want_info || low != want_low || high != want_high)
    kind_pair_problem($sformatf(
                      "%s: first-error record INFO %h ADDR_HI %h ADDR_LO %h, expected %h %h %h (%s first%s)",
                      name,
                      info,
                      high,
                      low,
                      want_info,
                      want_high,
                      want_low,
                      stimuli[recorded].what.name(),
                      met ? ", both in one cycle" : ""
                      ));
endtask

// Sweeps one pair over every offset of its range
task automatic kind_pair_sweep(input pair_stimulus_e lower, input pair_stimulus_e higher,
                               input int first_offset, input int last_offset, inout int trial,
                               output int met_count);
  met_count = 0;
  for (int offset = first_offset; offset <= last_offset; offset++) begin
    bit met;
    string sources;
    kind_pair_trial(lower, higher, offset, trial, met, sources);
    trial++;
    if (met) begin
      met_count++;
      $display("kind pair %s and %s met at offset %0d: %s", lower.name(), higher.name(), offset,
               sources);
    end
  end
  $display("kind pair %s (kind %0d) and %s (kind %0d): %0d trials, %0d in one cycle", lower.name(),
           pair_kind(lower), higher.name(), pair_kind(higher), last_offset - first_offset + 1,
           met_count);
  if (met_count == 0)
    kind_pair_problem($sformatf(
                      "window not reached: %s and %s never met in one cycle over offsets %0d to %0d",
                      lower.name(),
                      higher.name(),
                      first_offset,
                      last_offset
                      ));
endtask

task automatic top_error_kinds_same_cycle();
  pair_stimulus_e lowers[$];
  pair_stimulus_e highers[$];
  int first_offsets[$];
  int last_offsets[$];
  int trial;
  int met_count;
  int pairs_met;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  raw_core_on = 1'b1;
  u_l2.l2_set_poison_allowed(1'b1);
  u_mem.mem_set_write_latency(2, 2);

  // Pairs with the lower kind first. The atomic with a reserved amo_op is
  // the one pair whose lower kind is reported on a later source line than
  // its higher kind.
  lowers = '{
      PAIR_DATA_CE,
      PAIR_DATA_CE,
      PAIR_AXI_READ,
      PAIR_AXI_READ,
      PAIR_AXI_WRITE,
      PAIR_AXI_WRITE,
      PAIR_PROTOCOL_ATOMIC,
      PAIR_PROTOCOL_NOTICE
  };
  highers = '{
      PAIR_PROTOCOL_ACK,
      PAIR_IO_FIXED,
      PAIR_PROTOCOL_ACK,
      PAIR_IO_FIXED,
      PAIR_PROTOCOL_ACK,
      PAIR_IO_FIXED,
      PAIR_IO_FIXED,
      PAIR_IO_FIXED
  };
  first_offsets = '{-6, -6, 10, 10, -8, -8, -6, -8};
  last_offsets = '{24, 24, 50, 50, 12, 12, 20, 16};

  trial = 0;
  pairs_met = 0;
  foreach (lowers[pair]) begin
    kind_pair_sweep(lowers[pair], highers[pair], first_offsets[pair], last_offsets[pair], trial,
                    met_count);
    if (met_count > 0) pairs_met++;
  end

  $display("error kinds in one cycle: %0d of %0d pairs met, %0d trials, %0d problems", pairs_met,
           lowers.size(), trial, kind_pair_problems.size());
  if (kind_pair_problems.size() != 0) begin
    final_flush_compare();
    tb_fail($sformatf(
            "%0d problems, the first: %s", kind_pair_problems.size(), kind_pair_problems[0]));
  end
endtask

`NB_TOP_TEST(top_error_kinds_same_cycle)
