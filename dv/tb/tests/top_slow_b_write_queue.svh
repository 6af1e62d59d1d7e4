// Eight dirty WriteBacks of a partition with no ways go to memory while the
// memory port takes one write at a time and memory answers every B 2,500
// cycles after its AW. The WBBs head their chains while they queue for the
// write slot, most of them far longer than 4,096 cycles. A range clean of an
// unrelated line must still end with MAINT_DONE, and every write must have
// its B and its data in memory.

`include "feature_helpers.svh"

task automatic top_slow_b_write_queue();
  localparam int Cores = 8;
  localparam int Part = 11;
  localparam int BLatency = 2500;
  localparam int LongWait = 4096;
  localparam int LongWaitsNeeded = 6;
  localparam logic [NB_APB_ADDR_W-1:0] MemCaps = 12'h300;
  nb_addr_t lines[$];
  logic [63:0] values[$];
  nb_addr_t other;
  longint start;
  longint clean_start;
  longint done_cycle;
  longint last_b;
  int long_waits;
  int answered;
  int waited;

  wait_init();

  // Each core holds its own line in M
  for (int core = 0; core < Cores; core++) begin
    lines.push_back(llc_line(40 + 3 * core, 5, 31));
    values.push_back(store_value(core, 1, lines[core]));
    u_l2.l2_set_partition(core, nb_part_t'(Part));
    l2_store(core, lines[core], values[core]);
  end
  other = llc_line(200, 9, 31);
  wait_quiet();

  // No ways for the partition, one write at a time. The model counts its
  // latency from the last W beat and the B handshake comes a few cycles
  // after the write is due, so the latency is set 4 short of the AW to B
  // time.
  reg_write(NB_PART_BASE + 12'(16 * Part), 32'd0);
  reg_write(MemCaps, 32'h0000_0130);
  u_mem.mem_set_write_latency(BLatency - 4, BLatency - 4);

  // All eight evictions at once
  start = cycle;
  for (int core = 0; core < Cores; core++) begin
    fork
      automatic int evictor = core;
      l2_evict(evictor, lines[evictor]);
    join_none
  end
  wait fork;

  waited = 0;
  forever begin
    int taken;
    taken = 0;
    foreach (lines[core]) if (find_wb(core, line_of(lines[core]), start) >= 0) taken++;
    if (taken == Cores) break;
    @(posedge clk);
    waited++;
    if (waited > 2000) tb_fail($sformatf("only %0d of %0d WriteBacks taken", taken, Cores));
  end

  // Range clean of a line no core touched
  clean_start = cycle;
  maint_range_wait(3'd1, other, other, 20000, "range clean");
  done_cycle = cycle;

  // Every write answered, and how long each waited for its AW
  long_waits = 0;
  answered = 0;
  last_b = -1;
  foreach (lines[core]) begin
    int wb;
    int ack;
    int aw;
    int b;
    wb = find_wb(core, line_of(lines[core]), start);
    ack = find_rsp(core, wb_log[wb].msg.txn, longint'(wb_log[wb].cycle));
    tb_check(ack >= 0 && rsp_log[ack].msg.op == NB_RSP_WB_ACK, $sformatf(
             "core %0d got no WbAck for its WriteBack of %h", core, lines[core]));
    aw = -1;
    foreach (mem_aw_log[i]) begin
      if (longint'(mem_aw_log[i].cycle) >= start && mem_aw_log[i].line == line_of(lines[core])) begin
        aw = i;
        break;
      end
    end
    if (aw < 0) begin
      tb_fail($sformatf("no AW for the WriteBack of %h by core %0d", lines[core], core));
    end
    b = -1;
    foreach (mem_b_log[j]) begin
      if (mem_b_log[j].cycle > mem_aw_log[aw].cycle && mem_b_log[j].id == mem_aw_log[aw].id) begin
        b = j;
        break;
      end
    end
    if (b >= 0 && longint'(mem_b_log[b].cycle) < done_cycle) answered++;
    if (b >= 0 && longint'(mem_b_log[b].cycle) > last_b) last_b = longint'(mem_b_log[b].cycle);
    if (longint'(mem_aw_log[aw].cycle) - longint'(wb_log[wb].cycle) > longint'(LongWait)) long_waits++;
    $display("core %0d line %h: WriteBack at %0d, AW at %0d, B at %0d", core, lines[core],
             wb_log[wb].cycle, mem_aw_log[aw].cycle, b >= 0 ? longint'(mem_b_log[b].cycle) : -1);
    if (b >= 0)
      tb_check(mem_b_log[b].cycle - mem_aw_log[aw].cycle >= BLatency, $sformatf(
               "B of %h came %0d cycles after its AW, expected at least %0d", lines[core],
               mem_b_log[b].cycle - mem_aw_log[aw].cycle, BLatency));
    tb_check(memory_word(lines[core]) == values[core], $sformatf(
             "memory holds %h at %h after MAINT_DONE, expected %h", memory_word(lines[core]),
             lines[core], values[core]));
  end
  $display("range clean from cycle %0d to MAINT_DONE at %0d, last B at %0d, %0d writes waited more than %0d cycles for their AW",
           clean_start, done_cycle, last_b, long_waits, LongWait);
  tb_check(answered == Cores, $sformatf("MAINT_DONE with %0d of %0d writes answered by B",
                                        answered, Cores));
  tb_check(long_waits >= LongWaitsNeeded, $sformatf(
           "window not reached: %0d writes waited more than %0d cycles for their AW, expected %0d",
           long_waits, LongWait, LongWaitsNeeded));

  reg_write(NB_PART_BASE + 12'(16 * Part), 32'h0000_FFFF);
  reg_write(MemCaps, 32'h0000_3030);
  u_mem.mem_set_write_latency(8, 8);
  for (int core = 0; core < Cores; core++) u_l2.l2_set_partition(core, '0);
  wait_quiet();
endtask

`NB_TOP_TEST(top_slow_b_write_queue)
