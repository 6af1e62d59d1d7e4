// Helpers shared by the policy tests

// Four sample sets and four ordinary sets, one of each per bank at the pnr size
int policy_sample_sets[$] = '{'h00, 'h55, 'hAA, 'hFF};
int policy_plain_sets[$] = '{'h10, 'h21, 'h42, 'h83};

localparam logic [NB_APB_ADDR_W-1:0] NB_LEARN_CTRL = 12'h100;
localparam logic [NB_APB_ADDR_W-1:0] NB_VERDICT_LO = 12'h104;
localparam logic [NB_APB_ADDR_W-1:0] NB_VERDICT_HI = 12'h108;
localparam logic [NB_APB_ADDR_W-1:0] NB_VERDICT_COUNT = 12'h10C;
localparam logic [NB_APB_ADDR_W-1:0] NB_STATS_CTRL = 12'h110;
localparam logic [NB_APB_ADDR_W-1:0] NB_CLASS_STATS = 12'h140;
localparam logic [NB_APB_ADDR_W-1:0] NB_LEARN_COUNTERS = 12'h600;

int policy_register_reads = 0;

// The sample-set rule of the specification, in address bits
function automatic bit policy_is_sample(nb_addr_t address);
  return address[13:8] == {3{address[7:6]}};
endfunction

// A register write that the reference model mirrors
task automatic policy_reg_write(input logic [NB_APB_ADDR_W-1:0] address, input logic [31:0] value);
  reg_write(address, value);
  u_l2.u_ref.ref_reg_write(address, value);
endtask

// Reads one register and compares it with the reference model
task automatic policy_reg_check(input logic [NB_APB_ADDR_W-1:0] address, input string when);
  logic [31:0] seen;
  logic [31:0] wanted;
  bit known;
  reg_read(address, seen);
  wanted = u_l2.u_ref.ref_reg_predict(address, known);
  policy_register_reads++;
  if (!known) tb_fail($sformatf("reference model has no prediction for register %h", address));
  if (seen !== wanted)
    tb_fail($sformatf("%s: register %h reads %h, reference model %h", when, address, seen, wanted));
endtask

task automatic policy_check_core_counters(input int core, input string when);
  for (int offset = 0; offset < 12; offset += 4)
    policy_reg_check(NB_LEARN_COUNTERS + 12'(16 * core + offset), when);
endtask

task automatic policy_check_verdict_registers(input string when);
  policy_reg_check(NB_VERDICT_LO, when);
  policy_reg_check(NB_VERDICT_HI, when);
  policy_reg_check(NB_VERDICT_COUNT, when);
endtask

// Every register of the learning block and every core's counters
task automatic policy_check_all_registers(input string when);
  policy_reg_check(NB_LEARN_CTRL, when);
  policy_check_verdict_registers(when);
  for (int k = 0; k < NB_CLASSES; k++) begin
    for (int offset = 0; offset < 16; offset += 4)
      policy_reg_check(NB_CLASS_STATS + 12'(16 * k + offset), when);
  end
  for (int core = 0; core < NB_CORES; core++) policy_check_core_counters(core, when);
endtask

// Nothing in flight anywhere and no transfer for a few cycles. Every row
// write of the last operation is then done, and a verdict pulse, which
// trails its WbAck by at most 8 cycles, has been seen.
task automatic policy_settle();
  int waited;
  waited = 0;
  forever begin
    l2_wait_idle();
    if (u_mem.mem_idle() && cycle - last_progress >= 16) break;
    @(posedge clk);
    waited++;
    if (waited > 20000) tb_fail("the slice never went quiet");
  end
endtask

// Compares the LLC and SF rows of every set in the list with the model
task automatic policy_compare_sets(input int sets[$]);
  foreach (sets[i]) begin
    int bank;
    bank = sets[i] % NB_BANKS;
    u_l2.u_ref.ref_compare_rows(bank, (sets[i] % LLC_SETS) / NB_BANKS);
    u_l2.u_ref.ref_compare_rows(bank, (sets[i] % LLC_SETS + LLC_SETS) / NB_BANKS);
  end
endtask

// Turns the reference model on for one request in flight at a time, with
// learning, dead flags and partitions
task automatic policy_reference_on();
  u_l2.l2_set_reference(1'b1);
  u_l2.u_ref.ref_set_features(1'b1, 1'b1, 1'b1);
endtask

// Memory writes seen at the AXI master since a mark, against the model's count
function automatic int policy_memory_writes_since(int mark);
  return mem_aw_log.size() - mark;
endfunction

// ---------------------------------------------------------------------------
// Records for the hit replays
// ---------------------------------------------------------------------------

// One I/O line operation. A write is taken at the W beat that completes its
// line and a read at its AR, and each is answered by its burst's B or by the
// first R beat of its line.
typedef struct {
  longint        cycle;
  longint        answer;
  nb_line_addr_t line;
  bit            stash;
  nb_part_t      part;
  int            burst;
} io_line_event_t;

typedef struct {
  nb_addr_t              address;
  logic [2:0]            size;
  logic [NB_IO_ID_W-1:0] id;
  bit                    stash;
  nb_part_t              part;
  int                    beat;
  int                    burst;
} io_burst_open_t;

// A store that a core made to a line it held in E, which no port shows
typedef struct {
  longint        cycle;
  int            core;
  nb_line_addr_t line;
} silent_store_t;

io_line_event_t io_write_line_log[$];
io_line_event_t io_read_line_log[$];
silent_store_t  silent_store_log[$];
io_burst_open_t io_write_open[$];
io_burst_open_t io_write_waiting_b[$];
io_burst_open_t io_read_open[$];
int             io_burst_count = 0;

function automatic nb_addr_t io_beat_address(input io_burst_open_t burst, input int beat);
  nb_addr_t aligned;
  if (beat == 0) return burst.address;
  aligned = burst.address & ~((nb_addr_t'(1) << burst.size) - 1);
  return aligned + (nb_addr_t'(beat) << burst.size);
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    longint now;
    now = cycle;

    // Write bursts
    if (io_slice_awvalid && slice_io_awready) begin
      io_burst_open_t burst;
      burst.address = io_slice_awaddr;
      burst.size    = io_slice_awsize;
      burst.id      = io_slice_awid;
      burst.stash   = io_slice_awuser[0];
      burst.part    = nb_part_t'(io_slice_awuser[NB_IO_AWUSER_W-1:1]);
      burst.beat    = 0;
      burst.burst   = io_burst_count++;
      io_write_open.push_back(burst);
    end
    if (io_slice_wvalid && slice_io_wready && io_write_open.size() != 0) begin
      io_burst_open_t burst;
      nb_line_addr_t  line;
      burst = io_write_open[0];
      line  = line_of(io_beat_address(burst, burst.beat));
      if (io_slice_wlast || line_of(io_beat_address(burst, burst.beat + 1)) != line) begin
        io_write_line_log.push_back('{now, -1, line, burst.stash, burst.part, burst.burst});
      end
      io_write_open[0].beat++;
      if (io_slice_wlast) io_write_waiting_b.push_back(io_write_open.pop_front());
    end
    if (slice_io_bvalid && io_slice_bready) begin
      foreach (io_write_waiting_b[i]) begin
        if (io_write_waiting_b[i].id == slice_io_bid) begin
          foreach (io_write_line_log[k])
          if (io_write_line_log[k].burst == io_write_waiting_b[i].burst)
            io_write_line_log[k].answer = now;
          io_write_waiting_b.delete(i);
          break;
        end
      end
    end

    // Read bursts
    if (io_slice_arvalid && slice_io_arready) begin
      io_burst_open_t burst;
      burst.address = io_slice_araddr;
      burst.size    = io_slice_arsize;
      burst.id      = io_slice_arid;
      burst.stash   = 1'b0;
      burst.part    = '0;
      burst.beat    = 0;
      burst.burst   = io_burst_count++;
      for (int beat = 0; beat <= int'(io_slice_arlen); beat++) begin
        nb_line_addr_t line;
        line = line_of(io_beat_address(burst, beat));
        if (beat == 0 || line != line_of(io_beat_address(burst, beat - 1)))
          io_read_line_log.push_back('{now, -1, line, 1'b0, '0, burst.burst});
      end
      io_read_open.push_back(burst);
    end
    if (slice_io_rvalid && io_slice_rready) begin
      foreach (io_read_open[i]) begin
        if (io_read_open[i].id == slice_io_rid) begin
          nb_line_addr_t line;
          line = line_of(io_beat_address(io_read_open[i], io_read_open[i].beat));
          foreach (io_read_line_log[k]) begin
            if (io_read_line_log[k].burst == io_read_open[i].burst &&
                io_read_line_log[k].line == line && io_read_line_log[k].answer < 0)
              io_read_line_log[k].answer = now;
          end
          io_read_open[i].beat++;
          if (slice_io_rlast) io_read_open.delete(i);
          break;
        end
      end
    end
  end
end

// ---------------------------------------------------------------------------
// Hit replay
// ---------------------------------------------------------------------------

localparam int REPLAY_WB = 0;
localparam int REPLAY_REQ = 1;
localparam int REPLAY_IO_WRITE = 2;
localparam int REPLAY_IO_READ = 3;
localparam int REPLAY_STORE = 4;

typedef struct {
  longint order;
  int     kind;
  int     index;
} replay_record_t;

typedef struct {
  longint order;
  longint cycle;
  int     index;
} replay_match_t;

// Read lines with c4 set, counted at their first beat
function automatic int policy_slice_hits();
  int hits = 0;
  foreach (dat_log[i]) begin
    if (dat_log[i].msg.op == NB_DAT_READ && !dat_log[i].msg.last && dat_log[i].msg.c4) hits++;
  end
  return hits;
endfunction

// The cycle of the DAT or RSP answer of every REQ and WB header. The answers of
// one core and transaction ID come in the order of its requests, because an ID
// is used again only after its answer.
function automatic void policy_answer_cycles(input int wb_heads[$], output longint req_answer[$],
                                             output longint wb_answer[$]);
  replay_match_t asks[$];
  replay_match_t answers[$];
  bit            dat_open;
  int            next;

  foreach (req_log[i]) begin
    longint pair = longint'(req_log[i].msg.core) * 64 + longint'(req_log[i].msg.txn);
    asks.push_back('{(pair << 33) | longint'(req_log[i].cycle), longint'(req_log[i].cycle), i});
  end
  foreach (wb_heads[h]) begin
    wb_event_t head = wb_log[wb_heads[h]];
    longint pair = longint'(head.msg.core) * 64 + longint'(head.msg.txn);
    asks.push_back('{(pair << 33) | longint'(head.cycle), longint'(head.cycle), -1 - h});
  end

  // A DAT message counts from its first valid, an RSP from its handshake
  dat_open = 1'b0;
  foreach (dat_log[i]) begin
    if (!dat_open) begin
      longint pair = longint'(dat_log[i].msg.core) * 64 + longint'(dat_log[i].msg.txn);
      longint first = longint'(dat_log[i].first_valid);
      answers.push_back('{(pair << 33) | first, first, i});
    end
    dat_open = !dat_log[i].msg.last;
  end
  foreach (rsp_log[i]) begin
    longint pair = longint'(rsp_log[i].msg.core) * 64 + longint'(rsp_log[i].msg.txn);
    answers.push_back('{(pair << 33) | longint'(rsp_log[i].cycle), longint'(rsp_log[i].cycle), i});
  end
  asks.sort with (item.order);
  answers.sort with (item.order);

  req_answer = {};
  wb_answer  = {};
  foreach (req_log[i]) req_answer.push_back(-1);
  foreach (wb_heads[h]) wb_answer.push_back(-1);
  next = 0;
  foreach (asks[i]) begin
    longint pair = asks[i].order >> 33;
    while (next < answers.size() && (answers[next].order >> 33) < pair) next++;
    if (next >= answers.size() || (answers[next].order >> 33) != pair ||
        answers[next].cycle < asks[i].cycle) begin
      tb_fail($sformatf("replay: no answer for core %0d txn %0d taken in cycle %0d", pair / 64,
                        pair % 64, asks[i].cycle));
      return;
    end
    if (asks[i].index >= 0) req_answer[asks[i].index] = answers[next].cycle;
    else wb_answer[-1-asks[i].index] = answers[next].cycle;
    next++;
  end
endfunction

// Replays every REQ, WB header, I/O line operation and silent store, one at a
// time, through u_policy_replay. by_answer orders them by their answers
// instead of their handshakes. Within one cycle a WB goes first, because a
// WB never waits for a REQ. The model must have been reset and set up.
function automatic int policy_replay_hits(input bit by_answer);
  replay_record_t records[$];
  int             wb_heads[$];
  longint         req_answer[$];
  longint         wb_answer[$];
  bit             wb_open;
  int             position;

  wb_open = 1'b0;
  foreach (wb_log[i]) begin
    if (!wb_open) wb_heads.push_back(i);
    wb_open = !wb_log[i].msg.last;
  end
  if (by_answer) policy_answer_cycles(wb_heads, req_answer, wb_answer);

  position = 0;
  foreach (wb_heads[h]) begin
    longint at = by_answer ? wb_answer[h] : longint'(wb_log[wb_heads[h]].cycle);
    records.push_back('{((at * 8 + REPLAY_WB) << 24) + position++, REPLAY_WB, wb_heads[h]});
  end
  foreach (req_log[i]) begin
    longint at = by_answer ? req_answer[i] : longint'(req_log[i].cycle);
    records.push_back('{((at * 8 + REPLAY_REQ) << 24) + position++, REPLAY_REQ, i});
  end
  foreach (io_write_line_log[i]) begin
    longint at = by_answer ? io_write_line_log[i].answer : io_write_line_log[i].cycle;
    if (at < 0) tb_fail("replay: an I/O write line operation has no B");
    records.push_back('{((at * 8 + REPLAY_IO_WRITE) << 24) + position++, REPLAY_IO_WRITE, i});
  end
  foreach (io_read_line_log[i]) begin
    longint at = by_answer ? io_read_line_log[i].answer : io_read_line_log[i].cycle;
    if (at < 0) tb_fail("replay: an I/O read line operation has no R beat");
    records.push_back('{((at * 8 + REPLAY_IO_READ) << 24) + position++, REPLAY_IO_READ, i});
  end
  foreach (silent_store_log[i]) begin
    records.push_back('{((silent_store_log[i].cycle * 8 + REPLAY_STORE) << 24) + position++,
                        REPLAY_STORE, i});
  end
  records.sort with (item.order);

  u_policy_replay.replay_read_hits = 0;
  foreach (records[i]) begin
    int index = records[i].index;
    case (records[i].kind)
      REPLAY_WB: u_policy_replay.replay_wb(wb_log[index].msg);
      REPLAY_REQ: u_policy_replay.replay_req(req_log[index].msg);
      REPLAY_IO_WRITE:
      u_policy_replay.replay_io_write(io_write_line_log[index].line,
                                      io_write_line_log[index].stash,
                                      io_write_line_log[index].part);
      REPLAY_IO_READ: u_policy_replay.replay_io_read(io_read_line_log[index].line);
      default: u_policy_replay.replay_store(silent_store_log[index].core,
                                            silent_store_log[index].line);
    endcase
  end
  return int'(u_policy_replay.replay_read_hits);
endfunction
