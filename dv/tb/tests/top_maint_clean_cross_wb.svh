// A range clean of a line that core 8 holds in M, while core 8's WriteBack of
// the line is held and then presented a few cycles after the command's APB
// write. When the clean's SnpShared reaches core 8 first, core 8 answers from
// its eviction buffer and the clean makes both a cleanup pass and a data pass.

`include "feature_helpers.svh"

localparam int CleanCrossRegion = 41;
localparam int CleanCrossCore = 8;
localparam int CleanCrossReader = 2;

// The clean's SnpShared to core 8 from a cycle on, or -1
function automatic int clean_cross_snoop(input nb_addr_t address, input longint since);
  foreach (snp_log[i])
  if (longint'(snp_log[i].cycle) >= since && int'(snp_log[i].msg.core) == CleanCrossCore &&
        snp_log[i].msg.line == line_of(address) && snp_log[i].msg.op == NB_SNP_SHARED &&
        nb_is_mshr(snp_log[i].msg.trk))
    return i;
  return -1;
endfunction

// First flit of core 8's answer to a snoop, or -1
function automatic int clean_cross_answer(input int snoop);
  foreach (snprsp_log[i])
  if (snprsp_log[i].cycle >= snp_log[snoop].cycle &&
        int'(snprsp_log[i].msg.core) == CleanCrossCore &&
        snprsp_log[i].msg.trk == snp_log[snoop].msg.trk)
    return i;
  return -1;
endfunction

task automatic clean_cross_round(input int round, input int spacing, inout int crossings);
  nb_addr_t line;
  logic [63:0] stored;
  logic [31:0] status;
  longint start;
  longint command_done;
  int wb;
  int ack;
  int snoop;
  int answer;
  int waited;
  string what;

  what = $sformatf("round %0d, WriteBack %0d cycles after the command", round, spacing);
  line = llc_line(60 + 3 * round, 5, CleanCrossRegion);
  stored = store_value(CleanCrossCore, round + 1, line);

  // Core 8 owns the line in M, and its WriteBack waits in the WB channel
  l2_store(CleanCrossCore, line, stored);
  hold_channel(CH_WB, 1'b1);
  wait_cycles(2);
  start = cycle;
  l2_evict(CleanCrossCore, line);
  wait_cycles(4);
  tb_check(find_wb(CleanCrossCore, line_of(line), start) < 0,
           {what, ": the WriteBack left while the channel was held"});

  // Range clean of the line, then the WriteBack
  reg_write(NB_MAINT_START_LO_REG, {line[31:6], 6'd0});
  reg_write(NB_MAINT_START_HI_REG, {16'd0, line[47:32]});
  reg_write(NB_MAINT_END_LO_REG, {line[31:6], 6'd0});
  reg_write(NB_MAINT_END_HI_REG, {16'd0, line[47:32]});
  reg_write(NB_MAINT_CMD, 32'd1);
  command_done = cycle;
  wait_cycles(spacing);
  hold_channel(CH_WB, 1'b0);
  reg_read(NB_STATUS, status);
  if (status[STATUS_MAINT_REJECTED]) tb_fail({what, ": command rejected"});
  wait_status(STATUS_MAINT_DONE, 5000, what);

  // Memory holds core 8's data once the command is done
  tb_check(memory_word(line) == stored,
           $sformatf("%s: memory holds %h after MAINT_DONE, expected %h", what,
                     memory_word(line), stored));

  // The WriteBack gets its WbAck
  ack = -1;
  wb = -1;
  for (waited = 0; ack < 0; waited++) begin
    wb = find_wb(CleanCrossCore, line_of(line), start);
    if (wb >= 0) begin
      ack = find_rsp(CleanCrossCore, wb_log[wb].msg.txn, longint'(wb_log[wb].cycle));
      if (ack >= 0 && rsp_log[ack].msg.op != NB_RSP_WB_ACK) ack = -1;
    end
    if (ack < 0) begin
      if (waited > 3000) tb_fail({what, ": the WriteBack got no WbAck"});
      @(posedge clk);
    end
  end
  wait_quiet();

  // The crossing: the SnpShared found the line in core 8's eviction buffer
  snoop = clean_cross_snoop(line, start);
  answer = -1;
  if (snoop >= 0) begin
    answer = clean_cross_answer(snoop);
    tb_check(answer >= 0, {what, ": core 8 never answered the clean's SnpShared"});
    tb_check(snprsp_log[answer].msg.has_data && snprsp_log[answer].msg.dirty &&
             !snprsp_log[answer].msg.final_shared,
             {what, ": the answer was not dirty data from the eviction buffer"});
    tb_check(rsp_log[ack].cycle > snprsp_log[answer].cycle,
             {what, ": WbAck before the answer from the eviction buffer"});
    tb_check(!sf_presence_of(line)[CleanCrossCore],
             {what, ": core 8 is still in the line's presence"});
    crossings++;
  end
  $display("%s: WB taken at %0d, command done at %0d, SnpShared at %0d, answer at %0d, WbAck at %0d",
           what, wb_log[wb].cycle, command_done, snoop >= 0 ? int'(snp_log[snoop].cycle) : -1,
           answer >= 0 ? int'(snprsp_log[answer].cycle) : -1, rsp_log[ack].cycle);

  // Later reads return core 8's data
  load_expect(CleanCrossReader, line, stored, {what, ": read after the clean"});
  l2_flush_all();
  wait_quiet();
endtask

task automatic top_maint_clean_cross_wb();
  int spacings[$] = '{0, 1, 2, 3, 4, 6, 8, 12};
  int crossings;

  wait_init();
  if (!BACKDOOR) tb_fail("array backdoor not compiled in (define NB_SLICE_BACKDOOR)");
  crossings = 0;
  foreach (spacings[i]) clean_cross_round(i, spacings[i], crossings);

  $display("range cleans that met the WriteBack in core 8's eviction buffer: %0d of %0d",
           crossings, spacings.size());
  if (crossings == 0) tb_fail("window not reached: no SnpShared found the line in the eviction buffer");
  scoreboard_memory_check();
endtask

`NB_TOP_TEST(top_maint_clean_cross_wb)
