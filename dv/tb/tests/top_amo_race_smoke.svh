// An atomic racing an Upgrade of the same line, in both orders. Cores 0 and
// 1 share the line in S and core 2 sends the atomic.
// Upgrade first: the atomic waits for core 0's CompAck, then finds core 0 as
// owner and computes on the value core 0 stored.
// Atomic first: core 0's Upgrade arrives while the atomic waits for core 0's
// snoop answer; the atomic frees the SF entry, so the Upgrade is answered
// with DAT holding the atomic's result, and core 0's store lands on top.

// Index of the first request of a core to a line with an op, from a cycle
function automatic int find_req_op(int core, nb_line_addr_t line, nb_req_op_e op, longint after);
  foreach (req_log[i])
  if (longint'(req_log[i].cycle) >= after && int'(req_log[i].msg.core) == core &&
        line_of(req_log[i].msg.addr) == line && req_log[i].msg.op == op)
    return i;
  return -1;
endfunction

task automatic top_amo_race_smoke();
  nb_addr_t target;
  logic [63:0] value;
  logic [63:0] stored;
  logic [63:0] old_value;
  logic poison;
  logic error;
  longint start;
  int upgrade;
  int atomic;
  int atomic_dat;

  wait_init();

  // Upgrade first
  target = llc_line(70, 6);
  l2_load(0, target, value, poison);
  l2_load(1, target, value, poison);
  stored = store_value(0, 1, target);
  l2_set_snoop_delay(1, 200, 200);
  start = cycle;
  fork
    l2_store(0, target, stored);
    begin
      while (count_snoops(1, line_of(target), start, cycle + 1) == 0) @(posedge clk);
      l2_atomic(2, target, NB_AMO_ADD, 1'b1, 64'd3, 64'd0, old_value, error);
    end
  join
  l2_set_snoop_delay(1, 0, 0);
  upgrade = find_req_op(0, line_of(target), NB_REQ_UPGRADE, start);
  atomic = find_req_op(2, line_of(target), NB_REQ_ATOMIC, start);
  tb_check(upgrade >= 0 && atomic >= 0, "window not reached: no Upgrade or no atomic sent");
  tb_check(find_rsp(0, req_log[upgrade].msg.txn, start) >= 0,
           "Upgrade that came first did not get UpgradeGrant");
  tb_check(!error && old_value == stored, $sformatf(
           "atomic after the Upgrade returned %h, expected core 0's store %h", old_value, stored));
  tb_check(count_snoops(0, line_of(target), longint'(req_log[atomic].cycle), cycle) == 1,
           "atomic did not snoop the new owner");
  load_expect(3, target, stored + 64'd3, "read after Upgrade then atomic");
  wait_quiet();

  // Atomic first
  target = llc_line(71, 6);
  l2_load(0, target, value, poison);
  l2_load(1, target, value, poison);
  stored = store_value(0, 2, target + 8);
  l2_set_snoop_delay(0, 200, 200);
  start = cycle;
  fork
    l2_atomic(2, target, NB_AMO_SWAP, 1'b1, 64'h0123_4567_89AB_CDEF, 64'd0, old_value, error);
    begin
      while (count_snoops(0, line_of(target), start, cycle + 1) == 0) @(posedge clk);
      l2_store(0, target + 8, stored);
    end
  join
  l2_set_snoop_delay(0, 0, 0);
  atomic = find_req_op(2, line_of(target), NB_REQ_ATOMIC, start);
  upgrade = find_req_op(0, line_of(target), NB_REQ_UPGRADE, start);
  atomic_dat = find_dat(2, req_log[atomic].msg.txn, start);
  tb_check(upgrade >= 0 && atomic_dat >= 0 && req_log[upgrade].cycle < dat_log[atomic_dat].cycle,
           "window not reached: core 0 sent no Upgrade while the atomic was in flight");
  tb_check(!error && old_value == value, "atomic that came first returned a wrong old value");
  tb_check(find_dat(0, req_log[upgrade].msg.txn, start) >= 0,
           "Upgrade after the atomic was not answered with DAT");
  load_expect(0, target, 64'h0123_4567_89AB_CDEF, "Upgrade's DAT lacks the atomic's result");
  load_expect(4, target + 8, stored, "core 0's store after the race");
  load_expect(4, target, 64'h0123_4567_89AB_CDEF, "atomic result after the race");
  wait_quiet();
endtask

`NB_TOP_TEST(top_amo_race_smoke)
