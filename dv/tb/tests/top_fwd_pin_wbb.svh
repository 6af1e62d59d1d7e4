// Many reads take lines from WBBs that drain to memory while further dead
// dirty WriteBacks compete for the same WBBs and W is slowed. A WBB must stay
// pinned until the copy has read both beats, so every forwarded line must be
// the one written back, in both beats.

// A read was served from a WBB when its data came before the B of the line's
// memory write and the evicting core was never snooped for it
function automatic bit forwarded(int writer, int reader, nb_addr_t target, longint start);
  int request;
  int answer;
  if (count_snoops(writer, line_of(target), start, cycle) != 0) return 1'b0;
  request = find_req(reader, line_of(target), start);
  if (request < 0) return 1'b0;
  answer = find_dat(reader, req_log[request].msg.txn, longint'(req_log[request].cycle));
  if (answer < 0) return 1'b0;
  foreach (mem_aw_log[i]) begin
    if (mem_aw_log[i].line == line_of(target) && longint'(mem_aw_log[i].cycle) >= start) begin
      foreach (mem_b_log[j])
      if (mem_b_log[j].id == mem_aw_log[i].id && mem_b_log[j].cycle > mem_aw_log[i].cycle)
        return dat_log[answer].cycle < mem_b_log[j].cycle;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic top_fwd_pin_wbb();
  logic [NB_VERDICT_W-1:0] verdict;
  int rounds;
  int forwards;

  wait_init();
  rounds   = 4;
  forwards = 0;

  // Full sets, so dead dirty WriteBacks find no invalid way
  for (int set = 130; set < 138; set++) begin
    fork
      automatic int filled = set;
      fill_set_live(filled, 5, filled - 130);
    join_none
  end
  wait fork;
  verdict = '0;
  for (int core = 0; core < 8; core++) verdict[4*core+:4] = 4'hF;
  force_verdict(verdict);
  u_mem.mem_set_backpressure(10, 10, 60, 0, 0);
  u_mem.mem_set_write_latency(20, 80);
  u_mem.mem_set_reorder(1'b1);

  for (int round = 0; round < rounds; round++) begin
    for (int pair = 0; pair < 8; pair++) begin
      fork
        automatic int writer = pair;
        automatic int reader = pair + 8;
        automatic nb_addr_t target = llc_line(130 + pair, NB_LLC_WAYS + 2 + round, 5);
        automatic nb_addr_t filler = llc_line(130 + pair, NB_LLC_WAYS + 10 + round, 5);
        begin
          logic [63:0] low;
          logic [63:0] high;
          longint start;
          low  = store_value(writer, round + 1, target);
          high = store_value(writer, round + 1, target + 48);
          l2_store(writer, target, low);
          l2_store(writer, target + 48, high);
          l2_store(writer, filler, store_value(writer, round + 1, filler));
          start = cycle;
          fork
            l2_evict(writer, target);
            begin
              while (find_wb(writer, line_of(target), start) < 0) @(posedge clk);
              load_expect(reader, target, low, "forwarded line, beat 0");
              load_expect(reader, target + 48, high, "forwarded line, beat 1");
            end
            begin
              while (find_wb(writer, line_of(target), start) < 0) @(posedge clk);
              l2_evict(writer, filler);
            end
          join
          if (forwarded(writer, reader, target, start)) forwards++;
        end
      join_none
    end
    wait fork;
    wait_quiet();
  end
  release_verdict();
  u_mem.mem_set_backpressure(0, 0, 0, 0, 0);
  wait_quiet();
  $display("%0d of %0d reads served from a WBB", forwards, rounds * 8);
  tb_check(forwards > 0, "window not reached: no read was served from a draining WBB");
endtask

`NB_TOP_TEST(top_fwd_pin_wbb)
