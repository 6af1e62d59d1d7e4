// Unit test of nb_egress with random bank hits, tracker DAT and RSP, and L2 backpressure

module tb_egress;
  import nb_pkg::*;

  localparam int unsigned HitLines = 3;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned Sources = NB_BANKS + 1;
  localparam int unsigned SrcTracker = NB_BANKS;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = !clk;

  logic         dat_egr_valid          [NB_BANKS];
  nb_dat_msg_t  dat_egr_msg            [NB_BANKS];
  logic         egr_arb_hit_credit_ret [NB_BANKS];
  logic         trk_egr_dat_valid;
  logic         egr_trk_dat_ready;
  nb_dat_hdr_t  trk_egr_dat_hdr;
  logic         trk_egr_dat_poison;
  logic         egr_trk_dat_done_valid;
  nb_trk_t      egr_trk_dat_done_id;
  logic         trk_egr_rsp_valid;
  logic         egr_trk_rsp_ready;
  nb_rsp_msg_t  trk_egr_rsp;
  logic         egr_lb_rd_valid;
  logic         lb_egr_rd_ready;
  nb_lb_rd_t    egr_lb_rd;
  logic         egr_lb_rd_atomic;
  logic         lb_egr_rdata_valid;
  nb_lb_rdata_t lb_egr_rdata;
  logic         slice_l2_dat_valid;
  logic         l2_slice_dat_ready;
  nb_dat_msg_t  slice_l2_dat_msg;
  logic         slice_l2_rsp_valid;
  logic         l2_slice_rsp_ready;
  nb_rsp_msg_t  slice_l2_rsp_msg;

  nb_egress #(
      .HIT_LINES(HitLines)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dat_egr_valid         (dat_egr_valid),
      .dat_egr_msg           (dat_egr_msg),
      .egr_arb_hit_credit_ret(egr_arb_hit_credit_ret),
      .trk_egr_dat_valid     (trk_egr_dat_valid),
      .egr_trk_dat_ready     (egr_trk_dat_ready),
      .trk_egr_dat_hdr       (trk_egr_dat_hdr),
      .trk_egr_dat_poison    (trk_egr_dat_poison),
      .egr_trk_dat_done_valid(egr_trk_dat_done_valid),
      .egr_trk_dat_done_id   (egr_trk_dat_done_id),
      .trk_egr_rsp_valid     (trk_egr_rsp_valid),
      .egr_trk_rsp_ready     (egr_trk_rsp_ready),
      .trk_egr_rsp           (trk_egr_rsp),
      .egr_lb_rd_valid       (egr_lb_rd_valid),
      .lb_egr_rd_ready       (lb_egr_rd_ready),
      .egr_lb_rd             (egr_lb_rd),
      .egr_lb_rd_atomic      (egr_lb_rd_atomic),
      .lb_egr_rdata_valid    (lb_egr_rdata_valid),
      .lb_egr_rdata          (lb_egr_rdata),
      .slice_l2_dat_valid    (slice_l2_dat_valid),
      .l2_slice_dat_ready    (l2_slice_dat_ready),
      .slice_l2_dat_msg      (slice_l2_dat_msg),
      .slice_l2_rsp_valid    (slice_l2_rsp_valid),
      .l2_slice_rsp_ready    (l2_slice_rsp_ready),
      .slice_l2_rsp_msg      (slice_l2_rsp_msg)
  );

  // ---------------------------------------------------------------------------
  // Random numbers

  logic [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic nb_data_t rnd_data();
    nb_data_t value;
    for (int i = 0; i < NB_DATA_W / 32; i++) begin
      value[32*i+:32] = rnd();
    end
    return value;
  endfunction

  int unsigned cycle = 0;
  string       fail_reason = "";

  function automatic void fail(string reason);
    if (fail_reason == "") begin
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
      $display("ERROR %s", fail_reason);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs

  int unsigned p_hit = 30;
  int unsigned p_beat_gap = 10;
  int unsigned p_trk_dat = 30;
  int unsigned p_atomic = 20;
  int unsigned p_rsp = 30;
  int unsigned p_dat_ready = 70;
  int unsigned p_rsp_ready = 70;
  int unsigned p_lb_ready = 70;
  bit          traffic_on = 1'b0;

  // ---------------------------------------------------------------------------
  // Expected messages, one queue per source in the order the source made them

  typedef struct {
    nb_dat_msg_t flit[2];
    int unsigned flits;
    int unsigned source;
  } line_t;

  line_t       expect_q              [ Sources] [$];
  line_t       current_line;
  bit          mid_line = 1'b0;
  int unsigned flit_index = 0;

  // Bank side
  int unsigned credits               [NB_BANKS];
  bit          bank_mid              [NB_BANKS];
  nb_dat_msg_t bank_beat1            [NB_BANKS];
  int unsigned bank_gap              [NB_BANKS];
  int unsigned bank_lines_out        [NB_BANKS];
  int unsigned bank_credits_back     [NB_BANKS];
  int unsigned bank_flits_in         [NB_BANKS];
  int unsigned bank_flits_out        [NB_BANKS];

  // Tracker side: one DAT in progress per MSHR
  bit          mshr_busy             [NB_MSHRS];
  bit          mshr_atomic           [NB_MSHRS];
  nb_data_t    buf_data              [NB_MSHRS] [2];
  logic        buf_poison            [NB_MSHRS] [2];
  nb_trk_t     done_expect_q         [       $];
  int unsigned trk_flits_in = 0;
  int unsigned trk_flits_out = 0;

  // RSP
  nb_rsp_msg_t rsp_expect_q          [       $];

  // Statistics
  int unsigned lines_seen            [ Sources];
  int unsigned atomics_seen = 0;
  int unsigned forced_seen = 0;
  int unsigned rsp_seen = 0;
  int unsigned fast_checks = 0;
  int unsigned dat_busy = 0;
  int unsigned dat_cycles = 0;
  bit          count_busy = 1'b0;

  // A hit beat that finds the egress empty must be on DAT one cycle later
  bit          fast_pending = 1'b0;
  bit          trk_second_due = 1'b0;
  nb_dat_msg_t fast_flit;

  function automatic nb_txn_t txn_of(int unsigned value);
    return nb_txn_t'(value);
  endfunction

  task automatic clear_models();
    for (int s = 0; s < Sources; s++) begin
      expect_q[s].delete();
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      credits[b] = HitLines;
      bank_mid[b] = 1'b0;
      bank_flits_in[b] = 0;
      bank_flits_out[b] = 0;
      bank_lines_out[b] = 0;
      bank_credits_back[b] = 0;
    end
    for (int m = 0; m < NB_MSHRS; m++) begin
      mshr_busy[m] = 1'b0;
    end
    done_expect_q.delete();
    rsp_expect_q.delete();
    trk_flits_in = 0;
    trk_flits_out = 0;
    mid_line = 1'b0;
    fast_pending = 1'b0;
    trk_second_due = 1'b0;
  endtask

  function automatic bit egress_empty();
    for (int b = 0; b < NB_BANKS; b++) begin
      if (bank_flits_in[b] != bank_flits_out[b]) begin
        return 1'b0;
      end
    end
    return trk_flits_in == trk_flits_out && !slice_l2_dat_valid && !mid_line;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock edge: monitors with the values before the edge, then new inputs

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int b = 0; b < NB_BANKS; b++) begin
        dat_egr_valid[b] <= 1'b0;
      end
      trk_egr_dat_valid  <= 1'b0;
      trk_egr_rsp_valid  <= 1'b0;
      lb_egr_rd_ready    <= 1'b0;
      lb_egr_rdata_valid <= 1'b0;
      l2_slice_dat_ready <= 1'b0;
      l2_slice_rsp_ready <= 1'b0;
    end else begin
      monitor();
      drive();
    end
  end

  task automatic monitor();
    // The unloaded hit path from the previous cycle
    if (fast_pending) begin
      fast_pending = 1'b0;
      fast_checks += 1;
      if (!slice_l2_dat_valid || slice_l2_dat_msg != fast_flit) begin
        fail("hit beat into an empty egress was not on DAT the next cycle");
      end
    end

    if (count_busy) begin
      dat_cycles += 1;
      if (slice_l2_dat_valid && l2_slice_dat_ready) begin
        dat_busy += 1;
      end
    end

    // Bank beats. Only a lone beat into an empty egress has a fixed outcome.
    begin
      automatic int arriving = 0;
      automatic int lone = -1;
      for (int b = 0; b < NB_BANKS; b++) begin
        if (dat_egr_valid[b]) begin
          arriving += 1;
          lone = b;
        end
      end
      if (arriving == 1 && !dat_egr_msg[lone].last && egress_empty()) begin
        fast_pending = 1'b1;
        fast_flit = dat_egr_msg[lone];
      end
      for (int b = 0; b < NB_BANKS; b++) begin
        if (dat_egr_valid[b]) begin
          bank_flits_in[b] += 1;
        end
      end
    end

    // Credit returns follow a line's last flit into the output register
    if (slice_l2_dat_valid && slice_l2_dat_msg.last && is_new_output() && mid_line &&
        current_line.source < NB_BANKS) begin
      bank_lines_out[current_line.source] += 1;
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      if (egr_arb_hit_credit_ret[b]) begin
        bank_credits_back[b] += 1;
        credits[b] += 1;
        if (credits[b] > HitLines) begin
          fail($sformatf("bank %0d got more credits back than it spent", b));
        end
        if (bank_credits_back[b] > bank_lines_out[b]) begin
          fail($sformatf("bank %0d credit returned before its line reached DAT", b));
        end
      end
    end

    // Tracker requests and buffer reads
    if (trk_egr_dat_valid && egr_trk_dat_ready) begin
      automatic int m = int'(trk_egr_dat_hdr.trk);
      automatic line_t line;
      line.source = SrcTracker;
      line.flits  = (trk_egr_dat_hdr.op == NB_DAT_ATOMIC) ? 1 : 2;
      for (int beat = 0; beat < 2; beat++) begin
        line.flit[beat] = '{
            core: trk_egr_dat_hdr.core,
            txn: trk_egr_dat_hdr.txn,
            trk: trk_egr_dat_hdr.trk,
            op: trk_egr_dat_hdr.op,
            state: trk_egr_dat_hdr.state,
            c4: trk_egr_dat_hdr.c4,
            data: buf_data[m][beat],
            poison: buf_poison[m][beat] || trk_egr_dat_poison,
            last: (beat == int'(line.flits) - 1)
        };
      end
      expect_q[SrcTracker].push_back(line);
      if (trk_egr_dat_poison) begin
        forced_seen += 1;
      end
      trk_flits_in += line.flits;
    end
    if (egr_lb_rd_valid && lb_egr_rd_ready) begin
      automatic int m = int'(egr_lb_rd.trk);
      if (m >= NB_MSHRS || !mshr_busy[m]) begin
        fail($sformatf("buffer read of tracker %0d with no DAT in progress", m));
      end else if (egr_lb_rd_atomic != mshr_atomic[m]) begin
        fail($sformatf("buffer read of MSHR %0d beat %0d marked %0s", m, egr_lb_rd.beat,
                       egr_lb_rd_atomic ? "atomic for a read DAT" : "not atomic for an atomic DAT"));
      end else if (egr_lb_rd_atomic && egr_lb_rd.beat) begin
        fail($sformatf("atomic DAT of MSHR %0d read from beat 1", m));
      end
    end

    // DAT output. The second flit of a tracker line follows the first at once,
    // because the tracker path competes only with whole lines.
    if (trk_second_due && !slice_l2_dat_valid) begin
      fail("gap inside a tracker line on DAT");
    end
    trk_second_due = 1'b0;
    if (slice_l2_dat_valid && l2_slice_dat_ready) begin
      check_dat_flit(slice_l2_dat_msg);
      trk_second_due = mid_line && current_line.source == SrcTracker;
    end

    // Tracker completions, in the order their last flits went out
    if (egr_trk_dat_done_valid) begin
      if (done_expect_q.size() == 0 || done_expect_q[0] != egr_trk_dat_done_id) begin
        fail($sformatf("DAT done for tracker %0d out of order", egr_trk_dat_done_id));
      end else begin
        automatic int m = int'(egr_trk_dat_done_id);
        void'(done_expect_q.pop_front());
        // The buffer is free now, so change it to expose a late read
        buf_data[m][0] = rnd_data();
        buf_data[m][1] = rnd_data();
        mshr_busy[m]   = 1'b0;
      end
    end

    // RSP
    if (trk_egr_rsp_valid && egr_trk_rsp_ready) begin
      rsp_expect_q.push_back(trk_egr_rsp);
    end
    if (slice_l2_rsp_valid && l2_slice_rsp_ready) begin
      if (rsp_expect_q.size() == 0 || rsp_expect_q[0] != slice_l2_rsp_msg) begin
        fail("RSP lost, duplicated or out of order");
      end else begin
        void'(rsp_expect_q.pop_front());
        rsp_seen += 1;
      end
    end
  endtask

  // A flit is new on the output when the previous one was taken or none was there
  logic out_valid_prev = 1'b0;
  logic out_take_prev = 1'b0;

  function automatic bit is_new_output();
    return !out_valid_prev || out_take_prev;
  endfunction

  always @(posedge clk) begin
    out_valid_prev <= rst_n && slice_l2_dat_valid;
    out_take_prev  <= slice_l2_dat_valid && l2_slice_dat_ready;
  end

  task automatic check_dat_flit(nb_dat_msg_t flit);
    if (!mid_line) begin
      automatic int source = -1;
      for (int s = 0; s < Sources; s++) begin
        if (source < 0 && expect_q[s].size() > 0 && expect_q[s][0].flit[0] == flit) begin
          source = s;
        end
      end
      if (source < 0) begin
        fail($sformatf(
             "DAT flit for core %0d txn %0d matches no source's next line", flit.core, flit.txn));
        return;
      end
      current_line = expect_q[source].pop_front();
      flit_index   = 1;
    end else begin
      if (flit != current_line.flit[flit_index]) begin
        fail("DAT flit of another line inside a line, or wrong second beat");
        return;
      end
      flit_index += 1;
    end
    if (current_line.source == SrcTracker) begin
      trk_flits_out += 1;
    end else begin
      bank_flits_out[current_line.source] += 1;
    end
    mid_line = (flit_index < current_line.flits);
    if (!mid_line) begin
      lines_seen[current_line.source] += 1;
      if (current_line.source == SrcTracker) begin
        done_expect_q.push_back(current_line.flit[0].trk);
        if (current_line.flits == 1) begin
          atomics_seen += 1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers

  task automatic drive();
    // Banks: beat 1 follows beat 0, sometimes after a gap
    for (int b = 0; b < NB_BANKS; b++) begin
      dat_egr_valid[b] <= 1'b0;
      if (bank_mid[b]) begin
        if (bank_gap[b] == 0) begin
          dat_egr_valid[b] <= 1'b1;
          dat_egr_msg[b]   <= bank_beat1[b];
          bank_mid[b] = 1'b0;
        end else begin
          bank_gap[b] -= 1;
        end
      end else if (traffic_on && credits[b] > 0 && chance(p_hit)) begin
        automatic line_t line = make_hit_line(b);
        credits[b] -= 1;
        expect_q[b].push_back(line);
        dat_egr_valid[b] <= 1'b1;
        dat_egr_msg[b]   <= line.flit[0];
        bank_beat1[b] = line.flit[1];
        bank_mid[b]   = 1'b1;
        bank_gap[b]   = chance(p_beat_gap) ? rnd_range(1, 4) : 0;
      end
    end

    // Tracker DAT requests
    if (!trk_egr_dat_valid || egr_trk_dat_ready) begin
      automatic bit issue = 1'b0;
      if (traffic_on && chance(p_trk_dat)) begin
        automatic int m = int'(rnd_range(0, NB_MSHRS - 1));
        if (!mshr_busy[m]) begin
          issue = 1'b1;
          start_tracker_dat(m);
        end
      end
      if (!issue) begin
        trk_egr_dat_valid <= 1'b0;
      end
    end

    // RSP requests
    if (!trk_egr_rsp_valid || egr_trk_rsp_ready) begin
      if (traffic_on && chance(p_rsp)) begin
        trk_egr_rsp_valid <= 1'b1;
        trk_egr_rsp <= '{
            core: nb_core_t'(rnd()),
            txn: txn_of(rnd()),
            trk: nb_trk_t'(rnd_range(0, NB_TRACKERS - 1)),
            op: nb_rsp_op_e'(rnd_range(0, 2)),
            dirty: 1'(rnd())
        };
      end else begin
        trk_egr_rsp_valid <= 1'b0;
      end
    end

    // Line buffer
    if (egr_lb_rd_valid && lb_egr_rd_ready) begin
      lb_egr_rdata_valid <= 1'b1;
      lb_egr_rdata <= '{
          data: buf_data[egr_lb_rd.trk][egr_lb_rd.beat],
          poison: buf_poison[egr_lb_rd.trk][egr_lb_rd.beat]
      };
    end else begin
      lb_egr_rdata_valid <= 1'b0;
      lb_egr_rdata <= '{data: rnd_data(), poison: 1'(rnd())};
    end
    lb_egr_rd_ready <= chance(p_lb_ready);

    l2_slice_dat_ready <= chance(p_dat_ready);
    l2_slice_rsp_ready <= chance(p_rsp_ready);
  endtask

  function automatic line_t make_hit_line(int b);
    line_t       line;
    nb_dat_msg_t flit;
    flit.core = nb_core_t'(rnd());
    flit.txn = txn_of(rnd());
    flit.trk = nb_trk_t'(rnd_range(0, NB_MSHRS - 1));
    flit.op = NB_DAT_READ;
    flit.state = nb_mesi_e'(rnd_range(1, 3));
    flit.c4 = 1'b1;
    line.source = b;
    line.flits = 2;
    for (int beat = 0; beat < 2; beat++) begin
      flit.data = rnd_data();
      flit.poison = chance(5);
      flit.last = (beat == 1);
      line.flit[beat] = flit;
    end
    return line;
  endfunction

  task automatic start_tracker_dat(int m);
    bit atomic = chance(p_atomic);
    mshr_busy[m] = 1'b1;
    mshr_atomic[m] = atomic;
    for (int beat = 0; beat < 2; beat++) begin
      buf_data[m][beat]   = rnd_data();
      buf_poison[m][beat] = chance(5);
    end
    trk_egr_dat_valid <= 1'b1;
    trk_egr_dat_poison <= chance(5);
    trk_egr_dat_hdr <= '{
        core: nb_core_t'(rnd()),
        txn: txn_of(rnd()),
        trk: nb_trk_t'(m),
        op: atomic ? NB_DAT_ATOMIC : NB_DAT_READ,
        state: atomic ? NB_MESI_I : nb_mesi_e'(rnd_range(1, 3)),
        c4: 1'b0
    };
  endtask

  // ---------------------------------------------------------------------------
  // Phases

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    for (int s = 0; s < Sources; s++) begin
      if (expect_q[s].size() != 0) begin
        return 1'b0;
      end
    end
    for (int b = 0; b < NB_BANKS; b++) begin
      if (bank_mid[b] || credits[b] != HitLines) begin
        return 1'b0;
      end
    end
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (mshr_busy[m]) begin
        return 1'b0;
      end
    end
    return !trk_egr_dat_valid && !trk_egr_rsp_valid && rsp_expect_q.size() == 0 &&
           !slice_l2_dat_valid;
  endfunction

  task automatic drain(string phase);
    int unsigned waited = 0;
    traffic_on = 1'b0;
    while (!idle() && waited < 5000) begin
      @(posedge clk);
      waited += 1;
    end
    if (!idle()) begin
      fail($sformatf("%s: traffic did not drain", phase));
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
  endtask

  task automatic set_random_knobs();
    p_hit       = rnd_range(5, 80);
    p_beat_gap  = rnd_range(0, 30);
    p_trk_dat   = rnd_range(5, 80);
    p_atomic    = rnd_range(0, 50);
    p_rsp       = rnd_range(5, 80);
    p_dat_ready = rnd_range(20, 100);
    p_rsp_ready = rnd_range(20, 100);
    p_lb_ready  = rnd_range(20, 100);
  endtask

  // Called at the falling edge that ends reset: a hit beat, a tracker DAT and
  // an RSP in the first cycle
  task automatic present_after_reset();
    line_t line = make_hit_line(0);
    credits[0] -= 1;
    expect_q[0].push_back(line);
    dat_egr_valid[0] = 1'b1;
    dat_egr_msg[0] = line.flit[0];
    bank_beat1[0] = line.flit[1];
    bank_mid[0] = 1'b1;
    bank_gap[0] = 0;
    start_tracker_dat(7);
    trk_egr_rsp_valid <= 1'b1;
    trk_egr_rsp <= '{core: 4'd3, txn: 6'd9, trk: 7'd50, op: NB_RSP_WB_ACK, dirty: 1'b0};
  endtask

  // One bank line into an idle egress: first flit one cycle after the beat
  task automatic directed_unloaded_hit(int b);
    line_t line;
    int    beat_cycle;
    drain("before unloaded hit");
    @(negedge clk);
    l2_slice_dat_ready = 1'b1;
    p_dat_ready = 100;
    line = make_hit_line(b);
    credits[b] -= 1;
    expect_q[b].push_back(line);
    dat_egr_valid[b] = 1'b1;
    dat_egr_msg[b] = line.flit[0];
    bank_beat1[b] = line.flit[1];
    bank_mid[b] = 1'b1;
    bank_gap[b] = 0;
    beat_cycle = cycle;
    @(negedge clk);
    if (!slice_l2_dat_valid || slice_l2_dat_msg != line.flit[0]) begin
      fail($sformatf("unloaded hit of bank %0d not on DAT one cycle after its beat", b));
    end else begin
      $display("unloaded hit, bank %0d: DAT valid %0d cycle after the bank beat", b,
               cycle - beat_cycle);
    end
    drain("unloaded hit");
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    int unsigned seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = 64'h2545_f491_4f6c_dd1d ^ {32'(seed), 32'(seed) * 32'h9e37_79b9};
    end
    for (int i = 0; i < 8; i++) begin
      void'(rnd());
    end
    $display("tb_egress: seed %0d, %0d hit lines per bank", seed, HitLines);

    for (int b = 0; b < NB_BANKS; b++) begin
      dat_egr_valid[b] = 1'b0;
    end
    trk_egr_dat_valid  = 1'b0;
    trk_egr_dat_poison = 1'b0;
    trk_egr_rsp_valid  = 1'b0;
    clear_models();
    apply_reset(4);

    present_after_reset();
    drain("first cycle after reset");

    for (int b = 0; b < NB_BANKS; b++) begin
      directed_unloaded_hit(b);
    end

    // Saturated sources with the L2 always ready: DAT must stay busy and
    // every source must get its turn. The line buffer is slow, so a tracker
    // line that went out before both beats were read would leave gaps.
    p_hit = 100;
    p_beat_gap = 0;
    p_trk_dat = 100;
    p_atomic = 0;
    p_dat_ready = 100;
    p_lb_ready = 50;
    traffic_on = 1'b1;
    wait_cycles(100);
    dat_busy   = 0;
    dat_cycles = 0;
    begin
      int unsigned lines_before[Sources];
      lines_before = lines_seen;
      count_busy   = 1'b1;
      wait_cycles(2000);
      count_busy = 1'b0;
      $display("saturated: DAT busy %0d of %0d cycles, lines %0d %0d %0d %0d, tracker %0d",
               dat_busy, dat_cycles, lines_seen[0] - lines_before[0],
               lines_seen[1] - lines_before[1], lines_seen[2] - lines_before[2],
               lines_seen[3] - lines_before[3], lines_seen[SrcTracker] - lines_before[SrcTracker]);
      for (int src = 0; src < Sources; src++) begin
        if ((lines_seen[src] - lines_before[src]) * 100 < (dat_busy / 2) * 15) begin
          fail($sformatf("source %0d got less than 15%% of the lines under full load", src));
        end
      end
    end
    drain("saturated");
    if (dat_busy * 100 < dat_cycles * 98) begin
      fail("DAT not kept busy with every source loaded");
    end

    // Random traffic and backpressure, reset in mid-traffic now and then
    for (int round = 0; round < 12; round++) begin
      set_random_knobs();
      // Light load now and then, so that hits also meet an empty egress
      if (round % 4 == 3) begin
        p_hit = rnd_range(1, 4);
        p_trk_dat = rnd_range(1, 4);
      end
      traffic_on = 1'b1;
      wait_cycles(rnd_range(500, 2000));
      if (round % 3 == 2) begin
        apply_reset(rnd_range(1, 5));
        present_after_reset();
        wait_cycles(rnd_range(100, 500));
      end
      drain($sformatf("random round %0d", round));
    end

    $display(
        "lines: banks %0d %0d %0d %0d, tracker %0d (atomics %0d), RSP %0d, unloaded hit checks %0d",
        lines_seen[0], lines_seen[1], lines_seen[2], lines_seen[3], lines_seen[SrcTracker],
        atomics_seen, rsp_seen, fast_checks);
    $display("tracker messages with forced poison: %0d", forced_seen);
    if (atomics_seen == 0 || rsp_seen == 0 || fast_checks < 20 || forced_seen == 0) begin
      fail("random traffic missed atomics, RSP, forced poison or unloaded hits");
    end

    if (fail_reason == "") begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", fail_reason);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d%s", cycle,
               (fail_reason == "") ? "" : {", first error ", fail_reason});
      $fatal(1);
    end
  end

endmodule
