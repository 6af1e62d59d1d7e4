// Unit testbench of the maintenance engine: its walks, the queue of deferred ways and the drain

module tb_maint;

  import nb_pkg::*;
  import nb_maint_pkg::*;

  // A small slice keeps every walk short, so many of them fit in one run
  localparam int Sets = 16;
  localparam int SfSets = 2 * Sets;
  localparam int Ways = NB_LLC_WAYS;
  localparam int SfWays = NB_SF_WAYS;
  localparam int Slots = Sets * Ways;
  localparam int JobLimit = 80000;
  localparam int RandomRounds = 14;

  int unsigned seed = 1;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DUT
  logic                                      pipe_all_init_done;
  logic                                      reg_maint_cmd_valid;
  nb_maint_cmd_t                             reg_maint_cmd;
  logic                                      reg_maint_reclaim_valid;
  nb_part_mask_t                             reg_maint_reclaim_part;
  logic                                      reg_maint_damage_clear;
  logic                 [               5:0] reg_maint_mshr_cap;
  logic                                      maint_reg_cmd_busy;
  logic                                      maint_reg_flush_busy;
  logic                                      maint_reg_reclaim_busy;
  logic                                      maint_reg_damage_busy;
  logic                                      maint_reg_cmd_done;
  logic                                      maint_reg_flush_done;
  logic                                      maint_reg_reclaim_done;
  logic                                      maint_arb_valid;
  nb_maint_pass_t                            maint_arb_pass;
  logic                                      arb_maint_issue_p0;
  nb_trk_t                                   arb_trk_alloc_id_p0;
  logic                                      pipe_all_p1_valid;
  nb_p1_result_t                             pipe_all_p1_result;
  logic                                      pipe_maint_valid_p5;
  nb_maint_p4_t                              pipe_maint_p5;
  logic                                      maint_pipe_flush_active;
  nb_part_mask_t                             maint_pipe_reclaim_part;
  logic                                      maint_pipe_recount_start;
  logic                                      maint_pipe_recount_commit;
  nb_maint_defer_list_t                      maint_pipe_defer;
  logic                                      trk_arb_mshr_free         [NB_MSHRS];
  logic                                      pipe_trk_alloc_valid_p4;
  nb_trk_t                                   pipe_trk_alloc_id_p4;
  nb_trk_rec_t                               pipe_trk_alloc_rec_p4;
  logic                                      mem_trk_wr_done_valid;
  nb_trk_t                                   mem_trk_wr_done_id;
  logic                 [   NB_TRACKERS-1:0] trk_maint_busy;
  logic                 [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid;

  nb_maint #(
      .LLC_SETS(Sets)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_all_init_done       (pipe_all_init_done),
      .reg_maint_cmd_valid      (reg_maint_cmd_valid),
      .reg_maint_cmd            (reg_maint_cmd),
      .reg_maint_reclaim_valid  (reg_maint_reclaim_valid),
      .reg_maint_reclaim_part   (reg_maint_reclaim_part),
      .reg_maint_damage_clear   (reg_maint_damage_clear),
      .reg_maint_mshr_cap       (reg_maint_mshr_cap),
      .maint_reg_cmd_busy       (maint_reg_cmd_busy),
      .maint_reg_flush_busy     (maint_reg_flush_busy),
      .maint_reg_reclaim_busy   (maint_reg_reclaim_busy),
      .maint_reg_damage_busy    (maint_reg_damage_busy),
      .maint_reg_cmd_done       (maint_reg_cmd_done),
      .maint_reg_flush_done     (maint_reg_flush_done),
      .maint_reg_reclaim_done   (maint_reg_reclaim_done),
      .maint_arb_valid          (maint_arb_valid),
      .maint_arb_pass           (maint_arb_pass),
      .arb_maint_issue_p0       (arb_maint_issue_p0),
      .arb_trk_alloc_id_p0      (arb_trk_alloc_id_p0),
      .pipe_all_p1_valid        (pipe_all_p1_valid),
      .pipe_all_p1_result       (pipe_all_p1_result),
      .pipe_maint_valid_p5      (pipe_maint_valid_p5),
      .pipe_maint_p5            (pipe_maint_p5),
      .maint_pipe_flush_active  (maint_pipe_flush_active),
      .maint_pipe_reclaim_part  (maint_pipe_reclaim_part),
      .maint_pipe_recount_start (maint_pipe_recount_start),
      .maint_pipe_recount_commit(maint_pipe_recount_commit),
      .maint_pipe_defer         (maint_pipe_defer),
      .trk_arb_mshr_free        (trk_arb_mshr_free),
      .pipe_trk_alloc_valid_p4  (pipe_trk_alloc_valid_p4),
      .pipe_trk_alloc_id_p4     (pipe_trk_alloc_id_p4),
      .pipe_trk_alloc_rec_p4    (pipe_trk_alloc_rec_p4),
      .mem_trk_wr_done_valid    (mem_trk_wr_done_valid),
      .mem_trk_wr_done_id       (mem_trk_wr_done_id),
      .trk_maint_busy           (trk_maint_busy),
      .mem_maint_wpt_valid      (mem_maint_wpt_valid)
  );

  // ---------------------------------------------------------------------------
  // Arrays, busy ways and trackers of the model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit            valid;
    bit            dirty;
    nb_part_t      part;
    nb_line_addr_t line;
  } llc_line_t;

  typedef struct {
    bit            valid;
    nb_line_addr_t line;
  } sf_entry_t;

  llc_line_t llc         [  Sets] [  Ways];
  int        llc_busy_end[  Sets] [  Ways];
  bit        llc_changed [  Sets] [  Ways];
  bit        llc_mark    [  Sets];
  sf_entry_t sf          [SfSets] [SfWays];
  int        sf_busy_end [SfSets] [SfWays];
  bit        sf_changed  [SfSets];
  bit        sf_mark     [SfSets];

  typedef enum int {
    JOB_NONE,
    JOB_RANGE,
    JOB_SETWAY,
    JOB_FLUSH,
    JOB_RECLAIM,
    JOB_CLEAR
  } job_e;

  typedef enum int {
    TRK_FREE,
    TRK_TRAFFIC,
    TRK_LINE,
    TRK_LINKED,
    TRK_SPARE,
    TRK_VICTIM
  } trk_state_e;

  trk_state_e    trk_state  [   NB_TRACKERS];
  int            trk_end    [   NB_TRACKERS];
  bit            trk_write  [   NB_TRACKERS];
  int            trk_wpt    [   NB_TRACKERS];
  int            trk_freed  [   NB_TRACKERS];
  int            trk_free_at[   NB_TRACKERS];
  job_e          trk_job    [   NB_TRACKERS];
  nb_line_addr_t trk_line   [   NB_TRACKERS];
  bit            trk_inval  [   NB_TRACKERS];

  bit            wpt_held   [NB_WPT_ENTRIES];
  int            wpt_b_at   [NB_WPT_ENTRIES];
  int            wpt_freed  [NB_WPT_ENTRIES];

  // ---------------------------------------------------------------------------
  // Pipe model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit             valid;
    nb_maint_pass_t pass;
    job_e           job;
    int             trk;
    int             spare;
    int             issued;
    int             slot;
    bit             revisit;
  } stage_t;

  stage_t        issue_q;
  stage_t        p1;
  stage_t        p2;
  stage_t        p3;
  stage_t        p4;
  stage_t        p5;
  nb_maint_p4_t  p4_result;
  bit            p4_report;
  nb_part_mask_t reclaim_part_seen;

  // ---------------------------------------------------------------------------
  // Walk records and job bookkeeping
  // ---------------------------------------------------------------------------

  typedef struct {
    bit   active;
    bit   complete;
    job_e job;
    int   start;
    int   last_first;
    int   last_report;
    int   sweep_end;
    bit   committed;
    int   effective[Slots];
    bit   seen[Slots];
    bit   deferred[Slots];
    bit   flight[Slots];
    int   defer_at[Slots];
    bit   acted[Slots];
    int   undefer_at[Slots];
    int   deferred_count;
  } llc_walk_t;

  typedef struct {
    bit active;
    bit complete;
    int last_first;
    int effective[SfSets];
    bit seen[SfSets];
    bit deferred[SfSets];
    bit flight[SfSets];
    bit acted[SfSets];
  } sf_walk_t;

  llc_walk_t     llc_walk;
  sf_walk_t      sf_walk;
  int            owed               [nb_line_addr_t];
  int            reported           [nb_line_addr_t];
  int            passed             [nb_line_addr_t];
  int            line_flight;

  bit            clear_active;
  bit            clear_seen         [        SfSets];
  int            clear_last_first;
  int            clear_left;
  int            clear_requests;
  int            clear_last_request;
  int            clear_walk_starts  [             $];
  int            clear_done_at;

  // The command accepted by the registers (range, set/way or flush)
  bit            cmd_pending;
  job_e          cmd_job;
  nb_maint_cmd_t cmd;
  int            cmd_accept;
  int            cmd_done_at;
  int            flush_done_at;
  int            range_passed       [nb_line_addr_t];
  int            range_left;
  int            setway_effective;
  int            setway_flight;
  bit            cmd_work_done;

  // Reclaim requests not yet served by a walk that started after them
  typedef struct {
    int            cycle;
    nb_part_mask_t parts;
    bit            served;
  } reclaim_req_t;

  reclaim_req_t  reclaim_reqs         [$];
  nb_part_mask_t reclaim_walk_parts;
  int            reclaim_walk_start;
  int            reclaim_done_at;
  int            reclaim_last_request;
  int            reclaim_walks_done;

  job_e          running;
  bit            recount_start_seen;
  int            recount_start_due;

  // Drain of a command and of a reclaim walk. The copies are taken at the
  // earliest cycle the engine may take its own, so every bit in them must be
  // seen clear before the done pulse.
  typedef struct {
    bit on;
    int ready;
    bit trk[NB_TRACKERS];
    int trk_left;
    int ready2;
    bit wpt[NB_WPT_ENTRIES];
    int wpt_left;
  } drain_t;

  drain_t         cmd_drain;
  drain_t         reclaim_drain;
  int             drain_trk_wait_max;
  int             drain_wpt_wait_max;

  // Issue stream
  bit             offered_last;
  bit             issued_last;
  nb_maint_pass_t offered_pass;
  int             last_issue;
  bit             repeat_due;
  nb_maint_pass_t repeat_pass;

  // Stimulus asked for by the script, driven by the cycle model
  bit             ask_cmd;
  nb_maint_cmd_t  ask_cmd_value;
  bit             ask_reclaim;
  nb_part_mask_t  ask_reclaim_parts;
  bit             ask_clear;

  // Knobs of the current phase
  int             grant_percent;
  int             squash_percent;
  int             busy_percent;
  int             sf_busy_percent;
  int             traffic_percent;
  int             spare_percent;
  int             init_hold;

  int             now;
  int             errors;
  int             count_revisits_withdrawn;
  bit             in_reset;

  // Counts
  int             count_llc_deferrals;
  int             count_llc_requeues;
  int             count_llc_revisits;
  int             count_early_revisits;
  int             count_sf_deferrals;
  int             count_sf_revisits;
  int             count_squashes;
  int             count_repeats;
  int             count_links;
  int             count_setway_waits;
  int             count_line_passes;
  int             count_walk_passes;
  int             count_victims;
  int             count_drain_trk_waits;
  int             count_drain_wpt_waits;
  int             count_mid_resets;
  int             count_long_busy;
  int             long_slot;
  int             long_end;
  int             long_delay_max;
  int             count_jobs             [6];
  int             count_busy_line_passes;
  int             count_sf_probe_early;
  int             defer_add_lag_max;
  int             defer_drop_lag_max;
  int             cap_max_seen;

  function automatic void error(string what);
    errors++;
    if (errors <= 400) $display("ERROR at cycle %0d: %s", now, what);
  endfunction

  function automatic int slot_of(int set, int way);
    return way * Sets + set;
  endfunction

  function automatic int set_of(nb_line_addr_t line);
    return int'(line[NB_LLC_SET_W-1:0]) % Sets;
  endfunction

  function automatic int sf_set_of(nb_line_addr_t line);
    return int'(line[NB_SF_SET_W-1:0]) % SfSets;
  endfunction

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int k = 0; k < 32; k++) bits[32*k+:32] = $urandom();
    return bits;
  endfunction

  function automatic bit sf_busy_now(int sf_set, int way);
    return sf[sf_set][way].valid && (now < sf_busy_end[sf_set][way]);
  endfunction

  function automatic string pass_text(nb_maint_pass_t pass);
    return $sformatf(
        "{op %0d kind %0d line 0x%0h way %0d inval %b spare %b}",
        pass.op,
        pass.kind,
        pass.line,
        pass.way,
        pass.inval,
        pass.spare
    );
  endfunction

  // A pass on a deferred LLC way or SF set
  function automatic bit is_revisit(nb_maint_pass_t pass);
    if (pass.op != NB_OP_MAINT_SETWAY) return 1'b0;
    if (pass.kind inside {NB_MAINT_FLUSH_LLC, NB_MAINT_RECLAIM})
      return llc_walk.active && llc_walk.deferred[slot_of(set_of(pass.line), int'(pass.way))];
    if (pass.kind == NB_MAINT_SF_PROBE)
      return sf_walk.active && sf_walk.deferred[sf_set_of(pass.line)];
    return 1'b0;
  endfunction

  function automatic string role_of(nb_maint_pass_t pass);
    if (is_revisit(pass)) return "revisit";
    return "pass";
  endfunction

  function automatic job_e job_of(nb_maint_pass_t pass);
    if (pass.op == NB_OP_MAINT_LINE) return cmd_pending ? cmd_job : JOB_NONE;
    case (pass.kind)
      NB_MAINT_CLEAN, NB_MAINT_CLEAN_INVAL: return JOB_SETWAY;
      NB_MAINT_FLUSH_LLC, NB_MAINT_SF_PROBE: return JOB_FLUSH;
      NB_MAINT_RECLAIM: return JOB_RECLAIM;
      NB_MAINT_DAMAGE_CLEAR: return JOB_CLEAR;
      default: return JOB_NONE;
    endcase
  endfunction

  // A line is busy while a way or SF entry holding it belongs to an operation
  function automatic bit line_busy(nb_line_addr_t line);
    int set = set_of(line);
    int sf_set = sf_set_of(line);
    for (int way = 0; way < Ways; way++) begin
      if (llc[set][way].valid && llc[set][way].line == line && now < llc_busy_end[set][way])
        return 1'b1;
    end
    for (int way = 0; way < SfWays; way++) begin
      if (sf[sf_set][way].valid && sf[sf_set][way].line == line && now < sf_busy_end[sf_set][way])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int duration();
    int pick = $urandom_range(99);
    if (pick < 60) return $urandom_range(80, 10);
    if (pick < 95) return $urandom_range(400, 80);
    return $urandom_range(1500, 400);
  endfunction

  // ---------------------------------------------------------------------------
  // Array contents
  // ---------------------------------------------------------------------------

  function automatic llc_line_t new_llc_line(int set);
    llc_line_t entry;
    entry.valid = 1'b1;
    entry.dirty = ($urandom_range(99) < 50);
    entry.part = nb_part_t'($urandom_range(3));
    entry.line = (nb_line_addr_t'($urandom_range(32'h000F_FFFF, 1)) << $clog2(Sets)) |
        nb_line_addr_t'(set);
    return entry;
  endfunction

  function automatic sf_entry_t new_sf_entry(int sf_set);
    sf_entry_t entry;
    entry.valid = 1'b1;
    entry.line = (nb_line_addr_t'($urandom_range(32'h000F_FFFF, 1)) << $clog2(SfSets)) |
        nb_line_addr_t'(sf_set);
    return entry;
  endfunction

  task automatic fill_arrays(int llc_percent, int sf_percent);
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        llc[set][way]         = '{default: '0};
        llc_changed[set][way] = 1'b0;
        if ($urandom_range(99) < llc_percent) llc[set][way] = new_llc_line(set);
      end
      llc_mark[set] = ($urandom_range(99) < 20);
    end
    for (int sf_set = 0; sf_set < SfSets; sf_set++) begin
      for (int way = 0; way < SfWays; way++) begin
        sf[sf_set][way] = '{default: '0};
        if ($urandom_range(99) < sf_percent) sf[sf_set][way] = new_sf_entry(sf_set);
      end
      sf_changed[sf_set] = 1'b0;
      sf_mark[sf_set]    = ($urandom_range(99) < 20);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------

  function automatic int free_tracker(int first, int last, bit highest, int free_before);
    if (highest) begin
      for (int id = last; id >= first; id--)
      if (trk_state[id] == TRK_FREE && trk_free_at[id] < 0 && trk_freed[id] <= free_before)
        return id;
    end else begin
      for (int id = first; id <= last; id++)
      if (trk_state[id] == TRK_FREE && trk_free_at[id] < 0 && trk_freed[id] <= free_before)
        return id;
    end
    return -1;
  endfunction

  function automatic void take_tracker(int id, trk_state_e state, job_e job, int busy_for,
                                       bit write);
    trk_state[id]   = state;
    trk_end[id]     = now + busy_for;
    trk_write[id]   = write;
    trk_wpt[id]     = -1;
    trk_job[id]     = job;
    trk_free_at[id] = -1;
  endfunction

  function automatic void free_tracker_now(int id);
    if (trk_wpt[id] >= 0)
      wpt_b_at[trk_wpt[id]] = now + ((($urandom_range(
          99
      ) < 10)) ? $urandom_range(
          900, 300
      ) : $urandom_range(
          60, 1
      ));
    trk_state[id]   = TRK_FREE;
    trk_freed[id]   = now;
    trk_wpt[id]     = -1;
    trk_job[id]     = JOB_NONE;
    trk_free_at[id] = -1;
  endfunction

  function automatic int maint_mshrs();
    int count = 0;
    for (int id = 0; id < NB_MSHRS; id++) begin
      if (trk_state[id] inside {TRK_LINE, TRK_LINKED}) count++;
    end
    return count;
  endfunction

  function automatic bit job_trackers_free(job_e job);
    for (int id = 0; id < NB_TRACKERS; id++) begin
      if (trk_state[id] != TRK_FREE && trk_job[id] == job) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit job_in_pipe(job_e job);
    if (issue_q.valid && issue_q.job == job) return 1'b1;
    if (p1.valid && p1.job == job) return 1'b1;
    if (p2.valid && p2.job == job) return 1'b1;
    if (p3.valid && p3.job == job) return 1'b1;
    if (p4.valid && p4.job == job) return 1'b1;
    if (p5.valid && p5.job == job) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // P1: outcome and the walk records
  // ---------------------------------------------------------------------------

  function automatic bit set_conflict(nb_line_addr_t line);
    stage_t ahead[4];
    ahead = '{p2, p3, p4, p5};
    foreach (ahead[k]) begin
      if (ahead[k].valid && ((set_of(
              ahead[k].pass.line
          ) == set_of(
              line
          )) || (sf_set_of(
              ahead[k].pass.line
          ) == sf_set_of(
              line
          ))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void llc_walk_p1(ref stage_t stage);
    int slot = stage.slot;
    if (llc_walk.deferred[slot]) begin
      llc_walk.deferred[slot]   = 1'b0;
      llc_walk.undefer_at[slot] = now;
      llc_walk.deferred_count--;
      llc_walk.flight[slot] = 1'b1;
      stage.revisit         = 1'b1;
      count_llc_revisits++;
      if (llc_walk.last_first < Slots - 1) count_early_revisits++;
    end else if (!llc_walk.seen[slot] && !llc_walk.flight[slot]) begin
      if (slot <= llc_walk.last_first)
        error($sformatf(
              "LLC walk: first visit of slot %0d after slot %0d", slot, llc_walk.last_first));
      llc_walk.last_first = slot;
      if (slot == Slots - 1) llc_walk.sweep_end = now;
      llc_walk.seen[slot]   = 1'b1;
      llc_walk.flight[slot] = 1'b1;
    end else begin
      error($sformatf(
            "LLC walk: slot %0d (set %0d way %0d) visited again, effective %0d, in flight %b",
            slot,
            slot % Sets,
            slot / Sets,
            llc_walk.effective[slot],
            llc_walk.flight[slot]
            ));
    end
  endfunction

  function automatic void sf_walk_p1(ref stage_t stage);
    int sf_set = stage.slot;
    if (sf_walk.deferred[sf_set]) begin
      sf_walk.deferred[sf_set] = 1'b0;
      sf_walk.flight[sf_set]   = 1'b1;
      stage.revisit            = 1'b1;
      count_sf_revisits++;
    end else if (!sf_walk.seen[sf_set] && !sf_walk.flight[sf_set]) begin
      if (sf_set <= sf_walk.last_first)
        error($sformatf("SF walk: first probe of SF set %0d after %0d", sf_set, sf_walk.last_first
              ));
      sf_walk.last_first     = sf_set;
      sf_walk.seen[sf_set]   = 1'b1;
      sf_walk.flight[sf_set] = 1'b1;
      if (llc_walk.active && !llc_walk.complete) count_sf_probe_early++;
    end else begin
      error($sformatf(
            "SF walk: SF set %0d probed again, effective %0d", sf_set, sf_walk.effective[sf_set]));
    end
  endfunction

  function automatic void line_pass_p1(stage_t stage);
    nb_line_addr_t line = stage.pass.line;
    count_line_passes++;
    if (stage.job == JOB_RANGE) begin
      if (line < cmd.start || line > cmd.last) begin
        error($sformatf(
              "range: line pass for 0x%0h outside 0x%0h to 0x%0h", line, cmd.start, cmd.last));
      end else if (range_passed.exists(line)) begin
        error($sformatf("range: line 0x%0h passed twice", line));
      end else begin
        range_passed[line] = 1;
        range_left--;
      end
    end else if (stage.job == JOB_FLUSH) begin
      if (owed.exists(line)) begin
        owed.delete(line);
      end else if (reported.exists(line)) begin
        count_busy_line_passes++;
      end else begin
        error($sformatf("flush: line pass for 0x%0h, which no probe reported", line));
      end
      passed[line] = passed.exists(line) ? passed[line] + 1 : 1;
      if (!reported.exists(line) || passed[line] > reported[line])
        error($sformatf(
              "flush: line 0x%0h passed %0d times after %0d probes showed it",
              line,
              passed[line],
              reported.exists(
                  line
              ) ? reported[line] : 0
              ));
    end
  endfunction

  function automatic void clear_p1(stage_t stage);
    int sf_set = stage.slot;
    if (!clear_active) error("damage clear pass with no clear walk");
    else if (clear_seen[sf_set]) error($sformatf("damage clear: SF set %0d passed twice", sf_set));
    else begin
      if (sf_set <= clear_last_first)
        error($sformatf("damage clear: SF set %0d after %0d", sf_set, clear_last_first));
      clear_last_first   = sf_set;
      clear_seen[sf_set] = 1'b1;
      clear_left--;
      if (clear_left == 0) begin
        clear_active  = 1'b0;
        clear_done_at = now;
        if (running == JOB_CLEAR) running = JOB_NONE;
      end
    end
  endfunction

  task automatic evaluate_p1();
    nb_p1_result_t result;
    result = '0;
    pipe_all_p1_valid = 1'b0;
    if (p1.valid) begin
      nb_p1_outcome_e outcome;
      outcome = NB_P1_PROCEED;
      if (set_conflict(p1.pass.line) || ($urandom_range(99) < squash_percent))
        outcome = NB_P1_SQUASH;
      else if (p1.pass.op == NB_OP_MAINT_LINE && line_busy(p1.pass.line)) outcome = NB_P1_LINK;
      pipe_all_p1_valid     = 1'b1;
      result.outcome        = outcome;
      result.op.op          = p1.pass.op;
      result.op.src         = NB_SRC_MAINT;
      result.op.line        = p1.pass.line;
      result.op.trk         = p1.trk >= 0 ? nb_trk_t'(p1.trk) : nb_trk_t'(NB_TRACKERS);
      result.op.setway      = (p1.pass.op != NB_OP_MAINT_LINE);
      result.op.setway_way  = p1.pass.way;
      result.op.maint_kind  = p1.pass.kind;
      result.op.spare_valid = (p1.spare >= 0);
      result.op.spare_wbb   = p1.spare >= 0 ? nb_trk_t'(p1.spare) : '0;
      if (outcome == NB_P1_SQUASH) begin
        count_squashes++;
        repeat_due  = 1'b1;
        repeat_pass = p1.pass;
        if (p1.trk >= 0) trk_free_at[p1.trk] = now + 1;
        if (p1.spare >= 0) trk_free_at[p1.spare] = now + 1;
        p1.valid = 1'b0;
      end else begin
        if (p1.pass.op == NB_OP_MAINT_LINE) line_pass_p1(p1);
        else if (p1.pass.kind inside {NB_MAINT_FLUSH_LLC, NB_MAINT_RECLAIM}) llc_walk_p1(p1);
        else if (p1.pass.kind == NB_MAINT_SF_PROBE) sf_walk_p1(p1);
        else if (p1.pass.kind == NB_MAINT_DAMAGE_CLEAR) clear_p1(p1);
        else setway_flight++;
        if (outcome == NB_P1_LINK) begin
          count_links++;
          trk_state[p1.trk] = TRK_LINKED;
          trk_line[p1.trk]  = p1.pass.line;
          trk_inval[p1.trk] = p1.pass.inval;
          if (p1.spare >= 0) trk_free_at[p1.spare] = now + 1;
          p1.valid = 1'b0;
        end
      end
    end else if ($urandom_range(99) < 30) begin
      // Other sources in P1, which the engine must ignore
      pipe_all_p1_valid = 1'b1;
      result            = nb_p1_result_t'(random_bits() >> (1024 - $bits(nb_p1_result_t)));
      result.outcome    = nb_p1_outcome_e'($urandom_range(2));
      result.op.src     = nb_op_source_e'(($urandom_range(1) != 0) ? $urandom_range(2, 0) : 4);
      if (result.op.src == NB_SRC_SCRUB) result.op.op = NB_OP_SCRUB;
    end
    pipe_all_p1_result = result;
  endtask

  // ---------------------------------------------------------------------------
  // P4: effects of a pass, the victim WBB and the report
  // ---------------------------------------------------------------------------

  // A line pass takes effect: the LLC copy and the SF entry of the line
  function automatic bit line_effect(nb_line_addr_t line, bit inval);
    int set = set_of(line);
    int sf_set = sf_set_of(line);
    bit write = 1'b0;
    for (int way = 0; way < Ways; way++) begin
      if (llc[set][way].valid && llc[set][way].line == line) begin
        if (llc[set][way].dirty) write = 1'b1;
        if (inval) llc[set][way].valid = 1'b0;
        llc[set][way].dirty = 1'b0;
      end
    end
    for (int way = 0; way < SfWays; way++) begin
      if (sf[sf_set][way].valid && sf[sf_set][way].line == line) begin
        if ($urandom_range(99) < 30) write = 1'b1;
        if (inval) sf[sf_set][way].valid = 1'b0;
      end
    end
    return write;
  endfunction

  task automatic evaluate_p4();
    nb_maint_p4_t result;
    result                  = '0;
    p4_report               = 1'b0;
    pipe_trk_alloc_valid_p4 = 1'b0;
    pipe_trk_alloc_id_p4    = '0;
    pipe_trk_alloc_rec_p4   = '0;
    if (p4.valid && p4.pass.op == NB_OP_MAINT_LINE) begin
      bit write;
      write = line_effect(p4.pass.line, p4.pass.inval);
      trk_end[p4.trk] = now + $urandom_range(150, 3);
      trk_write[p4.trk] = write;
    end else if (p4.valid) begin
      int        set = set_of(p4.pass.line);
      int        sf_set = int'(nb_sf_set_of(p4.pass.line, Sets));
      int        way = int'(p4.pass.way);
      llc_line_t entry = llc[set][way];
      bit        take = 1'b0;
      bit        inval = 1'b0;
      bit        busy;
      case (p4.pass.kind)
        NB_MAINT_CLEAN: take = entry.valid;
        NB_MAINT_CLEAN_INVAL, NB_MAINT_FLUSH_LLC: begin
          take  = entry.valid;
          inval = 1'b1;
        end
        NB_MAINT_RECLAIM: begin
          take  = entry.valid && reclaim_part_seen[entry.part];
          inval = 1'b1;
        end
        default: ;
      endcase
      busy = take && ((now < llc_busy_end[set][way]) || (entry.dirty && p4.spare < 0));
      if (p4.pass.kind inside {NB_MAINT_FLUSH_LLC, NB_MAINT_RECLAIM} && !busy)
        llc_walk.acted[p4.slot] = 1'b1;
      if (take && !busy) begin
        if (entry.dirty) begin
          count_victims++;
          take_tracker(p4.spare, TRK_VICTIM, p4.job, $urandom_range(120, 4), 1'b1);
          pipe_trk_alloc_valid_p4     = 1'b1;
          pipe_trk_alloc_id_p4        = nb_trk_t'(p4.spare);
          pipe_trk_alloc_rec_p4.op    = NB_OP_WRITE_BACK;
          pipe_trk_alloc_rec_p4.src   = NB_SRC_TRACKER;
          pipe_trk_alloc_rec_p4.line  = entry.line;
          pipe_trk_alloc_rec_p4.part  = entry.part;
          pipe_trk_alloc_rec_p4.dirty = 1'b1;
          pipe_trk_alloc_rec_p4.maint = 1'b1;
        end
        if (inval) llc[set][way].valid = 1'b0;
        llc[set][way].dirty = 1'b0;
      end
      if (p4.spare >= 0 && !(take && !busy && entry.dirty)) trk_free_at[p4.spare] = now + 1;
      if (p4.pass.kind == NB_MAINT_FLUSH_LLC) llc_mark[set] = 1'b0;
      if (p4.pass.kind == NB_MAINT_SF_PROBE) sf_mark[sf_set] = 1'b0;
      if (p4.pass.kind == NB_MAINT_DAMAGE_CLEAR) begin
        llc_mark[set]   = 1'b0;
        sf_mark[sf_set] = 1'b0;
      end
      result.kind  = p4.pass.kind;
      result.busy  = busy;
      result.index = nb_sf_set_of(p4.pass.line, Sets);
      result.way   = p4.pass.way;
      for (int sf_way = 0; sf_way < SfWays; sf_way++) begin
        result.sf_valid[sf_way] = sf[sf_set][sf_way].valid;
        result.sf_busy[sf_way] = sf_busy_now(sf_set, sf_way);
        result.sf_line[sf_way]  = sf[sf_set][sf_way].valid ? sf[sf_set][sf_way].line :
                                  nb_line_addr_t'(random_bits());
      end
      if (p4.pass.kind == NB_MAINT_SF_PROBE && (result.sf_valid & result.sf_busy) == '0)
        sf_walk.acted[sf_set] = 1'b1;
      p4_report = 1'b1;
    end else if ($urandom_range(99) < 5) begin
      // A victim of other traffic, which is not the engine's
      int id = free_tracker(NB_MSHRS, NB_TRACKERS - 1, 1'b0, now - 1);
      if (id >= 0) begin
        take_tracker(id, TRK_TRAFFIC, JOB_NONE, duration(), 1'b1);
        pipe_trk_alloc_valid_p4     = 1'b1;
        pipe_trk_alloc_id_p4        = nb_trk_t'(id);
        pipe_trk_alloc_rec_p4.op    = NB_OP_WRITE_BACK;
        pipe_trk_alloc_rec_p4.line  = nb_line_addr_t'(random_bits());
        pipe_trk_alloc_rec_p4.dirty = 1'b1;
      end
    end else if ($urandom_range(99) < 10) begin
      // A scrub report, which the engine ignores
      p4_report    = 1'b1;
      result       = nb_maint_p4_t'(random_bits() >> (1024 - $bits(nb_maint_p4_t)));
      result.scrub = 1'b1;
      result.kind  = NB_MAINT_NONE;
    end
    p4_result = result;
  endtask

  // P5: the engine learns whether a set/way pass acted
  task automatic report_p5();
    if (!p5.valid || p5.pass.op == NB_OP_MAINT_LINE) return;
    if (p5.pass.kind inside {NB_MAINT_FLUSH_LLC, NB_MAINT_RECLAIM}) begin
      int slot = p5.slot;
      llc_walk.flight[slot] = 1'b0;
      llc_walk.last_report  = now;
      if (pipe_maint_p5.busy) begin
        llc_walk.deferred[slot] = 1'b1;
        llc_walk.defer_at[slot] = now;
        llc_walk.deferred_count++;
        if (p5.revisit) count_llc_requeues++;
        else count_llc_deferrals++;
        if (llc_walk.deferred_count > NB_MAINT_DEFER)
          error($sformatf(
                "LLC walk: %0d deferred ways, more than the queue holds", llc_walk.deferred_count));
      end else begin
        llc_walk.effective[slot]++;
        // Once the sweep is over, the walk only comes back to its queue, so
        // the way held longest must act soon after it is freed
        if (slot == long_slot && now > long_end && llc_walk.sweep_end >= 0) begin
          int from = (llc_walk.sweep_end > long_end) ? llc_walk.sweep_end : long_end;
          if (now - from > long_delay_max) long_delay_max = now - from;
          if (now - from > 300)
            error($sformatf(
                  "way held %0d cycles acted on %0d cycles after it was freed",
                  long_end - llc_walk.start,
                  now - long_end
                  ));
          long_slot = -1;
        end
      end
    end else if (p5.pass.kind == NB_MAINT_SF_PROBE) begin
      int sf_set = p5.slot;
      bit busy = 1'b0;
      sf_walk.flight[sf_set] = 1'b0;
      for (int way = 0; way < SfWays; way++) begin
        if (pipe_maint_p5.sf_valid[way]) begin
          nb_line_addr_t line = pipe_maint_p5.sf_line[way];
          reported[line] = reported.exists(line) ? reported[line] + 1 : 1;
          if (pipe_maint_p5.sf_busy[way]) busy = 1'b1;
          else owed[line] = 1;
        end
      end
      if (busy) begin
        sf_walk.deferred[sf_set] = 1'b1;
        count_sf_deferrals++;
      end else begin
        sf_walk.effective[sf_set]++;
      end
    end else if (p5.pass.kind inside {NB_MAINT_CLEAN, NB_MAINT_CLEAN_INVAL}) begin
      setway_flight--;
      if (pipe_maint_p5.busy) count_setway_waits++;
      else setway_effective++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Busy ways and entries, trackers, write-pending table
  // ---------------------------------------------------------------------------

  // An owner that lets go of its way or entry leaves something behind in about
  // half of the cases. This runs ahead of P4, so a pass that acts in this
  // cycle sees it.
  task automatic expire_busy();
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        if (llc_busy_end[set][way] == now) begin
          if ($urandom_range(99) < 50) begin
            llc[set][way] = new_llc_line(set);
            if (llc_walk.active && llc_walk.acted[slot_of(set, way)]) llc_changed[set][way] = 1'b1;
          end
        end
      end
    end
    for (int sf_set = 0; sf_set < SfSets; sf_set++) begin
      for (int way = 0; way < SfWays; way++) begin
        if (sf_busy_end[sf_set][way] == now && sf[sf_set][way].valid) begin
          int pick = $urandom_range(2);
          if (pick == 0) sf[sf_set][way].valid = 1'b0;
          if (pick == 1) begin
            sf[sf_set][way] = new_sf_entry(sf_set);
            if (sf_walk.active && sf_walk.acted[sf_set]) sf_changed[sf_set] = 1'b1;
          end
        end
      end
    end
  endtask

  task automatic step_busy();
    if ($urandom_range(999) < busy_percent * 10) begin
      int set = $urandom_range(Sets - 1);
      int way = $urandom_range(Ways - 1);
      if (now >= llc_busy_end[set][way]) llc_busy_end[set][way] = now + duration();
    end
    if ($urandom_range(999) < sf_busy_percent * 10) begin
      int sf_set = $urandom_range(SfSets - 1);
      int way = $urandom_range(SfWays - 1);
      if (sf[sf_set][way].valid && now >= sf_busy_end[sf_set][way])
        sf_busy_end[sf_set][way] = now + duration();
    end
  endtask

  task automatic step_trackers();
    bit done_sent = 1'b0;
    mem_trk_wr_done_valid = 1'b0;
    mem_trk_wr_done_id    = '0;
    for (int id = 0; id < NB_TRACKERS; id++) begin
      if (trk_free_at[id] == now) free_tracker_now(id);
    end
    for (int entry = 0; entry < NB_WPT_ENTRIES; entry++) begin
      if (wpt_held[entry] && wpt_b_at[entry] == now) begin
        wpt_held[entry]  = 1'b0;
        wpt_freed[entry] = now;
      end
    end
    for (int id = 0; id < NB_TRACKERS; id++) begin
      if (trk_state[id] == TRK_LINKED && !line_busy(trk_line[id]) && $urandom_range(3) == 0) begin
        trk_write[id] = line_effect(trk_line[id], trk_inval[id]);
        trk_state[id] = TRK_LINE;
        trk_end[id]   = now + $urandom_range(100, 3);
      end
      if (trk_state[id] inside {TRK_TRAFFIC, TRK_LINE, TRK_VICTIM} && trk_free_at[id] < 0 &&
          now >= trk_end[id]) begin
        if (!trk_write[id]) begin
          free_tracker_now(id);
        end else if (trk_wpt[id] < 0) begin
          for (int entry = 0; entry < NB_WPT_ENTRIES; entry++) begin
            if (!wpt_held[entry] && wpt_freed[entry] < now) begin
              wpt_held[entry] = 1'b1;
              wpt_b_at[entry] = -1;
              trk_wpt[id]     = entry;
              break;
            end
          end
        end else if (!done_sent && ($urandom_range(1) != 0)) begin
          // The last W beat of its write
          done_sent             = 1'b1;
          mem_trk_wr_done_valid = 1'b1;
          mem_trk_wr_done_id    = nb_trk_t'(id);
          trk_free_at[id]       = now + 1;
        end
      end
    end
    if ($urandom_range(99) < traffic_percent) begin
      bit mshr = ($urandom_range(99) < 60);
      int id = mshr ? free_tracker(
          0, NB_MSHRS - 1, 1'b0, now - 1
      ) : free_tracker(
          NB_MSHRS, NB_TRACKERS - 1, 1'b0, now - 1
      );
      int busy_mshrs = 0;
      for (int k = 0; k < NB_MSHRS; k++) if (trk_state[k] == TRK_TRAFFIC) busy_mshrs++;
      if (id >= 0 && !(mshr && busy_mshrs >= 36))
        take_tracker(id, TRK_TRAFFIC, JOB_NONE, duration(), ($urandom_range(99) < 50));
    end
  endtask

  task automatic drive_vectors();
    for (int id = 0; id < NB_TRACKERS; id++) trk_maint_busy[id] = (trk_state[id] != TRK_FREE);
    for (int id = 0; id < NB_MSHRS; id++) trk_arb_mshr_free[id] = (trk_state[id] == TRK_FREE);
    for (int entry = 0; entry < NB_WPT_ENTRIES; entry++)
      mem_maint_wpt_valid[entry] = wpt_held[entry];
  endtask

  // ---------------------------------------------------------------------------
  // Register requests
  // ---------------------------------------------------------------------------

  task automatic drive_requests();
    reg_maint_cmd_valid     = 1'b0;
    reg_maint_reclaim_valid = 1'b0;
    reg_maint_reclaim_part  = '0;
    reg_maint_damage_clear  = 1'b0;
    reg_maint_cmd           = nb_maint_cmd_t'(random_bits() >> (1024 - $bits(nb_maint_cmd_t)));
    if (ask_cmd) begin
      ask_cmd             = 1'b0;
      reg_maint_cmd_valid = 1'b1;
      reg_maint_cmd       = ask_cmd_value;
      cmd                 = ask_cmd_value;
      cmd_pending         = 1'b1;
      cmd_accept          = now;
      cmd_work_done       = 1'b0;
      range_passed.delete();
      range_left       = 0;
      setway_effective = 0;
      setway_flight    = 0;
      case (cmd.op)
        NB_CMD_RANGE_CLEAN, NB_CMD_RANGE_CLEAN_INVAL: begin
          cmd_job    = JOB_RANGE;
          range_left = (cmd.last >= cmd.start) ? int'(cmd.last - cmd.start) + 1 : 0;
        end
        NB_CMD_SETWAY_CLEAN, NB_CMD_SETWAY_CLEAN_INVAL: cmd_job = JOB_SETWAY;
        default: begin
          cmd_job = JOB_FLUSH;
          owed.delete();
          reported.delete();
          passed.delete();
          clear_sf_walk();
        end
      endcase
      count_jobs[int'(cmd_job)]++;
      drain_clear(cmd_drain);
    end
    if (ask_reclaim) begin
      reclaim_req_t request;
      ask_reclaim             = 1'b0;
      reg_maint_reclaim_valid = 1'b1;
      reg_maint_reclaim_part  = ask_reclaim_parts;
      request.cycle           = now;
      request.parts           = ask_reclaim_parts;
      request.served          = 1'b0;
      reclaim_reqs.push_back(request);
      reclaim_last_request = now;
      count_jobs[int'(JOB_RECLAIM)]++;
    end
    if (ask_clear) begin
      ask_clear              = 1'b0;
      reg_maint_damage_clear = 1'b1;
      clear_requests++;
      clear_last_request = now;
      count_jobs[int'(JOB_CLEAR)]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the environment
  // ---------------------------------------------------------------------------

  function automatic stage_t empty_stage();
    stage_t stage;
    stage.valid   = 1'b0;
    stage.pass    = '0;
    stage.job     = JOB_NONE;
    stage.trk     = -1;
    stage.spare   = -1;
    stage.issued  = -1;
    stage.slot    = 0;
    stage.revisit = 1'b0;
    return stage;
  endfunction

  task automatic reset_model();
    long_slot = -1;
    issue_q   = empty_stage();
    p1        = empty_stage();
    p2        = empty_stage();
    p3        = empty_stage();
    p4        = empty_stage();
    p5        = empty_stage();
    p4_report = 1'b0;
    p4_result = '0;
    for (int id = 0; id < NB_TRACKERS; id++) begin
      trk_state[id]   = TRK_FREE;
      trk_freed[id]   = now;
      trk_free_at[id] = -1;
      trk_wpt[id]     = -1;
      trk_job[id]     = JOB_NONE;
    end
    for (int entry = 0; entry < NB_WPT_ENTRIES; entry++) begin
      wpt_held[entry]  = 1'b0;
      wpt_freed[entry] = now;
    end
    for (int set = 0; set < Sets; set++)
      for (int way = 0; way < Ways; way++) llc_busy_end[set][way] = 0;
    for (int sf_set = 0; sf_set < SfSets; sf_set++)
      for (int way = 0; way < SfWays; way++) sf_busy_end[sf_set][way] = 0;
    clear_llc_walk();
    clear_sf_walk();
    owed.delete();
    reported.delete();
    passed.delete();
    clear_active = 1'b0;
    clear_left   = 0;
    clear_walk_starts.delete();
    clear_requests = 0;
    clear_done_at  = -1;
    cmd_pending    = 1'b0;
    cmd_job        = JOB_NONE;
    reclaim_reqs.delete();
    reclaim_walk_parts = '0;
    reclaim_walk_start = -1;
    reclaim_done_at    = -1;
    running            = JOB_NONE;
    recount_start_seen = 1'b0;
    recount_start_due  = -1;
    drain_clear(cmd_drain);
    drain_clear(reclaim_drain);
    offered_last  = 1'b0;
    issued_last   = 1'b0;
    repeat_due    = 1'b0;
    last_issue    = -100;
    ask_cmd       = 1'b0;
    ask_reclaim   = 1'b0;
    ask_clear     = 1'b0;
    setway_flight = 0;
  endtask

  // Right after the edge: move the model on and drive the inputs of the cycle
  task automatic advance();
    now++;
    if (in_reset) begin
      reset_model();
      pipe_all_p1_valid       = 1'b0;
      pipe_all_p1_result      = '0;
      pipe_maint_valid_p5     = 1'b0;
      pipe_maint_p5           = '0;
      pipe_trk_alloc_valid_p4 = 1'b0;
      mem_trk_wr_done_valid   = 1'b0;
      reg_maint_cmd_valid     = 1'b0;
      reg_maint_reclaim_valid = 1'b0;
      reg_maint_damage_clear  = 1'b0;
      arb_maint_issue_p0      = 1'b0;
      drive_vectors();
      return;
    end
    step_trackers();

    // P5 report of the pass that was in P4
    p5                  = p4;
    pipe_maint_valid_p5 = p4_report;
    pipe_maint_p5       = p4_result;
    report_p5();

    // Shift and evaluate P4 and P1
    p4 = p3;
    p3 = p2;
    p2 = p1;
    expire_busy();
    evaluate_p4();
    p1 = issue_q;
    issue_q.valid = 1'b0;
    evaluate_p1();

    step_busy();
    drive_requests();
    drive_vectors();
    arb_maint_issue_p0  = 1'b0;
    arb_trk_alloc_id_p0 = nb_trk_t'($urandom_range(NB_TRACKERS - 1));
  endtask

  // The arbiter, once the engine's offer of the cycle has settled
  task automatic arbitrate();
    bit grant;
    int mshr = -1;
    int spare = -1;
    if (in_reset) return;
    if (maint_pipe_recount_start) begin
      if (recount_start_due >= 0) recount_start_due = -1;
      else if (llc_walk.active && !llc_walk.complete)
        error("recount start in the middle of an LLC walk");
      else recount_start_seen = 1'b1;
    end
    if (!maint_arb_valid) begin
      if (offered_last && !issued_last && !in_reset) begin
        if (is_revisit(offered_pass)) count_revisits_withdrawn++;
        else error("pass withdrawn before it issued");
      end
      offered_last = 1'b0;
      issued_last  = 1'b0;
      return;
    end
    if (!pipe_all_init_done) error("pass offered before the initialization walk ended");
    // An early revisit may give way before it issues, and stays queued
    if (offered_last && !issued_last && maint_arb_pass != offered_pass && is_revisit(offered_pass))
      count_revisits_withdrawn++;
    else if (offered_last && !issued_last && maint_arb_pass != offered_pass)
      error({
            role_of(offered_pass),
            " changed while it waited to issue: ",
            pass_text(offered_pass),
            ", then ",
            role_of(maint_arb_pass),
            " ",
            pass_text(maint_arb_pass)
            });
    if (issued_last) error("pass offered in the cycle after an issue, before its P1 outcome");
    grant = ($urandom_range(99) < grant_percent);
    if (maint_arb_pass.op == NB_OP_MAINT_LINE) begin
      mshr = free_tracker(0, NB_MSHRS - 1, 1'b0, now);
      if (mshr < 0) grant = 1'b0;
    end
    if (maint_arb_pass.spare) begin
      spare = free_tracker(NB_MSHRS, NB_TRACKERS - 1, 1'b1, now);
      if (spare < 0 || $urandom_range(99) >= spare_percent) grant = 1'b0;
    end
    offered_last = 1'b1;
    offered_pass = maint_arb_pass;
    issued_last  = grant;
    if (grant) begin
      issue_pass(mshr, spare);
      arb_maint_issue_p0 = 1'b1;
      if (mshr >= 0) arb_trk_alloc_id_p0 = nb_trk_t'(mshr);
    end
  endtask

  // Checks of one issued pass and its place in its job
  task automatic issue_pass(int mshr, int spare);
    stage_t stage;
    job_e   job;
    stage        = empty_stage();
    stage.valid  = 1'b1;
    stage.pass   = maint_arb_pass;
    stage.issued = now;
    stage.trk    = mshr;
    stage.spare  = spare;
    job          = job_of(maint_arb_pass);
    stage.job    = job;
    last_issue   = now;

    if (repeat_due) begin
      repeat_due = 1'b0;
      count_repeats++;
      if (maint_arb_pass != repeat_pass && is_revisit(repeat_pass)) count_revisits_withdrawn++;
      else if (maint_arb_pass != repeat_pass)
        error({
              "a squashed ",
              role_of(repeat_pass),
              " was not repeated first: ",
              pass_text(repeat_pass),
              ", then ",
              pass_text(maint_arb_pass)
              });
    end

    if (job == JOB_NONE)
      error($sformatf("pass of no job: op %0d kind %0d", maint_arb_pass.op, maint_arb_pass.kind));
    if (job == JOB_FLUSH && !(cmd_pending && cmd_job == JOB_FLUSH))
      error("flush pass with no flush");
    if (job == JOB_SETWAY && !(cmd_pending && cmd_job == JOB_SETWAY))
      error("set/way pass with no set/way command");
    if (job == JOB_CLEAR && !clear_waiting()) error("damage clear pass with no clear asked for");
    if (job == JOB_RECLAIM && !llc_walk.active && reclaim_reqs.size() == 0)
      error("reclaim pass with no reclaim asked for");
    if (running != JOB_NONE && job != running)
      error($sformatf("pass of job %s while job %s runs", job.name(), running.name()));
    running = job;

    if (spare >= 0) take_tracker(spare, TRK_SPARE, job, 1_000_000, 1'b0);
    if (maint_arb_pass.op == NB_OP_MAINT_LINE) begin
      if (!(job inside {JOB_RANGE, JOB_FLUSH})) error("line pass outside a range or a flush");
      if (mshr >= 0) begin
        take_tracker(mshr, TRK_LINE, job, 1_000_000, 1'b0);
        if (maint_mshrs() > int'(reg_maint_mshr_cap))
          error($sformatf("%0d maintenance MSHRs, cap %0d", maint_mshrs(), reg_maint_mshr_cap));
        if (maint_mshrs() > cap_max_seen) cap_max_seen = maint_mshrs();
      end
      if (job == JOB_RANGE && maint_arb_pass.inval != (cmd.op == NB_CMD_RANGE_CLEAN_INVAL))
        error("range line pass with the wrong inval");
      if (job == JOB_FLUSH && !maint_arb_pass.inval) error("flush line pass that only cleans");
    end else begin
      count_walk_passes++;
      case (maint_arb_pass.kind)
        NB_MAINT_FLUSH_LLC, NB_MAINT_RECLAIM: begin
          if (maint_arb_pass.op != NB_OP_MAINT_SETWAY) error("LLC walk pass is not a set/way pass");
          if (maint_arb_pass.line >= nb_line_addr_t'(Sets))
            error($sformatf("LLC walk pass line 0x%0h is not an LLC set", maint_arb_pass.line));
          stage.slot = slot_of(set_of(maint_arb_pass.line), int'(maint_arb_pass.way));
          if (!llc_walk.active || (llc_walk.complete && stage.slot == 0)) start_llc_walk(job);
          else if (llc_walk.complete)
            error($sformatf("LLC walk pass on slot %0d after the walk ended", stage.slot));
          else if (llc_walk.job != job) error("LLC walk pass of another kind in a running walk");
          if (llc_walk.start == now && stage.slot != 0)
            error($sformatf("LLC walk starts at slot %0d", stage.slot));
          if (job == JOB_RECLAIM && maint_pipe_reclaim_part != reclaim_walk_parts)
            error("reclaim partitions changed during the walk");
        end
        NB_MAINT_SF_PROBE, NB_MAINT_DAMAGE_CLEAR: begin
          if (maint_arb_pass.line >= nb_line_addr_t'(SfSets))
            error($sformatf("SF walk pass line 0x%0h is not an SF set", maint_arb_pass.line));
          stage.slot = sf_set_of(maint_arb_pass.line);
          if (job == JOB_FLUSH && !sf_walk.active) begin
            sf_walk.active = 1'b1;
            for (int sf_set = 0; sf_set < SfSets; sf_set++) sf_changed[sf_set] = 1'b0;
            if (!llc_walk.complete) error("SF walk started before the LLC walk of the flush ended");
            if (stage.slot != 0) error($sformatf("SF walk starts at SF set %0d", stage.slot));
          end
          if (job == JOB_FLUSH && sf_walk.complete) error("SF probe after the SF walk ended");
          if (job == JOB_CLEAR && !clear_active) begin
            if (stage.slot != 0) error($sformatf("damage clear starts at SF set %0d", stage.slot));
            clear_active     = 1'b1;
            clear_left       = SfSets;
            clear_last_first = -1;
            foreach (clear_seen[k]) clear_seen[k] = 1'b0;
            clear_walk_starts.push_back(now);
          end
        end
        NB_MAINT_CLEAN, NB_MAINT_CLEAN_INVAL: begin
          if (maint_arb_pass.line != nb_line_addr_t'(cmd.set) || maint_arb_pass.way != cmd.way)
            error("set/way pass on another set or way than the command's");
          if ((maint_arb_pass.kind == NB_MAINT_CLEAN_INVAL) != (cmd.op == NB_CMD_SETWAY_CLEAN_INVAL))
            error("set/way pass of the wrong kind");
          if (setway_effective != 0) error("set/way pass after the command's way was done");
          stage.slot = 0;
        end
        default: error($sformatf("pass of unknown kind %0d", maint_arb_pass.kind));
      endcase
    end
    issue_q = stage;
  endtask

  function automatic void clear_llc_walk();
    llc_walk.active         = 1'b0;
    llc_walk.complete       = 1'b0;
    llc_walk.job            = JOB_NONE;
    llc_walk.start          = -1;
    llc_walk.last_first     = -1;
    llc_walk.last_report    = -1;
    llc_walk.sweep_end      = -1;
    llc_walk.committed      = 1'b0;
    llc_walk.deferred_count = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      llc_walk.effective[slot]  = 0;
      llc_walk.seen[slot]       = 1'b0;
      llc_walk.deferred[slot]   = 1'b0;
      llc_walk.flight[slot]     = 1'b0;
      llc_walk.defer_at[slot]   = -1;
      llc_walk.acted[slot]      = 1'b0;
      llc_walk.undefer_at[slot] = -100;
    end
  endfunction

  function automatic void clear_sf_walk();
    sf_walk.active     = 1'b0;
    sf_walk.complete   = 1'b0;
    sf_walk.last_first = -1;
    for (int sf_set = 0; sf_set < SfSets; sf_set++) begin
      sf_walk.effective[sf_set] = 0;
      sf_walk.seen[sf_set]      = 1'b0;
      sf_walk.deferred[sf_set]  = 1'b0;
      sf_walk.flight[sf_set]    = 1'b0;
      sf_walk.acted[sf_set]     = 1'b0;
    end
  endfunction

  function automatic void start_llc_walk(job_e job);
    if (llc_walk.active && !llc_walk.committed) error("new LLC walk before the last one committed");
    clear_llc_walk();
    for (int set = 0; set < Sets; set++)
    for (int way = 0; way < Ways; way++) llc_changed[set][way] = 1'b0;
    llc_walk.active     = 1'b1;
    llc_walk.job        = job;
    llc_walk.start      = now;
    llc_walk.last_first = -1;
    if (recount_start_seen) recount_start_seen = 1'b0;
    else recount_start_due = now + 3;
    if (job == JOB_RECLAIM) begin
      reclaim_walk_parts = maint_pipe_reclaim_part;
      reclaim_walk_start = now;
      foreach (reclaim_reqs[k]) begin
        if (!reclaim_reqs[k].served) begin
          bit covered = (reclaim_reqs[k].parts & ~maint_pipe_reclaim_part) == '0;
          if (covered && reclaim_reqs[k].cycle < now) reclaim_reqs[k].served = 1'b1;
          else if (reclaim_reqs[k].cycle < now - 1)
            error($sformatf(
                  "reclaim walk of partitions %h leaves out the request of cycle %0d (%h)",
                  maint_pipe_reclaim_part,
                  reclaim_reqs[k].cycle,
                  reclaim_reqs[k].parts
                  ));
        end
      end
      drain_clear(reclaim_drain);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the outputs in every cycle
  // ---------------------------------------------------------------------------

  int busy_low_from_cmd;
  int busy_low_from_flush;
  int busy_low_from_reclaim;
  int last_done_cycle[3];

  function automatic bit llc_walk_finished();
    if (!llc_walk.active) return 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (llc_walk.effective[slot] != 1 || llc_walk.deferred[slot] || llc_walk.flight[slot])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit sf_walk_finished();
    if (!sf_walk.active) return 1'b0;
    for (int sf_set = 0; sf_set < SfSets; sf_set++) begin
      if (sf_walk.effective[sf_set] != 1 || sf_walk.deferred[sf_set] || sf_walk.flight[sf_set])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_llc_walk_counts(string what);
    for (int slot = 0; slot < Slots; slot++) begin
      if (llc_walk.effective[slot] != 1 || llc_walk.deferred[slot])
        error($sformatf(
              "%s: slot %0d (set %0d way %0d) acted on %0d times, deferred %b",
              what,
              slot,
              slot % Sets,
              slot / Sets,
              llc_walk.effective[slot],
              llc_walk.deferred[slot]
              ));
    end
  endfunction

  // The job's work is done: every pass it needs has left P1
  function automatic bit job_work_done(job_e job);
    case (job)
      JOB_RANGE: return range_left == 0;
      JOB_SETWAY: return setway_effective != 0;
      JOB_FLUSH: return llc_walk.complete && sf_walk.complete && owed.size() == 0;
      JOB_RECLAIM: return llc_walk.complete;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void drain_clear(ref drain_t drain);
    drain.on    = 1'b0;
    drain.ready = -1;
  endfunction

  function automatic void drain_step(ref drain_t drain, input job_e job);
    if (!drain.on && job_work_done(job) && !job_in_pipe(job) && job_trackers_free(job)) begin
      drain.on       = 1'b1;
      drain.ready    = now;
      drain.ready2   = -1;
      drain.trk_left = 0;
      for (int id = 0; id < NB_TRACKERS; id++) begin
        drain.trk[id] = trk_maint_busy[id];
        if (drain.trk[id]) drain.trk_left++;
      end
    end else if (drain.on) begin
      for (int id = 0; id < NB_TRACKERS; id++) begin
        if (drain.trk[id] && !trk_maint_busy[id]) begin
          drain.trk[id] = 1'b0;
          drain.trk_left--;
        end
      end
    end
    if (drain.on && drain.ready2 < 0 && drain.trk_left == 0) begin
      drain.ready2   = now;
      drain.wpt_left = 0;
      for (int entry = 0; entry < NB_WPT_ENTRIES; entry++) begin
        drain.wpt[entry] = mem_maint_wpt_valid[entry];
        if (drain.wpt[entry]) drain.wpt_left++;
      end
    end else if (drain.on && drain.ready2 >= 0) begin
      for (int entry = 0; entry < NB_WPT_ENTRIES; entry++) begin
        if (drain.wpt[entry] && !mem_maint_wpt_valid[entry]) begin
          drain.wpt[entry] = 1'b0;
          drain.wpt_left--;
        end
      end
    end
  endfunction

  function automatic void check_drain(ref drain_t drain, input string what);
    if (!drain.on) begin
      error($sformatf("%s done before its own passes and trackers were finished", what));
      return;
    end
    if (drain.trk_left != 0)
      error($sformatf(
            "%s done with %0d trackers busy at the drain start not yet seen free",
            what,
            drain.trk_left
            ));
    else if (drain.wpt_left != 0)
      error($sformatf(
            "%s done with %0d write-pending entries of the drain still valid", what, drain.wpt_left
            ));
    if (drain.ready2 > drain.ready) begin
      count_drain_trk_waits++;
      if (drain.ready2 - drain.ready > drain_trk_wait_max)
        drain_trk_wait_max = drain.ready2 - drain.ready;
    end
    if (drain.ready2 >= 0 && now - drain.ready2 > 3) begin
      count_drain_wpt_waits++;
      if (now - drain.ready2 > drain_wpt_wait_max) drain_wpt_wait_max = now - drain.ready2;
    end
  endfunction

  function automatic void check_flush_state();
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        if (llc[set][way].valid && !llc_changed[set][way])
          error($sformatf("flush done with set %0d way %0d still valid", set, way));
      end
    end
    for (int sf_set = 0; sf_set < SfSets; sf_set++) begin
      for (int way = 0; way < SfWays; way++) begin
        if (sf[sf_set][way].valid && !sf_changed[sf_set])
          error($sformatf(
                "flush done with SF set %0d way %0d (line 0x%0h) still valid",
                sf_set,
                way,
                sf[sf_set][way].line
                ));
      end
      if (sf_mark[sf_set]) error($sformatf("flush done with SF set %0d still marked", sf_set));
    end
    for (int set = 0; set < Sets; set++)
    if (llc_mark[set]) error($sformatf("flush done with LLC set %0d still marked", set));
  endfunction

  function automatic void check_reclaim_state();
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        if (llc[set][way].valid && reclaim_walk_parts[llc[set][way].part] && !llc_changed[set][way])
          error($sformatf(
                "reclaim done with a line of partition %0d in set %0d way %0d",
                llc[set][way].part,
                set,
                way
                ));
      end
    end
  endfunction

  // The queue the pipe sees must hold the deferred ways, give or take one cycle
  task automatic check_defer_list();
    bit listed[Slots];
    foreach (listed[k]) listed[k] = 1'b0;
    for (int k = 0; k < NB_MAINT_DEFER; k++) begin
      if (maint_pipe_defer[k].valid) begin
        int slot = slot_of(int'(maint_pipe_defer[k].set) % Sets, int'(maint_pipe_defer[k].way));
        if (int'(maint_pipe_defer[k].set) >= Sets) error("deferred entry past the last set");
        if (listed[slot]) error($sformatf("slot %0d listed twice in the deferred ways", slot));
        listed[slot] = 1'b1;
        if (!llc_walk.active || llc_walk.complete) begin
          if (!(llc_walk.active && llc_walk.undefer_at[slot] >= now - 1))
            error($sformatf("slot %0d listed as deferred with no LLC walk running", slot));
        end else if (!llc_walk.deferred[slot]) begin
          if (llc_walk.undefer_at[slot] >= now - 1) begin
            if (now - llc_walk.undefer_at[slot] + 1 > defer_drop_lag_max)
              defer_drop_lag_max = now - llc_walk.undefer_at[slot] + 1;
          end else begin
            error($sformatf(
                  "slot %0d (set %0d way %0d) listed as deferred but not deferred",
                  slot,
                  slot % Sets,
                  slot / Sets
                  ));
          end
        end
      end
    end
    if (llc_walk.active) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (llc_walk.deferred[slot] && !listed[slot]) begin
          if (now - llc_walk.defer_at[slot] >= 2)
            error($sformatf(
                  "deferred slot %0d (set %0d way %0d) missing from the list %0d cycles after its report",
                  slot,
                  slot % Sets,
                  slot / Sets,
                  now - llc_walk.defer_at[slot]
                  ));
          else if (now - llc_walk.defer_at[slot] + 1 > defer_add_lag_max)
            defer_add_lag_max = now - llc_walk.defer_at[slot] + 1;
        end
      end
    end
  endtask

  task automatic observe();
    if (in_reset) begin
      if (maint_arb_valid || maint_reg_cmd_busy || maint_reg_flush_busy || maint_reg_reclaim_busy ||
          maint_reg_damage_busy || maint_reg_cmd_done || maint_reg_flush_done ||
          maint_reg_reclaim_done || maint_pipe_recount_start || maint_pipe_recount_commit ||
          maint_pipe_flush_active)
        error("an output of the engine is active in reset");
      return;
    end
    reclaim_part_seen = maint_pipe_reclaim_part;

    // Walk completions seen from the model
    if (llc_walk.active && !llc_walk.complete && llc_walk_finished()) llc_walk.complete = 1'b1;
    if (sf_walk.active && !sf_walk.complete && sf_walk_finished()) sf_walk.complete = 1'b1;
    if (llc_walk.complete && llc_walk.job == JOB_RECLAIM && running == JOB_RECLAIM && !job_in_pipe(
            JOB_RECLAIM
        ))
      running = JOB_NONE;

    // Recount
    if (recount_start_due >= 0 && now > recount_start_due) begin
      error("LLC walk started with no recount start");
      recount_start_due = -1;
    end
    if (maint_pipe_recount_commit) begin
      if (!llc_walk.active || !llc_walk.complete)
        error("recount commit before the LLC walk visited every slot");
      else if (llc_walk.committed) error("second recount commit of one LLC walk");
      else if (now < llc_walk.last_report) error("recount commit before the walk's last report");
      llc_walk.committed = 1'b1;
    end
    check_defer_list();

    // Status of commands
    if (cmd_pending && cmd_job != JOB_FLUSH && now > cmd_accept && !maint_reg_cmd_busy)
      error("MAINT_BUSY low while a command runs");
    if (cmd_pending && cmd_job == JOB_FLUSH && now > cmd_accept) begin
      if (!maint_reg_flush_busy) error("FLUSH_BUSY low while a flush runs");
      if (!maint_pipe_flush_active) error("flush rule off while a flush runs");
    end
    if (!(cmd_pending && cmd_job != JOB_FLUSH) && now > busy_low_from_cmd && maint_reg_cmd_busy)
      error("MAINT_BUSY high with no range or set/way command");
    if (!(cmd_pending && cmd_job == JOB_FLUSH) && now > busy_low_from_flush &&
        (maint_reg_flush_busy || maint_pipe_flush_active))
      error("FLUSH_BUSY or the flush rule high with no flush");
    if (reclaim_waiting_before(now) && !maint_reg_reclaim_busy)
      error("RECLAIM_BUSY low with a reclaim asked for");
    if (!reclaim_waiting() && reclaim_walk_start <= reclaim_done_at && now > busy_low_from_reclaim &&
        maint_reg_reclaim_busy)
      error("RECLAIM_BUSY high with no reclaim asked for");
    if (clear_waiting() && now > clear_last_request && !maint_reg_damage_busy)
      error("CLEAR_BUSY low while a damaged-mark clear is asked for");
    if (!clear_waiting() && now > clear_done_at + 8 && maint_reg_damage_busy)
      error("CLEAR_BUSY high long after the clear walk ended");

    // Done pulses
    if (maint_reg_cmd_done) begin
      if (now == last_done_cycle[0] + 1) error("command done pulse longer than a cycle");
      last_done_cycle[0] = now;
      if (!cmd_pending || cmd_job == JOB_FLUSH)
        error("command done with no range or set/way command");
      else begin
        if (!job_work_done(cmd_job)) error($sformatf("%s done before its work", cmd_job.name()));
        check_drain(cmd_drain, cmd_job.name());
        if (cmd_job == JOB_SETWAY && setway_effective != 1)
          error($sformatf("set/way command acted %0d times", setway_effective));
        cmd_pending       = 1'b0;
        cmd_done_at       = now;
        busy_low_from_cmd = now;
        if (running == cmd_job) running = JOB_NONE;
      end
    end
    if (maint_reg_flush_done) begin
      if (now == last_done_cycle[1] + 1) error("flush done pulse longer than a cycle");
      last_done_cycle[1] = now;
      if (!cmd_pending || cmd_job != JOB_FLUSH) error("flush done with no flush");
      else begin
        if (!llc_walk.complete || llc_walk.job != JOB_FLUSH)
          error("flush done before its LLC walk");
        else if (!llc_walk.committed) error("flush done before its recount commit");
        check_llc_walk_counts("flush");
        if (!sf_walk.complete) error("flush done before its SF walk");
        if (owed.size() != 0)
          error($sformatf("flush done with %0d SF lines never passed", owed.size()));
        check_drain(cmd_drain, "flush");
        check_flush_state();
        cmd_pending         = 1'b0;
        flush_done_at       = now;
        busy_low_from_flush = now;
        if (running == JOB_FLUSH) running = JOB_NONE;
      end
    end
    if (maint_reg_reclaim_done) begin
      if (now == last_done_cycle[2] + 1) error("reclaim done pulse longer than a cycle");
      last_done_cycle[2] = now;
      if (!llc_walk.complete || llc_walk.job != JOB_RECLAIM)
        error("reclaim done without a reclaim walk");
      else begin
        if (!llc_walk.committed) error("reclaim done before its recount commit");
        check_llc_walk_counts("reclaim");
        check_reclaim_state();
      end
      foreach (reclaim_reqs[k]) begin
        if (!reclaim_reqs[k].served && reclaim_reqs[k].cycle < now)
          error($sformatf("reclaim done while the request of cycle %0d waits", reclaim_reqs[k].cycle
                ));
      end
      check_drain(reclaim_drain, "reclaim");
      reclaim_walks_done++;
      reclaim_done_at = now;
      busy_low_from_reclaim = now;
      while (reclaim_reqs.size() != 0 && reclaim_reqs[0].served) void'(reclaim_reqs.pop_front());
      if (running == JOB_RECLAIM) running = JOB_NONE;
    end

    // Drain records
    if (cmd_pending) drain_step(cmd_drain, cmd_job);
    if (llc_walk.active && llc_walk.job == JOB_RECLAIM) drain_step(reclaim_drain, JOB_RECLAIM);

    // Watchdog
    if (cmd_pending && now - cmd_accept > JobLimit) begin
      error($sformatf("%s accepted at cycle %0d is not done", cmd_job.name(), cmd_accept));
      cmd_pending = 1'b0;
    end
  endtask

  function automatic bit reclaim_waiting_before(int cycle);
    foreach (reclaim_reqs[k])
    if (!reclaim_reqs[k].served && reclaim_reqs[k].cycle < cycle) return 1'b1;
    return llc_walk.active && llc_walk.job == JOB_RECLAIM && !llc_walk.committed;
  endfunction

  function automatic bit reclaim_waiting();
    foreach (reclaim_reqs[k]) if (!reclaim_reqs[k].served) return 1'b1;
    return llc_walk.active && llc_walk.job == JOB_RECLAIM && !llc_walk.committed;
  endfunction

  function automatic bit clear_waiting();
    return clear_active || (clear_requests != 0 && (clear_walk_starts.size() == 0 ||
                                                    clear_walk_starts[$] <= clear_last_request));
  endfunction

  // ---------------------------------------------------------------------------
  // Clock loop
  // ---------------------------------------------------------------------------

  initial begin
    forever begin
      @(posedge clk);
      #0.2;
      advance();
      #0.3;
      arbitrate();
      #0.3;
      observe();
    end
  end

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_idle(string what);
    int start = now;
    while (cmd_pending || reclaim_waiting() || clear_waiting() || maint_reg_cmd_busy ||
           maint_reg_flush_busy || maint_reg_reclaim_busy || maint_reg_damage_busy ||
           running != JOB_NONE) begin
      @(posedge clk);
      if (now - start > JobLimit) begin
        error($sformatf(
              "%s: engine not idle after %0d cycles (cmd %b, reclaim busy %b, clear busy %b)",
              what,
              JobLimit,
              cmd_pending,
              maint_reg_reclaim_busy,
              maint_reg_damage_busy
              ));
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
    wait_cycles(4);
  endtask

  task automatic wait_cmd_free();
    while (maint_reg_cmd_busy || maint_reg_flush_busy || cmd_pending || ask_cmd) @(posedge clk);
  endtask

  task automatic send_cmd(nb_maint_cmd_e op, nb_line_addr_t start, nb_line_addr_t last, int set,
                          int way);
    nb_maint_cmd_t value;
    wait_cmd_free();
    value         = '0;
    value.op      = op;
    value.start   = start;
    value.last    = last;
    value.set     = nb_llc_set_t'(set);
    value.way     = nb_llc_way_t'(way);
    ask_cmd_value = value;
    ask_cmd       = 1'b1;
    @(posedge clk);
    #0.5;
  endtask

  task automatic send_reclaim(nb_part_mask_t parts);
    ask_reclaim_parts = parts;
    ask_reclaim       = 1'b1;
    @(posedge clk);
    #0.5;
  endtask

  task automatic send_clear();
    ask_clear = 1'b1;
    @(posedge clk);
    #0.5;
  endtask

  task automatic do_reset(int cycles);
    @(posedge clk);
    #0.1;
    rst_n    = 1'b0;
    in_reset = 1'b1;
    pipe_all_init_done = 1'b0;
    wait_cycles(cycles);
    #0.1;
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic end_init(int cycles);
    wait_cycles(cycles);
    #0.1;
    pipe_all_init_done = 1'b1;
  endtask

  task automatic set_knobs(int grant, int squash, int busy, int sf_busy, int traffic);
    grant_percent = grant;
    squash_percent = squash;
    busy_percent = busy;
    sf_busy_percent = sf_busy;
    traffic_percent = traffic;
    spare_percent = 90;
    reg_maint_mshr_cap = 6'($urandom_range(99) < 30 ? $urandom_range(2, 1) : $urandom_range(32, 3));
  endtask

  // Busy ways and SF entries at random, and one way held much longer
  task automatic make_busy(int ways, int entries, int long_cycles);
    for (int k = 0; k < ways; k++) begin
      int set = $urandom_range(Sets - 1);
      int way = $urandom_range(Ways - 1);
      llc_busy_end[set][way] = now + duration();
    end
    for (int k = 0; k < entries; k++) begin
      int sf_set = $urandom_range(SfSets - 1);
      int way = $urandom_range(SfWays - 1);
      if (!sf[sf_set][way].valid) sf[sf_set][way] = new_sf_entry(sf_set);
      sf_busy_end[sf_set][way] = now + duration();
    end
    if (long_cycles > 0) begin
      int set = $urandom_range(Sets - 1);
      llc[set][0] = new_llc_line(set);
      llc_busy_end[set][0] = now + long_cycles;
      long_slot = slot_of(set, 0);
      long_end = now + long_cycles;
      count_long_busy++;
    end
  endtask

  task automatic run_flush(int busy_ways, int busy_entries, int long_cycles);
    fill_arrays(70, 30);
    make_busy(busy_ways, busy_entries, long_cycles);
    send_cmd(NB_CMD_FULL_FLUSH, '0, '0, 0, 0);
  endtask

  task automatic run_reclaim(int busy_ways);
    nb_part_mask_t parts;
    fill_arrays(80, 10);
    make_busy(busy_ways, 0, 0);
    parts = nb_part_mask_t'($urandom_range(15, 1));
    send_reclaim(parts);
  endtask

  // Lines of a range, some of them in the arrays
  task automatic run_range(bit inval, nb_line_addr_t start, int lines);
    for (int k = 0; k < lines && k < 200; k++) begin
      nb_line_addr_t line = start + nb_line_addr_t'(k);
      if ($urandom_range(99) < 30) begin
        int set = int'(line) % Sets;
        int way = $urandom_range(Ways - 1);
        llc[set][way] = '{valid: 1'b1, dirty: ($urandom_range(1) == 1), part: '0, line: line};
        if ($urandom_range(99) < 20) llc_busy_end[set][way] = now + duration();
      end
      if ($urandom_range(99) < 20) begin
        int sf_set = int'(line) % SfSets;
        int way = $urandom_range(SfWays - 1);
        sf[sf_set][way] = '{valid: 1'b1, line: line};
        if ($urandom_range(99) < 20) sf_busy_end[sf_set][way] = now + duration();
      end
    end
    send_cmd(inval ? NB_CMD_RANGE_CLEAN_INVAL : NB_CMD_RANGE_CLEAN, start,
             start + nb_line_addr_t'(lines) - 1, 0, 0);
  endtask

  task automatic run_setway(bit inval, bit busy);
    int set = $urandom_range(Sets - 1);
    int way = $urandom_range(Ways - 1);
    llc[set][way] = new_llc_line(set);
    llc[set][way].dirty = 1'b1;
    if (busy) llc_busy_end[set][way] = now + $urandom_range(800, 200);
    send_cmd(inval ? NB_CMD_SETWAY_CLEAN_INVAL : NB_CMD_SETWAY_CLEAN, '0, '0, set, way);
  endtask

  // Reset while a walk of the given kind is part way through
  task automatic reset_in_walk(job_e job);
    int start = now;
    case (job)
      JOB_FLUSH: run_flush(20, 10, 0);
      JOB_RECLAIM: run_reclaim(20);
      default: send_clear();
    endcase
    // Wait until the walk is under way, at a random depth
    begin
      int depth = $urandom_range(Slots - 20, 10);
      bit in_sf = 1'($urandom_range(1));
      while (!(job == JOB_FLUSH && in_sf && sf_walk.active && sf_walk.last_first >= 3) &&
             !(job == JOB_FLUSH && !in_sf && llc_walk.active && llc_walk.last_first >= depth) &&
             !(job == JOB_RECLAIM && llc_walk.active && llc_walk.last_first >= depth) &&
             !(job == JOB_CLEAR && clear_active && clear_left < SfSets - 5) &&
             now - start < JobLimit)
      @(posedge clk);
    end
    count_mid_resets++;
    $display("cycle %0d: reset in the middle of a %s walk", now, job.name());
    do_reset($urandom_range(6, 2));
    // A command in the first cycle after reset, while the rows are initialized
    fill_arrays(50, 20);
    ask_cmd_value = '{
        op: NB_CMD_RANGE_CLEAN_INVAL,
        start: 42'h100,
        last: 42'h10F,
        set: '0,
        way: '0
    };
    ask_cmd = 1'b1;
    end_init($urandom_range(40, 5));
    wait_idle("job after reset");
  endtask

  task automatic report_round(string what);
    $display(
        "cycle %6d: %-34s deferrals %0d, revisits %0d (early %0d), SF deferrals %0d, errors %0d",
        now, what, count_llc_deferrals, count_llc_revisits, count_early_revisits,
        count_sf_deferrals, errors);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_maint seed %0d", seed);
    errors                  = 0;
    count_revisits_withdrawn = 0;
    now                     = 0;
    in_reset                = 1'b1;
    rst_n                   = 1'b0;
    pipe_all_init_done      = 1'b0;
    reg_maint_cmd_valid     = 1'b0;
    reg_maint_cmd           = '0;
    reg_maint_reclaim_valid = 1'b0;
    reg_maint_reclaim_part  = '0;
    reg_maint_damage_clear  = 1'b0;
    arb_maint_issue_p0      = 1'b0;
    arb_trk_alloc_id_p0     = '0;
    pipe_all_p1_valid       = 1'b0;
    pipe_all_p1_result      = '0;
    pipe_maint_valid_p5     = 1'b0;
    pipe_maint_p5           = '0;
    pipe_trk_alloc_valid_p4 = 1'b0;
    pipe_trk_alloc_id_p4    = '0;
    pipe_trk_alloc_rec_p4   = '0;
    mem_trk_wr_done_valid   = 1'b0;
    mem_trk_wr_done_id      = '0;
    busy_low_from_cmd       = 0;
    busy_low_from_flush     = 0;
    busy_low_from_reclaim   = 0;
    clear_done_at           = -100;
    long_slot               = -1;
    long_end                = 0;
    long_delay_max          = 0;
    foreach (count_jobs[k]) count_jobs[k] = 0;
    last_done_cycle = '{-10, -10, -10};
    set_knobs(60, 10, 3, 2, 10);
    reset_model();
    fill_arrays(60, 30);
    wait_cycles(3);
    #0.1;
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // A command during the initialization walk starts after it
    run_range(1'b0, 42'h0_0040, 40);
    end_init($urandom_range(100, 20));
    wait_idle("range during the initialization walk");
    report_round("range in the initialization walk");

    // Flush with many busy ways and entries and one way held for thousands of cycles
    set_knobs(70, 10, 6, 6, 12);
    run_flush(40, 24, $urandom_range(4000, 2500));
    wait_idle("flush with a long busy way");
    report_round("flush, long busy way");

    // Reclaim with busy ways, and a second request in the middle of the walk
    set_knobs(50, 15, 8, 0, 12);
    run_reclaim(40);
    wait_cycles($urandom_range(600, 100));
    send_reclaim(nb_part_mask_t'($urandom_range(15, 1)));
    wait_idle("reclaim, two requests");
    report_round("reclaim, second request");

    // Set/way commands, one waiting for its way
    set_knobs(80, 10, 2, 0, 10);
    run_setway(1'b1, 1'b1);
    wait_idle("set/way clean-invalidate of a busy way");
    run_setway(1'b0, 1'b0);
    wait_idle("set/way clean");
    run_setway(1'b0, 1'b1);
    wait_idle("set/way clean of a busy way");
    report_round("set/way commands");

    // Ranges: clean-invalidate, empty, and one that ends at the last line address
    set_knobs(60, 10, 2, 2, 15);
    run_range(1'b1, 42'h0_1230, $urandom_range(120, 30));
    wait_idle("range clean-invalidate");
    send_cmd(NB_CMD_RANGE_CLEAN, 42'h0_0200, 42'h0_01FF, 0, 0);
    wait_idle("empty range");
    send_cmd(NB_CMD_RANGE_CLEAN, nb_line_addr_t'('1) - 5, nb_line_addr_t'('1), 0, 0);
    wait_idle("range to the last line");
    report_round("range commands");

    // Damaged-mark clear, with another clear and a reclaim asked for while it runs
    set_knobs(70, 10, 2, 0, 10);
    send_clear();
    wait_cycles($urandom_range(40, 5));
    send_clear();
    send_reclaim(nb_part_mask_t'($urandom_range(15, 1)));
    wait_idle("two clears and a reclaim");
    report_round("damage clears");

    // A flush with a reclaim and a clear asked for while it runs
    set_knobs(60, 10, 5, 5, 15);
    run_flush(30, 16, 0);
    wait_cycles($urandom_range(400, 50));
    send_reclaim(nb_part_mask_t'($urandom_range(15, 1)));
    send_clear();
    wait_idle("flush, then reclaim and clear");
    report_round("flush with reclaim and clear");

    // Resets in the middle of walks
    set_knobs(70, 10, 5, 5, 12);
    reset_in_walk(JOB_FLUSH);
    reset_in_walk(JOB_RECLAIM);
    reset_in_walk(JOB_CLEAR);
    report_round("resets in walks");

    // Random mix, with heavy deferral in some rounds
    for (int round = 0; round < RandomRounds; round++) begin
      int pick;
      pick = $urandom_range(5);
      set_knobs($urandom_range(100, 30), $urandom_range(25), $urandom_range(12), $urandom_range(10),
                $urandom_range(25));
      case (pick)
        0: run_flush($urandom_range(60), $urandom_range(30), $urandom_range(9) == 0 ? 2000 : 0);
        1: run_reclaim($urandom_range(80));
        2:
        run_range(1'($urandom_range(1)), nb_line_addr_t'($urandom_range(32'hF_FFFF)),
                  $urandom_range(100));
        3: run_setway(1'($urandom_range(1)), 1'($urandom_range(1)));
        4: send_clear();
        default: begin
          run_flush($urandom_range(40), $urandom_range(20), 0);
          wait_cycles($urandom_range(2000));
          send_reclaim(nb_part_mask_t'($urandom_range(15, 1)));
        end
      endcase
      wait_idle("random round");
      report_round($sformatf("random round %0d (%0d)", round, pick));
    end

    $display("LLC deferrals %0d, requeued %0d, revisits %0d (%0d before the sweep ended)",
             count_llc_deferrals, count_llc_requeues, count_llc_revisits, count_early_revisits);
    $display("SF deferrals %0d, revisits %0d, line passes %0d (%0d on busy entries)",
             count_sf_deferrals, count_sf_revisits, count_line_passes, count_busy_line_passes);
    $display("walk passes %0d, squashes %0d, linked %0d, set/way waits %0d, victims %0d",
             count_walk_passes, count_squashes, count_links, count_setway_waits, count_victims);
    $display(
        "drains that waited for trackers %0d (longest %0d), for write entries %0d (longest %0d)",
        count_drain_trk_waits, drain_trk_wait_max, count_drain_wpt_waits, drain_wpt_wait_max);
    $display("resets in walks %0d, long busy ways %0d (acted on at most %0d cycles after freed)",
             count_mid_resets, count_long_busy, long_delay_max);
    $display("issues right after a squash %0d, most maintenance MSHRs %0d", count_repeats,
             cap_max_seen);
    $display("jobs asked for: range %0d, set/way %0d, flush %0d, reclaim %0d, clear %0d",
             count_jobs[int'(JOB_RANGE)], count_jobs[int'(JOB_SETWAY)], count_jobs[int'(JOB_FLUSH)],
             count_jobs[int'(JOB_RECLAIM)], count_jobs[int'(JOB_CLEAR)]);
    $display("SF probes before the LLC walk ended %0d, deferred list lag add %0d drop %0d",
             count_sf_probe_early, defer_add_lag_max, defer_drop_lag_max);
    if (count_llc_deferrals == 0 || count_llc_revisits == 0 || count_early_revisits == 0 ||
        count_llc_requeues == 0 || count_sf_deferrals == 0 || count_sf_revisits == 0 ||
        count_squashes == 0 || count_setway_waits == 0 || count_drain_trk_waits == 0 ||
        count_drain_wpt_waits == 0 || count_mid_resets != 3 || count_links == 0 ||
        long_delay_max == 0)
      error("a case was never reached");
    $display("revisits that gave way before they issued or after a squash %0d",
             count_revisits_withdrawn);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
