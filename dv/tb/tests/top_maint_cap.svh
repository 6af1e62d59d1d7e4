// MAINT_CAP bounds the maintenance line operations in progress. Twelve lines
// in M at twelve cores, each of which holds its snoop answers 400 cycles,
// are cleaned and invalidated by one range command at the reset value of the
// cap and at caps of 2 and 1. Every operation waits for its owner's answer,
// so the snoops that wait for an answer count the operations in progress.

`include "feature_helpers.svh"

localparam int MaintCapLines = 12;
localparam int MaintCapRegion = 37;
localparam logic [NB_APB_ADDR_W-1:0] MaintCapReg = 12'h304;

// Most snoops of the lines waiting for an answer at once, taken from the
// port logs: a snoop waits from its SNP until the last SNPRSP flit of its
// core and tracker
function automatic int maint_cap_peak(input bit in_range[nb_line_addr_t], input longint since,
                                      output int mshr_snoops, output int other_snoops);
  longint opened[$];
  longint closed[$];
  int peak;
  mshr_snoops = 0;
  other_snoops = 0;
  foreach (snp_log[i]) begin
    longint answer;
    if (longint'(snp_log[i].cycle) < since || !in_range.exists(snp_log[i].msg.line)) continue;
    if (int'(snp_log[i].msg.trk) < NB_MSHRS) mshr_snoops++;
    else other_snoops++;
    answer = -1;
    foreach (snprsp_log[j]) begin
      if (snprsp_log[j].cycle <= snp_log[i].cycle || snprsp_log[j].msg.core != snp_log[i].msg.core ||
          snprsp_log[j].msg.trk != snp_log[i].msg.trk || !snprsp_log[j].msg.last)
        continue;
      answer = longint'(snprsp_log[j].cycle);
      break;
    end
    opened.push_back(longint'(snp_log[i].cycle));
    closed.push_back(answer < 0 ? cycle : answer);
  end
  peak = 0;
  foreach (opened[i]) begin
    int open;
    open = 0;
    foreach (opened[j]) if (opened[j] <= opened[i] && closed[j] > opened[i]) open++;
    if (open > peak) peak = open;
  end
  return peak;
endfunction

task automatic maint_cap_round(input int cap, input int number, output int peak);
  nb_addr_t lines[MaintCapLines];
  logic [63:0] values[MaintCapLines];
  bit in_range[nb_line_addr_t];
  nb_mesi_e state;
  longint start;
  int mshr_snoops;
  int other_snoops;

  for (int k = 0; k < MaintCapLines; k++) begin
    lines[k] = llc_line(120 + k, number, MaintCapRegion);
    values[k] = store_value(k, number, lines[k]);
    in_range[line_of(lines[k])] = 1'b1;
    l2_store(k, lines[k], values[k]);
  end
  wait_quiet();
  for (int k = 0; k < MaintCapLines; k++) l2_set_snoop_delay(k, 400, 400);

  start = cycle;
  maint_range_wait(MAINT_RANGE_CLEAN_INVALIDATE, lines[0], lines[MaintCapLines-1], 20000,
                   $sformatf("range clean-invalidate at MAINT_CAP %0d", cap));
  for (int k = 0; k < MaintCapLines; k++) l2_set_snoop_delay(k, 0, 0);
  peak = maint_cap_peak(in_range, start, mshr_snoops, other_snoops);
  $display("MAINT_CAP %0d: %0d lines, at most %0d snoops waiting at once, %0d snoops from MSHRs and %0d from WBBs, %0d cycles",
           cap, MaintCapLines, peak, mshr_snoops, other_snoops, cycle - start);

  tb_check(mshr_snoops + other_snoops == MaintCapLines, $sformatf(
           "MAINT_CAP %0d: %0d snoops for %0d lines in M", cap, mshr_snoops + other_snoops,
           MaintCapLines));
  tb_check(peak <= cap, $sformatf("MAINT_CAP %0d: %0d maintenance line operations in progress at once",
                                  cap, peak));
  for (int k = 0; k < MaintCapLines; k++) begin
    tb_check(memory_word(lines[k]) == values[k], $sformatf(
             "MAINT_CAP %0d: memory holds %h for line %0d, expected %h", cap,
             memory_word(lines[k]), k, values[k]));
    tb_check(!u_l2.l2_holds(k, lines[k], state) || state == NB_MESI_I, $sformatf(
             "MAINT_CAP %0d: core %0d still holds line %0d", cap, k, k));
  end
endtask

task automatic top_maint_cap();
  logic [31:0] caps;
  int peak_reset;
  int peak_two;
  int peak_one;

  wait_init();
  reg_read(MaintCapReg, caps);
  tb_check(caps[13:8] == 6'd4, $sformatf("NB_MSHR_CAPS %h, expected MAINT_CAP 4 after reset", caps));

  maint_cap_round(4, 1, peak_reset);
  reg_write(MaintCapReg, {caps[31:14], 6'd2, caps[7:0]});
  maint_cap_round(2, 2, peak_two);
  reg_write(MaintCapReg, {caps[31:14], 6'd1, caps[7:0]});
  maint_cap_round(1, 3, peak_one);
  reg_write(MaintCapReg, caps);
  wait_quiet();

  // Each cap must have been reached, or the round shows nothing about it
  tb_check(peak_reset == 4 && peak_two == 2 && peak_one == 1, $sformatf(
           "window not reached: peaks %0d, %0d and %0d at caps 4, 2 and 1", peak_reset, peak_two,
           peak_one));
endtask

`NB_TOP_TEST(top_maint_cap)
