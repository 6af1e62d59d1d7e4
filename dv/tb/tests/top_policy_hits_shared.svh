// Sixteen cores sharing one pool of lines, against the hit replay

`include "feature_helpers.svh"

localparam int SHARED_HOT_SETS = 16;
localparam int SHARED_HOT_TAGS = 28;
localparam int SHARED_COLD_LINES = 200;

nb_addr_t shared_pool[$];
int shared_turns[6];
int shared_turns_skipped;
int shared_posted_core[$];
int shared_posted_id[$];

// Up to 24 lines this core asked for lately, to draw Upgrades, stores to held
// lines and evictions from
task automatic shared_core_traffic(input int core, input int cycles);
  logic [63:0] state;
  nb_addr_t touched[$];
  state = random_state(300 + core);
  for (int step = 0; step < cycles; step++) begin
    int roll;
    int kind;
    string command;
    nb_addr_t address;
    nb_addr_t candidates[$];
    nb_mesi_e held;
    bit found;
    logic [63:0] value;
    @(posedge clk);
    if (random_below(state, 100) >= 8) continue;

    // Weights 6, 3, 2, 1, 4, 5
    roll = random_below(state, 21);
    kind = roll < 6 ? 0 : roll < 9 ? 1 : roll < 11 ? 2 : roll < 12 ? 3 : roll < 16 ? 4 : 5;
    value = {next_random(state), next_random(state)};
    found = 1'b0;
    case (kind)
      0, 1: begin
        for (int attempt = 0; attempt < 4 && !found; attempt++) begin
          address = shared_pool[random_below(state, shared_pool.size())];
          found = !u_l2.l2_holds(core, address, held);
        end
        command = kind == 0 ? "load" : "store";
        if (found) begin
          touched.push_back(address);
          if (touched.size() > 24) void'(touched.pop_front());
        end
      end
      3: begin
        address = shared_pool[random_below(state, shared_pool.size())];
        found = 1'b1;
        command = "atomic";
      end
      default: begin
        foreach (touched[i]) begin
          if (u_l2.l2_holds(core, touched[i], held) && (kind != 2 || held == NB_MESI_S))
            candidates.push_back(touched[i]);
        end
        found = candidates.size() != 0;
        if (found) address = candidates[random_below(state, candidates.size())];
        command = kind == 5 ? "evict" : "store";
        if (found && kind == 4 && u_l2.l2_holds(core, address, held) && held == NB_MESI_E)
          silent_store_log.push_back('{cycle, core, line_of(address)});
      end
    endcase
    if (!found) begin
      shared_turns_skipped++;
      continue;
    end
    shared_turns[kind]++;
    address = address + nb_addr_t'(8 * random_below(state, 8));
    shared_posted_core.push_back(core);
    shared_posted_id.push_back(u_l2.post(core, command, address, value,
                                         nb_amo_op_e'(random_below(state, 7)), 1'b1,
                                         {next_random(state), next_random(state)}, 0, 0, 0, 0));
  end
endtask

// Whole-line INCR bursts of one to four lines in the hot sets. Writes share
// one AWID, so the scoreboard's order of pending writes is the slice's.
task automatic shared_io_traffic(input int cycles);
  logic [63:0] state;
  state = random_state(400);
  for (int step = 0; step < cycles; step++) begin
    int lines;
    int set;
    nb_addr_t address;
    @(posedge clk);
    if (random_below(state, 100) != 0) continue;
    set = 16 + random_below(state, SHARED_HOT_SETS);
    lines = 1 + random_below(state, 4);
    if (set + lines > 16 + SHARED_HOT_SETS) lines = 16 + SHARED_HOT_SETS - set;
    address = llc_line(set, random_below(state, SHARED_HOT_TAGS));
    if (random_below(state, 2) == 1) begin
      logic [7:0] payload[$];
      io_posted_t posted;
      for (int i = 0; i < 64 * lines; i++) payload.push_back(8'(next_random(state)));
      io_post(address, payload, random_below(state, 2) == 1, nb_part_t'(1 + random_below(state, 2)),
              '0, posted);
      fork
        automatic io_posted_t waiting = posted;
        begin
          logic [1:0] resp;
          io_finish(waiting, resp);
          tb_check(resp == 2'b00, "shared-line I/O write not OKAY");
        end
      join_none
    end else begin
      fork
        automatic nb_addr_t first = address;
        automatic int count = lines;
        begin
          logic [7:0] data[$];
          logic [1:0] resp;
          logic poison;
          longint unsigned issued;
          issued = $time;
          u_io.io_read(first, 64 * count, NB_IO_ID_W'(1), 2'b01, data, resp, poison);
          io_reads_done++;
          tb_check(resp == 2'b00 && !poison, "shared-line I/O read not OKAY");
          for (int line = 0; line < count; line++) begin
            logic [511:0] line_data;
            for (int i = 0; i < 64; i++) line_data[8*i+:8] = data[64*line+i];
            u_l2.u_sb.sb_io_read_line(line_of(first) + nb_line_addr_t'(line), line_data, 2'b00,
                                      issued);
          end
        end
      join_none
    end
  end
  wait fork;
endtask

// CompAcks wait up to 8 cycles at the channel gate
task automatic shared_ack_delay(input int cycles);
  logic [63:0] state;
  longint stop;
  state = random_state(500);
  stop = cycle + longint'(cycles);
  while (cycle < stop) begin
    hold_channel(CH_ACK, 1'b1);
    wait_cycles(random_below(state, 9));
    hold_channel(CH_ACK, 1'b0);
    wait_cycles(1 + random_below(state, 8));
  end
endtask

// Replay model as the slice was set up: two partitions on overlapping ways
function automatic void shared_replay_setup();
  u_policy_replay.ref_reset();
  u_policy_replay.ref_set_features(1'b1, 1'b1, 1'b1);
  u_policy_replay.replay_from_states = 1'b1;
  u_policy_replay.ref_reg_write(12'h510, 32'h0000_0FFF);
  u_policy_replay.ref_reg_write(12'h520, 32'h0000_FFF0);
endfunction

function automatic real shared_percent(input int slice_hits, input int replay_hits);
  return 100.0 * real'(slice_hits - replay_hits) / real'(replay_hits);
endfunction

task automatic top_policy_hits_shared();
  int cycles;
  int slice_hits;
  int register_hits;
  int handshake_hits;
  int answer_hits;
  longint difference;

  wait_init();
  cycles = 10000;
  void'($value$plusargs("traffic_cycles=%d", cycles));
  max_cycles = 1_000_000;

  // 448 lines in sixteen sets, and one line in each of 200 other sets
  for (int set = 16; set < 16 + SHARED_HOT_SETS; set++) begin
    for (int tag = 0; tag < SHARED_HOT_TAGS; tag++) shared_pool.push_back(llc_line(set, tag));
  end
  for (int i = 0; i < SHARED_COLD_LINES; i++) shared_pool.push_back(llc_line(32 + i, 0));

  reg_write(12'h510, 32'h0000_0FFF);
  reg_write(12'h520, 32'h0000_FFF0);
  for (int core = 0; core < NB_CORES; core++) begin
    u_l2.l2_set_partition(core, nb_part_t'(core < 8 ? 1 : 2));
    l2_set_snoop_delay(core, 0, 8);
  end
  l2_set_capacity(12);
  l2_set_backpressure(10, 10, 10);

  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      shared_core_traffic(worker, cycles);
    join_none
  end
  fork
    shared_io_traffic(cycles);
    shared_ack_delay(cycles);
  join_none
  wait fork;
  foreach (shared_posted_id[i]) begin
    logic [63:0] unused_value;
    logic unused_flag;
    u_l2.collect(shared_posted_core[i], shared_posted_id[i], unused_value, unused_flag);
  end
  l2_flush_all();
  wait_quiet();

  // Hits of the slice, at DAT and in the class statistics
  slice_hits = policy_slice_hits();
  register_hits = 0;
  for (int k = 0; k < NB_CLASSES; k++) begin
    logic [31:0] value;
    reg_read(NB_CLASS_STATS + 12'(16 * k), value);
    register_hits += int'(value);
  end

  shared_replay_setup();
  handshake_hits = policy_replay_hits(1'b0);
  shared_replay_setup();
  answer_hits = policy_replay_hits(1'b1);

  $display("shared hits: slice %0d, class statistics %0d", slice_hits, register_hits);
  $display("shared hits: replay in handshake order %0d (%0.2f%%), in answer order %0d (%0.2f%%)",
           handshake_hits, shared_percent(slice_hits, handshake_hits), answer_hits,
           shared_percent(slice_hits, answer_hits));
  $display(
      "shared traffic: %0d REQ, %0d WB flits, %0d I/O write and %0d I/O read line operations, %0d silent stores",
      req_log.size(), wb_log.size(), io_write_line_log.size(), io_read_line_log.size(),
      silent_store_log.size());
  $display("shared turns: ReadShared %0d, ReadUnique %0d, Upgrade %0d, atomic %0d, store %0d, eviction %0d, skipped %0d",
           shared_turns[0], shared_turns[1], shared_turns[2], shared_turns[3], shared_turns[4],
           shared_turns[5], shared_turns_skipped);

  tb_check(handshake_hits > 100, $sformatf("only %0d hits in the replay", handshake_hits));
  tb_check(io_write_line_log.size() > 0 && io_read_line_log.size() > 0,
           "no I/O write or no I/O read line operation ran");
  difference = longint'(slice_hits) - longint'(handshake_hits);
  if (difference < 0) difference = -difference;
  tb_check(difference * 50 <= longint'(handshake_hits), "hits differ by more than 2%");
  tb_check(register_hits == slice_hits,
           $sformatf("class statistics count %0d read hits, DAT %0d", register_hits, slice_hits));
endtask

`NB_TOP_TEST(top_policy_hits_shared)
