// Sixteen cores of random traffic, then the REQ and WB transfers replayed in
// port handshake order through a second reference model. Total LLC read hits
// of the slice must come within 2% of the replay's.

nb_ref_model #(.LLC_SETS(LLC_SETS)) u_policy_replay ();

task automatic top_policy_hits();
  int operations;
  int slice_hits;
  int replay_hits;
  int request_index;
  int writeback_index;
  longint difference;
  bit wb_open;

  wait_init();
  operations = 400;
  void'($value$plusargs("ops=%d", operations));
  max_cycles = 2_000_000;

  // The footprint is near the LLC's capacity and several times the L2s', so
  // evicted lines come back as LLC hits and the LLC replaces lines.
  l2_set_capacity(32);
  l2_set_backpressure(10, 10, 10);
  u_l2.l2_set_traffic_mix(10, 10, 0);
  for (int core = 0; core < NB_CORES; core++) begin
    fork
      automatic int worker = core;
      l2_random_traffic(worker, operations, llc_line(0, 0, 4), 3072, 30, 100 + worker);
    join_none
  end
  wait fork;
  l2_flush_all();
  wait_quiet();

  // Slice hits: read data with c4 set, counted once per line
  slice_hits = 0;
  foreach (dat_log[i]) begin
    if (dat_log[i].msg.op == NB_DAT_READ && !dat_log[i].msg.last && dat_log[i].msg.c4)
      slice_hits++;
  end

  // Replay in handshake order. A WriteBack counts at its first flit. Within
  // one cycle the WB goes first, because a WB never waits for a REQ.
  u_policy_replay.ref_reset();
  u_policy_replay.ref_set_features(1'b1, 1'b1, 1'b1);
  u_policy_replay.replay_read_hits = 0;
  request_index = 0;
  writeback_index = 0;
  wb_open = 1'b0;
  while (request_index < req_log.size() || writeback_index < wb_log.size()) begin
    bit take_wb;
    if (writeback_index >= wb_log.size()) take_wb = 1'b0;
    else if (request_index >= req_log.size()) take_wb = 1'b1;
    else take_wb = wb_log[writeback_index].cycle <= req_log[request_index].cycle;
    if (take_wb) begin
      if (!wb_open) u_policy_replay.replay_wb(wb_log[writeback_index].msg);
      wb_open = !wb_log[writeback_index].msg.last;
      writeback_index++;
    end else begin
      u_policy_replay.replay_req(req_log[request_index].msg);
      request_index++;
    end
  end
  replay_hits = int'(u_policy_replay.replay_read_hits);

  difference = longint'(slice_hits) - longint'(replay_hits);
  if (difference < 0) difference = -difference;
  $display("policy hits: slice %0d, reference model replay %0d, %0d REQ and %0d WB flits",
           slice_hits, replay_hits, req_log.size(), wb_log.size());
  tb_check(replay_hits > 100, $sformatf("only %0d hits in the replay", replay_hits));
  tb_check(difference * 50 <= longint'(replay_hits),
           $sformatf("slice hits %0d differ from the replay's %0d by more than 2%%", slice_hits,
                     replay_hits));
endtask

`NB_TOP_TEST(top_policy_hits)
