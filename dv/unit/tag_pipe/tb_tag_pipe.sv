// Unit testbench of the tag pipeline: plays the arbiter and the trackers

module tb_tag_pipe;

  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;

  parameter int unsigned LLC_SETS = 256;

  localparam int SfSets = 2 * LLC_SETS;
  localparam int LlcRows = LLC_SETS / 4;
  localparam int SfRows = SfSets / 4;
  localparam int SetBits = $clog2(LLC_SETS);
  localparam int BankqMax = 8;
  localparam int EgressMax = 4;
  localparam int WbbFirst = 48;
  localparam int WbbKeep = 4;
  localparam int HotSets = 5;
  localparam int LinesPerSet = 64;
  localparam int Cores = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                  arb_pipe_valid_p0;
  nb_pipe_op_t           arb_pipe_op_p0;
  logic                  pipe_all_p1_valid;
  nb_p1_result_t         pipe_all_p1_result;
  logic                  pipe_all_init_done;
  logic                  pipe_arb_port_busy        [   NB_BANKS];
  logic                  pipe_arb_credit_valid_p4;
  nb_bank_t              pipe_arb_credit_bank_p4;
  logic                  pipe_arb_credit_egress_p4;
  logic            [1:0] pipe_arb_credit_bankq_p4;
  logic                  pipe_trk_cam_valid_p1;
  nb_line_addr_t         pipe_trk_cam_line_p1;
  nb_trk_t               pipe_trk_cam_id_p1;
  logic                  trk_pipe_cam_hit_p1;
  nb_trk_t               trk_pipe_cam_tail_p1;
  logic                  trk_pipe_cam_fwd_p1;
  nb_pipe_rec_t          trk_pipe_rec_p1;
  nb_trk_own_t           trk_pipe_own              [NB_TRACKERS];
  logic                  pipe_trk_upd_valid_p4;
  nb_trk_t               pipe_trk_upd_id_p4;
  nb_trk_plan_t          pipe_trk_upd_plan_p4;
  logic                  pipe_trk_alloc_valid_p4;
  nb_trk_t               pipe_trk_alloc_id_p4;
  nb_trk_rec_t           pipe_trk_alloc_rec_p4;
  nb_trk_plan_t          pipe_trk_alloc_plan_p4;
  logic                  pipe_trk_spare_free_p4;
  nb_trk_t               pipe_trk_spare_free_id_p4;
  nb_line_addr_t         pipe_io_line_p4;
  logic                  pipe_dat_req_valid_p4     [          2];
  nb_bank_req_t          pipe_dat_req_p4           [          2];
  logic                  pipe_reg_err_valid_p4;
  nb_err_evt_t           pipe_reg_err_p4;
  nb_tag_err_cnt_t       pipe_reg_err_cnt_p4;
  logic                  pipe_lrn_evt_valid_p5;
  nb_lrn_evt_t           pipe_lrn_evt_p5;

  // Partitions open and no maintenance, as after reset
  nb_way_mask_t          part_mask                 [   NB_PARTS];
  nb_part_count_t        part_limit                [   NB_PARTS];
  nb_part_count_t        part_occ                  [   NB_PARTS];
  logic                  pipe_maint_valid_p5;
  nb_maint_p4_t          pipe_maint_p5;

  for (genvar part = 0; part < NB_PARTS; part++) begin : g_part
    assign part_mask[part]  = '1;
    assign part_limit[part] = '1;
  end

  nb_tag_pipe #(
    .LLC_SETS(LLC_SETS)
  ) dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .arb_pipe_valid_p0        (arb_pipe_valid_p0),
    .arb_pipe_op_p0           (arb_pipe_op_p0),
    .pipe_all_p1_valid        (pipe_all_p1_valid),
    .pipe_all_p1_result       (pipe_all_p1_result),
    .pipe_all_init_done       (pipe_all_init_done),
    .pipe_arb_port_busy       (pipe_arb_port_busy),
    .pipe_arb_credit_valid_p4 (pipe_arb_credit_valid_p4),
    .pipe_arb_credit_bank_p4  (pipe_arb_credit_bank_p4),
    .pipe_arb_credit_egress_p4(pipe_arb_credit_egress_p4),
    .pipe_arb_credit_bankq_p4 (pipe_arb_credit_bankq_p4),
    .pipe_trk_cam_valid_p1    (pipe_trk_cam_valid_p1),
    .pipe_trk_cam_line_p1     (pipe_trk_cam_line_p1),
    .pipe_trk_cam_id_p1       (pipe_trk_cam_id_p1),
    .trk_pipe_cam_hit_p1      (trk_pipe_cam_hit_p1),
    .trk_pipe_cam_tail_p1     (trk_pipe_cam_tail_p1),
    .trk_pipe_cam_fwd_p1      (trk_pipe_cam_fwd_p1),
    .trk_pipe_stale_p1        (1'b0),
    .trk_pipe_rec_p1          (trk_pipe_rec_p1),
    .trk_pipe_own             (trk_pipe_own),
    .pipe_trk_upd_valid_p4    (pipe_trk_upd_valid_p4),
    .pipe_trk_upd_id_p4       (pipe_trk_upd_id_p4),
    .pipe_trk_upd_plan_p4     (pipe_trk_upd_plan_p4),
    .pipe_trk_alloc_valid_p4  (pipe_trk_alloc_valid_p4),
    .pipe_trk_alloc_id_p4     (pipe_trk_alloc_id_p4),
    .pipe_trk_alloc_rec_p4    (pipe_trk_alloc_rec_p4),
    .pipe_trk_alloc_plan_p4   (pipe_trk_alloc_plan_p4),
    .pipe_trk_spare_free_p4   (pipe_trk_spare_free_p4),
    .pipe_trk_spare_free_id_p4(pipe_trk_spare_free_id_p4),
    .pipe_io_line_p4          (pipe_io_line_p4),
    .pipe_dat_req_valid_p4    (pipe_dat_req_valid_p4),
    .pipe_dat_req_p4          (pipe_dat_req_p4),
    .pipe_reg_err_valid_p4    (pipe_reg_err_valid_p4),
    .pipe_reg_err_p4          (pipe_reg_err_p4),
    .pipe_reg_err_cnt_p4      (pipe_reg_err_cnt_p4),
    .pipe_lrn_evt_valid_p5    (pipe_lrn_evt_valid_p5),
    .pipe_lrn_evt_p5          (pipe_lrn_evt_p5),
    .reg_pipe_part_mask       (part_mask),
    .reg_pipe_part_limit      (part_limit),
    .pipe_reg_part_occ        (part_occ),
    .maint_pipe_flush_active  (1'b0),
    .maint_pipe_reclaim_part  ('0),
    .maint_pipe_recount_start (1'b0),
    .maint_pipe_recount_commit(1'b0),
    .maint_pipe_defer         ('0),
    .pipe_maint_valid_p5      (pipe_maint_valid_p5),
    .pipe_maint_p5            (pipe_maint_p5)
  );

  // ---------------------------------------------------------------------------
  // Failure, seed, cycle count
  // ---------------------------------------------------------------------------

  int unsigned seed = 1;

  // Loops over rows and ways take their bound from this variable, so the
  // simulator build keeps them as loops and stays short
  int          loop_bound_zero = 0;
  int          cycle = 0;
  int          max_cycles = 40000;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d, seed %0d)", reason, cycle, seed);
    $fatal(1, "tb_tag_pipe failed");
  endtask

  function automatic int rnd(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  // Coverage of the flows the random stream must reach
  int cov[string];
  string cov_need[] = '{
      "rs_hit_egress",
      "rs_miss",
      "ru_miss",
      "ru_hit_buf",
      "rs_owner",
      "ru_owner",
      "upgrade",
      "upgrade_snoop",
      "back_inval",
      "bi_llc_copy",
      "data_in_place",
      "data_alloc",
      "wb_hit",
      "wb_alloc_invalid",
      "wb_alloc_dirty_victim",
      "wb_alloc_clean_victim",
      "evict_stale",
      "evict_bad_class",
      "en_hit",
      "cleanup",
      "repass_sf",
      "repass_llc",
      "p1_squash",
      "p1_link",
      "p1_fwd",
      "tag_ce",
      "tag_ue",
      "sf_ce",
      "sf_ue",
      "poison",
      "reset",
      "first_cycle_issue",
      "read_amo_flags"
  };

  function automatic void hit(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Address fields, from the interface tables
  // ---------------------------------------------------------------------------

  function automatic int llc_set_of(nb_line_addr_t line);
    return int'(line[10:0]) % LLC_SETS;
  endfunction

  function automatic int sf_set_of(nb_line_addr_t line);
    return int'(line[11:0]) % SfSets;
  endfunction

  function automatic int bank_of(nb_line_addr_t line);
    return int'(line[1:0]);
  endfunction

  function automatic logic [33:0] ltag(nb_line_addr_t line);
    return line[41:8];
  endfunction

  function automatic logic [32:0] stag(nb_line_addr_t line);
    return line[41:9];
  endfunction

  function automatic bit is_sample(int set);
    bit [7:0] s;
    s = 8'(set);
    return (s[7:6] == s[1:0]) && (s[5:4] == s[1:0]) && (s[3:2] == s[1:0]);
  endfunction

  // The model keeps rows as unpacked arrays of entries, which simulate cheaply
  typedef nb_llc_entry_t llc_ways_t[16];
  typedef nb_sf_entry_t sf_ways_t[12];

  // ---------------------------------------------------------------------------
  // Entry code: odd-weight columns by weight and value, written out
  // ---------------------------------------------------------------------------

  logic [6:0] ecc_col[52];

  initial begin
    int n;
    n = 0;
    for (int hi = 2; hi < 7; hi++) begin
      for (int mid = 1; mid < hi; mid++) begin
        for (int lo = 0; lo < mid; lo++) begin
          ecc_col[n] = 7'((1 << hi) | (1 << mid) | (1 << lo));
          n++;
        end
      end
    end
    // Weight 5 is weight 2 complemented, so ascending values come from
    // descending zero pairs
    for (int hi = 6; hi > 0 && n < 52; hi--) begin
      for (int lo = hi - 1; lo >= 0 && n < 52; lo--) begin
        ecc_col[n] = 7'h7F ^ 7'((1 << hi) | (1 << lo));
        n++;
      end
    end
  end

  function automatic logic [6:0] ecc_check(logic [51:0] data, int width);
    logic [6:0] check;
    check = '0;
    for (int i = 0; i < width + loop_bound_zero; i++) begin
      if (data[i]) check = check ^ ecc_col[i];
    end
    return check;
  endfunction

  function automatic logic [NB_LLC_ROW_BITS-1:0] llc_encode(llc_ways_t row, bit mark);
    logic [NB_LLC_ROW_BITS-1:0] bits;
    bits = '0;
    for (int w = 0; w < 16 + loop_bound_zero; w++) begin
      bits[52*w+:45]   = row[w];
      bits[52*w+45+:7] = ecc_check(52'(row[w]), 45);
    end
    bits[834:832] = {3{mark}};
    return bits;
  endfunction

  function automatic logic [NB_SF_ROW_BITS-1:0] sf_encode(sf_ways_t row, bit mark);
    logic [NB_SF_ROW_BITS-1:0] bits;
    bits = '0;
    for (int w = 0; w < 12 + loop_bound_zero; w++) begin
      bits[59*w+:52]   = row[w];
      bits[59*w+52+:7] = ecc_check(row[w], 52);
    end
    bits[710:708] = {3{mark}};
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------

  function automatic logic [NB_LLC_ROW_BITS-1:0] bd_llc_read(int bank, int row);
    case (bank)
      0: return dut.g_bank[0].u_llc_ram.bd_read(row);
      1: return dut.g_bank[1].u_llc_ram.bd_read(row);
      2: return dut.g_bank[2].u_llc_ram.bd_read(row);
      default: return dut.g_bank[3].u_llc_ram.bd_read(row);
    endcase
  endfunction

  function automatic logic [NB_SF_ROW_BITS-1:0] bd_sf_read(int bank, int row);
    case (bank)
      0: return dut.g_bank[0].u_sf_ram.bd_read(row);
      1: return dut.g_bank[1].u_sf_ram.bd_read(row);
      2: return dut.g_bank[2].u_sf_ram.bd_read(row);
      default: return dut.g_bank[3].u_sf_ram.bd_read(row);
    endcase
  endfunction

  function automatic void bd_llc_write(int bank, int row, logic [NB_LLC_ROW_BITS-1:0] value);
    case (bank)
      0: dut.g_bank[0].u_llc_ram.bd_write(row, value);
      1: dut.g_bank[1].u_llc_ram.bd_write(row, value);
      2: dut.g_bank[2].u_llc_ram.bd_write(row, value);
      default: dut.g_bank[3].u_llc_ram.bd_write(row, value);
    endcase
  endfunction

  function automatic void bd_sf_write(int bank, int row, logic [NB_SF_ROW_BITS-1:0] value);
    case (bank)
      0: dut.g_bank[0].u_sf_ram.bd_write(row, value);
      1: dut.g_bank[1].u_sf_ram.bd_write(row, value);
      2: dut.g_bank[2].u_sf_ram.bd_write(row, value);
      default: dut.g_bank[3].u_sf_ram.bd_write(row, value);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state: rows, marks, pointers and injected errors
  // ---------------------------------------------------------------------------

  llc_ways_t        m_llc      [int];
  sf_ways_t         m_sf       [int];
  bit               m_llc_mark [int];
  bit               m_sf_mark  [int];
  int               m_ptr      [4];
  bit        [15:0] pend_llc_ce[int];
  bit        [15:0] pend_llc_ue[int];
  bit        [11:0] pend_sf_ce [int];
  bit        [11:0] pend_sf_ue [int];

  function automatic llc_ways_t get_llc(int set);
    llc_ways_t row;
    if (m_llc.exists(set)) return m_llc[set];
    foreach (row[w]) row[w] = '0;
    return row;
  endfunction

  function automatic sf_ways_t get_sf(int set);
    sf_ways_t row;
    if (m_sf.exists(set)) return m_sf[set];
    foreach (row[w]) row[w] = '0;
    return row;
  endfunction

  function automatic bit llc_ce_at(int set, int w);
    return pend_llc_ce.exists(set) && pend_llc_ce[set][w];
  endfunction

  function automatic bit llc_ue_at(int set, int w);
    return pend_llc_ue.exists(set) && pend_llc_ue[set][w];
  endfunction

  function automatic bit sf_ce_at(int set, int w);
    return pend_sf_ce.exists(set) && pend_sf_ce[set][w];
  endfunction

  function automatic bit sf_ue_at(int set, int w);
    return pend_sf_ue.exists(set) && pend_sf_ue[set][w];
  endfunction

  // ---------------------------------------------------------------------------
  // Expected outcome of one pass
  // ---------------------------------------------------------------------------

  typedef struct {
    bit              upd_valid;
    nb_trk_plan_t    plan;
    bit              alloc_valid;
    nb_trk_rec_t     alloc_rec;
    nb_trk_plan_t    alloc_plan;
    bit              spare_free;
    bit [1:0]        bank_valid;
    nb_bank_req_t    bank0;
    nb_bank_req_t    bank1;
    bit              credit_valid;
    bit              credit_egress;
    bit [1:0]        credit_bankq;
    bit              err_valid;
    nb_err_evt_t     err;
    nb_tag_err_cnt_t err_cnt;
    bit              lrn_valid;
    nb_lrn_evt_t     lrn;
    llc_ways_t       llc_after;
    sf_ways_t        sf_after;
    bit              llc_mark_after;
    bit              sf_mark_after;
    bit              ptr_move;
    int              ptr_next;
    string flow;
  } exp_t;

  typedef struct {
    bit          valid;
    bit          proceed;
    int          p2_cycle;
    nb_pipe_op_t  op;
    nb_pipe_rec_t rec;
    bit          cam_hit;
    nb_trk_t     cam_tail;
    bit          cam_fwd;
    bit          fwd;
    bit [15:0]   busy_llc;
    bit [11:0]   busy_sf;
    exp_t        exp;
  } pass_t;

  function automatic exp_t empty_exp();
    exp_t e;
    e.upd_valid = 1'b0;
    e.plan = '0;
    e.alloc_valid = 1'b0;
    e.alloc_rec = '0;
    e.alloc_plan = '0;
    e.spare_free = 1'b0;
    e.bank_valid = '0;
    e.bank0 = '0;
    e.bank1 = '0;
    e.credit_valid = 1'b0;
    e.credit_egress = 1'b0;
    e.credit_bankq = '0;
    e.err_valid = 1'b0;
    e.err = '0;
    e.err_cnt = '0;
    e.lrn_valid = 1'b0;
    e.lrn = '0;
    foreach (e.llc_after[w]) e.llc_after[w] = '0;
    foreach (e.sf_after[w]) e.sf_after[w] = '0;
    e.llc_mark_after = 1'b0;
    e.sf_mark_after = 1'b0;
    e.ptr_move = 1'b0;
    e.ptr_next = 0;
    e.flow = "";
    return e;
  endfunction

  function automatic pass_t empty_pass();
    pass_t p;
    p.valid = 1'b0;
    p.proceed = 1'b0;
    p.p2_cycle = 0;
    p.op = '0;
    p.rec = '0;
    p.cam_hit = 1'b0;
    p.cam_tail = '0;
    p.cam_fwd = 1'b0;
    p.fwd = 1'b0;
    p.busy_llc = '0;
    p.busy_sf = '0;
    p.exp = empty_exp();
    return p;
  endfunction

  pass_t pass_none;

  initial pass_none = empty_pass();

  // SF way for a new entry: skip busy, lowest invalid, then NRU from the pointer
  function automatic int sf_pick(sf_ways_t row, bit [11:0] busy, int ptr, output bit valid_victim);
    valid_victim = 1'b0;
    for (int w = 0; w < 12; w++) begin
      if (!busy[w] && !row[w].valid) return w;
    end
    valid_victim = 1'b1;
    for (int k = 0; k < 12; k++) begin
      int w;
      w = (ptr + k) % 12;
      if (!busy[w] && !row[w].nru) return w;
    end
    for (int k = 0; k < 12; k++) begin
      int w;
      w = (ptr + k) % 12;
      if (!busy[w]) return w;
    end
    valid_victim = 1'b0;
    return -1;
  endfunction

  // LLC victim of the baseline (every way allowed, no limit). Ages the row.
  function automatic int llc_pick(ref llc_ways_t row, input bit [15:0] busy, input bit invalid_only,
                                  output bit was_invalid);
    int m;
    int victim;
    was_invalid = 1'b1;
    for (int w = 0; w < 16; w++) begin
      if (!busy[w] && !row[w].valid) return w;
    end
    was_invalid = 1'b0;
    if (invalid_only) return -1;
    m = -1;
    victim = -1;
    for (int w = 0; w < 16; w++) begin
      if (!busy[w] && (int'(row[w].rrpv) > m)) begin
        m = int'(row[w].rrpv);
        victim = w;
      end
    end
    if (victim < 0) return -1;
    for (int w = 0; w < 16; w++) begin
      if (!busy[w]) row[w].rrpv = 2'(int'(row[w].rrpv) + 3 - m);
    end
    return victim;
  endfunction

  function automatic exp_t model_pass(pass_t p);
    exp_t                 e;
    llc_ways_t            llc;
    sf_ways_t             sf;
    nb_line_addr_t        line;
    int                   lset;
    int                   sset;
    int                   bank;
    int                   c;
    int                   lw;
    int                   sw;
    bit                   llc_dmg;
    bit                   sf_dmg;
    bit            [15:0] holders;
    bit            [15:0] others;
    bit                   owner;
    bit                   wait_pass;
    bit                   is_read;
    bit                   by_hit;
    bit                   from_llc;
    bit                   poison;
    int                   new_sw;
    int                   vic;
    bit                   vic_invalid;
    int                   alloc_way;
    int                   n_bank;
    nb_llc_entry_t        entry;
    nb_sf_entry_t         sentry;
    bit                   dead;
    bit                   allocated;
    llc_ways_t            aged;

    e = empty_exp();
    line = p.op.line;
    lset = llc_set_of(line);
    sset = sf_set_of(line);
    bank = bank_of(line);
    c = int'(p.rec.core);
    llc = get_llc(lset);
    sf = get_sf(sset);

    // Injected errors: correctable ways count, uncorrectable ways turn invalid
    for (int w = 0; w < 16; w++) begin
      if (llc_ue_at(lset, w)) begin
        llc[w] = '0;
        e.err_cnt.tag_ue++;
      end else if (llc_ce_at(lset, w)) begin
        e.err_cnt.tag_ce++;
      end
    end
    for (int w = 0; w < 12; w++) begin
      if (sf_ue_at(sset, w)) begin
        sf[w] = '0;
        e.err_cnt.sf_ue++;
      end else if (sf_ce_at(sset, w)) begin
        e.err_cnt.sf_ce++;
      end
    end
    llc_dmg = (m_llc_mark.exists(lset) && m_llc_mark[lset]) || (e.err_cnt.tag_ue != 0);
    sf_dmg = (m_sf_mark.exists(sset) && m_sf_mark[sset]) || (e.err_cnt.sf_ue != 0);
    e.err_cnt.llc_mark_set = (e.err_cnt.tag_ue != 0) &&
        !(m_llc_mark.exists(lset) && m_llc_mark[lset]);
    e.err_cnt.sf_mark_set = (e.err_cnt.sf_ue != 0) && !(m_sf_mark.exists(sset) && m_sf_mark[sset]);
    e.llc_mark_after = llc_dmg;
    e.sf_mark_after = sf_dmg;

    // Error event: lowest kind code, lowest way
    e.err_valid = (e.err_cnt.tag_ce + e.err_cnt.tag_ue + e.err_cnt.sf_ce + e.err_cnt.sf_ue) != 0;
    e.err.bank = 2'(bank);
    begin
      bit done;
      done = 1'b0;
      for (int kind = 0; kind < 4 && !done; kind++) begin
        for (int w = 0; w < 16 && !done; w++) begin
          bit f;
          case (kind)
            0: f = llc_ce_at(lset, w) && !llc_ue_at(lset, w);
            1: f = llc_ue_at(lset, w);
            2: f = (w < 12) && sf_ce_at(sset, w) && !sf_ue_at(sset, w);
            default: f = (w < 12) && sf_ue_at(sset, w);
          endcase
          if (f) begin
            e.err.kind = (kind == 0) ? NB_ERR_TAG_CE : (kind == 1) ? NB_ERR_TAG_UE :
                         (kind == 2) ? NB_ERR_SF_CE : NB_ERR_SF_UE;
            e.err.row = (kind < 2) ? 10'(lset >> 2) : 10'(sset >> 2);
            e.err.way = 4'(w);
            done = 1'b1;
          end
        end
      end
    end

    // Lookups
    lw = -1;
    for (int w = 15; w >= 0; w--) if (llc[w].valid && llc[w].tag == ltag(line)) lw = w;
    sw = -1;
    for (int w = 11; w >= 0; w--) if (sf[w].valid && sf[w].tag == stag(line)) sw = w;
    holders = (sw >= 0) ? sf[sw].presence : '0;
    others = holders & ~(16'(1) << c);
    owner = (sw >= 0) && sf[sw].excl && (others != 0);

    e.llc_after = llc;
    e.sf_after = sf;
    e.upd_valid = 1'b1;
    e.spare_free = p.op.spare_valid;
    wait_pass = 1'b0;
    n_bank = 0;
    is_read = (p.op.op == NB_OP_READ_SHARED) || (p.op.op == NB_OP_READ_UNIQUE) ||
              (p.op.op == NB_OP_UPGRADE);
    by_hit = 1'b0;
    dead = p.rec.dead && !is_sample(lset);
    allocated = 1'b0;
    alloc_way = -1;

    e.bank0 = '0;
    e.bank0.bank = 2'(bank);
    e.bank0.row = 9'(lset >> 2);
    e.bank0.tag = ltag(line);
    e.bank0.trk = p.op.trk;
    e.bank1 = e.bank0;

    if (is_read) begin
      string kind;
      bit    upgrade_grant;
      bit    bi;
      bit    dirty_m;
      upgrade_grant = (p.op.op == NB_OP_UPGRADE) && holders[c];
      if (upgrade_grant) kind = "upgrade";
      else if (p.op.op == NB_OP_READ_SHARED) kind = "rs";
      else kind = "ru";

      // SF entry
      new_sw = sw;
      bi = 1'b0;
      if (sw < 0) begin
        bit valid_victim;
        new_sw = sf_pick(sf, p.busy_sf, m_ptr[bank], valid_victim);
        bi = (new_sw >= 0) && valid_victim;
        if (new_sw < 0 || (bi && !p.op.spare_valid)) wait_pass = 1'b1;
      end

      if (wait_pass) begin
        e.plan.repass = 1'b1;
        e.flow = "repass_sf";
      end else begin
        bit fwd_take;
        from_llc = (lw >= 0) && !owner && (kind != "upgrade");
        // The owner and an LLC hit supply the line ahead of a forwarding WBB
        fwd_take = p.fwd && (kind != "upgrade") && !owner && (lw < 0);
        poison = (kind != "upgrade") && !owner &&
                 ((llc_dmg && lw < 0 && !fwd_take) || (sf_dmg && sw < 0));
        e.plan.wait_compack = 1'b1;
        e.plan.fwd_valid = fwd_take;
        e.plan.fwd_wbb = fwd_take ? p.cam_tail : '0;

        if (kind == "upgrade") begin
          e.flow = (others != 0) ? "upgrade_snoop" : "upgrade";
          e.plan.snoop_targets = others;
          e.plan.snoop_op = NB_SNP_INVALIDATE;
          e.plan.send_rsp = 1'b1;
          e.plan.rsp_op = NB_RSP_UPGRADE_GRANT;
          e.plan.rsp_dirty = (lw >= 0) && llc[lw].dirty;
          if (lw >= 0) e.llc_after[lw].dirty = 1'b0;
        end else if (owner) begin
          e.flow = (kind == "rs") ? "rs_owner" : "ru_owner";
          e.plan.snoop_targets = others;
          e.plan.snoop_op = (kind == "rs") ? NB_SNP_SHARED : NB_SNP_INVALIDATE;
          e.plan.snoop_owner = 1'b1;
          e.plan.send_dat = 1'b1;
          e.plan.grant = (kind == "rs") ? NB_MESI_S : NB_MESI_E;
          e.plan.grant_m_if_dirty = (kind == "ru");
          e.plan.mem_write_if_dirty = (kind == "rs");
          if (kind == "rs" && lw >= 0) e.llc_after[lw] = '0;
        end else begin
          dirty_m = from_llc && llc[lw].dirty && ((kind == "ru") || (others == 0));
          if (kind == "rs" && others != 0) e.plan.grant = NB_MESI_S;
          else e.plan.grant = dirty_m ? NB_MESI_M : NB_MESI_E;
          e.plan.snoop_targets = (kind == "ru") ? others : '0;
          e.plan.snoop_op = (kind == "ru") ? NB_SNP_INVALIDATE : NB_SNP_SHARED;
          e.plan.grant_c4 = from_llc;
          e.plan.force_poison = poison;
          by_hit = (kind == "rs") && from_llc && !poison;
          e.plan.dat_by_hit = by_hit;
          e.plan.send_dat = !by_hit;
          e.plan.bank_read = from_llc && !by_hit;
          e.plan.mem_read = (lw < 0) && !fwd_take;
          if (from_llc) begin
            e.llc_after[lw].rrpv = 2'd0;
            e.llc_after[lw].cls  = NB_CLASS_C4;
            if (dirty_m) e.llc_after[lw].dirty = 1'b0;
          end
          if (by_hit) begin
            e.bank_valid[0] = 1'b1;
            e.bank0.op = NB_BANK_READ_EGRESS;
            e.bank0.way = 4'(lw);
            e.bank0.hdr.core = p.rec.core;
            e.bank0.hdr.txn = p.rec.txn;
            e.bank0.hdr.trk = p.op.trk;
            e.bank0.hdr.op = NB_DAT_READ;
            e.bank0.hdr.state = e.plan.grant;
            e.bank0.hdr.c4 = 1'b1;
            e.flow = "rs_hit_egress";
          end else if (e.plan.bank_read) begin
            e.bank_valid[0] = 1'b1;
            e.bank0.op = NB_BANK_READ_BUF;
            e.bank0.way = 4'(lw);
            e.flow = {kind, "_hit_buf"};
          end else if (fwd_take) begin
            e.flow = {kind, "_fwd"};
          end else begin
            e.flow = {kind, "_miss"};
          end
          if (poison) hit("poison");
        end

        // SF entry written
        sentry = (sw >= 0) ? sf[sw] : '0;
        sentry.valid = 1'b1;
        sentry.nru = 1'b1;
        sentry.tag = stag(line);
        if (kind == "rs" && owner) begin
          sentry.presence = others | (16'(1) << c);
          sentry.excl = 1'b0;
        end else if (kind == "rs" && others != 0) begin
          sentry.presence = holders | (16'(1) << c);
          sentry.excl = 1'b0;
        end else begin
          sentry.presence = 16'(1) << c;
          sentry.excl = 1'b1;
        end
        e.sf_after[new_sw] = sentry;
        begin
          bit all_set;
          all_set = 1'b1;
          for (int w = 0; w < 12; w++) if (!e.sf_after[w].nru) all_set = 1'b0;
          if (all_set) begin
            for (int w = 0; w < 12; w++) if (w != new_sw) e.sf_after[w].nru = 1'b0;
          end
        end

        if (bi) begin
          nb_sf_entry_t v;
          int           vl;
          v = sf[new_sw];
          e.alloc_valid = 1'b1;
          e.spare_free = 1'b0;
          e.alloc_rec.op = NB_OP_DATA_WRITE;
          e.alloc_rec.src = NB_SRC_TRACKER;
          e.alloc_rec.core = p.rec.core;
          e.alloc_rec.line = {v.tag, line[8:0]};
          e.alloc_rec.part = p.rec.part;
          e.alloc_rec.cls = NB_CLASS_C2;
          e.alloc_rec.maint = p.rec.maint;
          e.alloc_plan.snoop_targets = v.presence;
          e.alloc_plan.snoop_op = NB_SNP_INVALIDATE;
          e.alloc_plan.data_pass_if_dirty = 1'b1;
          vl = -1;
          for (int w = 15; w >= 0; w--) begin
            if (llc[w].valid && llc[w].tag == {v.tag, line[8]}) vl = w;
          end
          if (vl >= 0) begin
            e.alloc_plan.own_llc = 1'b1;
            e.alloc_plan.llc_set = 11'(lset);
            e.alloc_plan.llc_way = 4'(vl);
            hit("bi_llc_copy");
          end
          e.ptr_move = 1'b1;
          e.ptr_next = (new_sw + 1) % 12;
          hit("back_inval");
        end
      end
    end else if (p.op.op == NB_OP_WRITE_BACK || p.op.op == NB_OP_EVICT_NOTICE) begin
      bit wb;
      wb = (p.op.op == NB_OP_WRITE_BACK);
      e.plan.send_rsp = 1'b1;
      e.plan.rsp_op = NB_RSP_WB_ACK;
      // A reserved class is a protocol error whether or not the sender holds the line
      e.plan.log_protocol = int'(p.rec.cls) > 4;
      if (!(sw >= 0 && holders[c])) begin
        e.flow = "evict_stale";
      end else if (int'(p.rec.cls) > 4) begin
        e.flow = "evict_bad_class";
      end else begin
        // Sender leaves presence
        sentry = sf[sw];
        sentry.presence = holders & ~(16'(1) << c);
        sentry.excl = 1'b0;
        if (sentry.presence == 0) sentry = '0;
        e.sf_after[sw] = sentry;
        e.lrn.evict = 1'b1;
        e.lrn.dead_hint = dead;

        if (lw >= 0) begin
          if (wb) begin
            e.flow = "wb_hit";
            e.llc_after[lw].dirty = llc[lw].dirty | p.rec.dirty;
            e.llc_after[lw].cls = p.rec.cls;
            if (dead) e.llc_after[lw].rrpv = 2'd3;
            e.plan.bank_write = 1'b1;
            e.bank_valid[0] = 1'b1;
            e.bank0.op = NB_BANK_WRITE_BUF;
            e.bank0.way = 4'(lw);
          end else begin
            e.flow = dead ? "en_dead_hint" : "en_hit";
            if (dead) e.llc_after[lw].rrpv = 2'd3;
          end
        end else if (!wb) begin
          e.flow = "en_miss";
        end else if (dead && !p.rec.dirty) begin
          e.flow = "wb_dead_clean_drop";
          e.lrn.bypass = 1'b1;
        end else begin
          aged = llc;
          vic  = llc_pick(aged, p.busy_llc, dead, vic_invalid);
          if (vic < 0 && !dead) begin
            // Baseline mask holds every way, so no candidate means all busy
            wait_pass = 1'b1;
          end else if (vic < 0) begin
            e.flow = "wb_dead_to_mem";
            e.lrn.bypass = 1'b1;
            e.plan.mem_write = 1'b1;
          end else if (!vic_invalid && llc[vic].dirty && !p.op.spare_valid) begin
            wait_pass = 1'b1;
          end else begin
            allocated = 1'b1;
            alloc_way = vic;
            e.llc_after = aged;
            entry = '0;
            entry.valid = 1'b1;
            entry.dirty = p.rec.dirty;
            entry.cls = p.rec.cls;
            entry.part = p.rec.part;
            entry.rrpv = dead ? 2'd3 : 2'd2;
            entry.tag = ltag(line);
            e.llc_after[vic] = entry;
            e.plan.bank_write = 1'b1;
            if (!vic_invalid && llc[vic].dirty) begin
              e.flow = "wb_alloc_dirty_victim";
              e.alloc_valid = 1'b1;
              e.spare_free = 1'b0;
              e.alloc_rec.op = NB_OP_WRITE_BACK;
              e.alloc_rec.src = NB_SRC_TRACKER;
              e.alloc_rec.core = p.rec.core;
              e.alloc_rec.line = {llc[vic].tag, line[7:0]};
              e.alloc_rec.part = llc[vic].part;
              e.alloc_rec.cls = llc[vic].cls;
              e.alloc_rec.dirty = 1'b1;
              e.alloc_plan.bank_read = 1'b1;
              e.alloc_plan.mem_write = 1'b1;
              e.bank_valid = 2'b11;
              e.bank0.op = NB_BANK_READ_BUF;
              e.bank0.way = 4'(vic);
              e.bank0.tag = llc[vic].tag;
              e.bank0.trk = p.op.spare_wbb;
              e.bank1.op = NB_BANK_WRITE_BUF;
              e.bank1.way = 4'(vic);
            end else begin
              e.flow = vic_invalid ? "wb_alloc_invalid" : "wb_alloc_clean_victim";
              e.bank_valid[0] = 1'b1;
              e.bank0.op = NB_BANK_WRITE_BUF;
              e.bank0.way = 4'(vic);
            end
          end
        end
        if (wait_pass) begin
          e = model_wait(e, llc, sf);
          e.flow = "repass_llc";
        end
      end
    end else if (p.op.op == NB_OP_DATA_WRITE) begin
      if (lw >= 0 && !p.rec.maint) begin
        e.flow = "data_in_place";
        e.llc_after[lw].dirty = 1'b1;
        e.plan.bank_write = 1'b1;
        e.bank_valid[0] = 1'b1;
        e.bank0.op = NB_BANK_WRITE_BUF;
        e.bank0.way = 4'(lw);
      end else if (lw >= 0) begin
        e.flow = "data_maint_drop";
        e.llc_after[lw] = '0;
        e.plan.mem_write = 1'b1;
      end else begin
        aged = llc;
        vic  = p.rec.maint ? -1 : llc_pick(aged, p.busy_llc, 1'b1, vic_invalid);
        if (vic >= 0) begin
          e.flow = "data_alloc";
          allocated = 1'b1;
          alloc_way = vic;
          entry = '0;
          entry.valid = 1'b1;
          entry.dirty = 1'b1;
          entry.cls = NB_CLASS_C2;
          entry.part = p.rec.part;
          entry.rrpv = 2'd3;
          entry.tag = ltag(line);
          e.llc_after[vic] = entry;
          e.plan.bank_write = 1'b1;
          e.bank_valid[0] = 1'b1;
          e.bank0.op = NB_BANK_WRITE_BUF;
          e.bank0.way = 4'(vic);
        end else begin
          e.flow = "data_to_mem";
          e.plan.mem_write = 1'b1;
        end
      end
    end else if (p.op.op == NB_OP_CLEANUP) begin
      e.flow = "cleanup";
      if (sw >= 0) begin
        sentry = sf[sw];
        sentry.presence = holders & ~(16'(1) << p.rec.cleanup_core);
        if (sentry.presence == 0) sentry = '0;
        e.sf_after[sw] = sentry;
      end
    end

    if (wait_pass && is_read) e = model_wait(e, llc, sf);

    // Ways the pass's line holds after the write. A waiting pass holds none.
    if (!wait_pass && allocated) begin
      e.plan.own_llc = 1'b1;
      e.plan.llc_set = 11'(lset);
      e.plan.llc_way = 4'(alloc_way);
    end else if (!wait_pass && lw >= 0 && e.llc_after[lw].valid) begin
      e.plan.own_llc = 1'b1;
      e.plan.llc_set = 11'(lset);
      e.plan.llc_way = 4'(lw);
    end
    begin
      int own_sw;
      own_sw = (is_read && !wait_pass) ? new_sw : sw;
      if (!wait_pass && own_sw >= 0 && e.sf_after[own_sw].valid && e.sf_after[own_sw].tag == stag(line)) begin
        e.plan.own_sf = 1'b1;
        e.plan.sf_set = 12'(sset);
        e.plan.sf_way = 4'(own_sw);
      end
    end

    // Learning event
    if (!wait_pass) begin
      e.lrn.read_hit = is_read && (lw >= 0) && !owner && !((p.op.op == NB_OP_UPGRADE) && holders[c]);
      e.lrn.alloc = allocated;
      e.lrn.core = p.rec.core;
      e.lrn.cls = e.lrn.read_hit ? llc[lw].cls : p.rec.cls;
      e.lrn.alloc_cls = (p.op.op == NB_OP_DATA_WRITE) ? NB_CLASS_C2 : p.rec.cls;
      e.lrn.sample = is_sample(lset);
      if (p.op.op == NB_OP_WRITE_BACK && e.lrn.evict && lw < 0 && !allocated) e.lrn.bypass = 1'b1;
    end else begin
      e.lrn = '0;
    end
    e.lrn_valid = e.lrn.read_hit || e.lrn.evict || e.lrn.alloc;

    // Credits: two queue slots per pass, one egress line per read
    n_bank = int'(e.bank_valid[0]) + int'(e.bank_valid[1]);
    e.credit_bankq = 2'(2 - n_bank);
    e.credit_egress = is_read && !by_hit;
    e.credit_valid = e.credit_egress || (e.credit_bankq != 0);
    return e;
  endfunction

  // A waiting pass: rows as read (errors still corrected), repass plan only
  function automatic exp_t model_wait(exp_t e_in, llc_ways_t llc, sf_ways_t sf);
    exp_t e;
    e = e_in;
    e.plan = '0;
    e.plan.repass = 1'b1;
    e.alloc_valid = 1'b0;
    e.bank_valid = 2'b00;
    e.llc_after = llc;
    e.sf_after = sf;
    e.ptr_move = 1'b0;
    e.lrn = '0;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker model
  // ---------------------------------------------------------------------------

  typedef enum int {
    T_FREE,
    T_SPARE,
    T_READY,
    T_PIPE,
    T_LINKED,
    T_LIVE,
    T_WAITRET
  } tstate_e;

  typedef enum int {
    NEXT_RETIRE,
    NEXT_DATA_PASS,
    NEXT_CLEANUP
  } tnext_e;

  tstate_e         tstate           [NB_TRACKERS];
  nb_trk_rec_t     trec             [NB_TRACKERS];
  nb_core_t        tcleanup         [NB_TRACKERS];

  // What the tracker file shows the pipe of a tracker's record at P1
  function automatic nb_pipe_rec_t pipe_rec_of(int t);
    nb_pipe_rec_t r;
    r.op             = trec[t].op;
    r.core           = trec[t].core;
    r.txn            = trec[t].txn;
    r.part           = trec[t].part;
    r.cls            = trec[t].cls;
    r.dead           = trec[t].dead;
    r.dirty          = trec[t].dirty;
    r.stash          = trec[t].stash;
    r.maint          = trec[t].maint;
    r.maint_inval    = trec[t].maint_inval;
    r.amo_reserved   = trec[t].amo_reserved;
    r.amo_misaligned = trec[t].amo_misaligned;
    r.cleanup_core   = tcleanup[t];
    return r;
  endfunction
  nb_pipe_opcode_e tpass_op         [NB_TRACKERS];
  bit              tpass_repass     [NB_TRACKERS];
  bit              tin_cam          [NB_TRACKERS];
  int              tseq             [NB_TRACKERS];
  int              tdue             [NB_TRACKERS];
  tnext_e          tnext            [NB_TRACKERS];
  bit              tfwd_ok          [NB_TRACKERS];
  int              tfwd_src         [NB_TRACKERS];
  int              tlife            [NB_TRACKERS];
  nb_trk_own_t     town             [NB_TRACKERS];
  int              seq_next = 1;
  int              last_retire = -1;

  typedef struct {
    nb_core_t        core;
    nb_pipe_opcode_e op;
    nb_line_addr_t   line;
    int              life;
  } req_t;

  req_t req_q[$];

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) trk_pipe_own[t] = town[t];
  end

  function automatic void cam_lookup(nb_line_addr_t line, int self, output bit found,
                                     output nb_trk_t tail, output bit fwd_ok);
    int best;
    found = 1'b0;
    best  = -1;
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (tin_cam[t] && t != self && trec[t].line == line) begin
        if (best < 0 || tseq[t] > tseq[best]) best = t;
      end
    end
    found  = (best >= 0);
    tail   = (best >= 0) ? nb_trk_t'(best) : '0;
    fwd_ok = (best >= WbbFirst) && tfwd_ok[best] && (tstate[best] == T_LIVE);
  endfunction

  function automatic void enter_cam(int t);
    tin_cam[t] = 1'b1;
    tseq[t] = seq_next;
    seq_next++;
  endfunction

  function automatic int free_count(int lo, int hi);
    int n;
    n = 0;
    for (int t = lo; t < hi; t++) if (tstate[t] == T_FREE) n++;
    return n;
  endfunction

  function automatic int first_free(int lo, int hi);
    for (int t = lo; t < hi; t++) if (tstate[t] == T_FREE) return t;
    return -1;
  endfunction

  function automatic void free_tracker(int t);
    tstate[t] = T_FREE;
    tin_cam[t] = 1'b0;
    town[t] = '0;
    tfwd_ok[t] = 1'b0;
    tfwd_src[t] = -1;
    tlife[t] = 0;
  endfunction

  // A retire wakes the oldest waiter on the line and every tracker that
  // waits for a retire
  function automatic void retire(int t);
    nb_line_addr_t line;
    int            next;
    line = trec[t].line;
    free_tracker(t);
    for (int u = 0; u < NB_TRACKERS; u++) begin
      if (tfwd_src[u] == t) tfwd_src[u] = -1;
    end
    next = -1;
    for (int u = 0; u < NB_TRACKERS; u++) begin
      if (tin_cam[u] && trec[u].line == line && (next < 0 || tseq[u] < tseq[next])) next = u;
    end
    if (next >= 0 && tstate[next] == T_LINKED) begin
      tstate[next] = T_READY;
      tpass_repass[next] = 1'b1;
    end
    for (int u = 0; u < NB_TRACKERS; u++) begin
      if (tstate[u] == T_WAITRET) begin
        tstate[u] = T_READY;
        tpass_repass[u] = 1'b1;
      end
    end
    last_retire = cycle;
    hit("retire");
  endfunction

  // ---------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------

  int            hot_set [HotSets];
  nb_line_addr_t hot_line[HotSets] [LinesPerSet];

  function automatic nb_line_addr_t make_line(int set, bit sf_bit, int upper);
    nb_line_addr_t line;
    line = nb_line_addr_t'(upper) << (SetBits + 1);
    line = line | (nb_line_addr_t'(sf_bit) << SetBits) | nb_line_addr_t'(set);
    return line;
  endfunction

  function automatic nb_line_addr_t pick_line();
    if (rnd(0, 99) < 85) begin
      int h;
      h = rnd(0, HotSets - 1);
      return hot_line[h][rnd(0, LinesPerSet-1)];
    end
    return make_line(rnd(0, LLC_SETS - 1), 1'(rnd(0, 1)), rnd(1, 1 << 20));
  endfunction

  // A line some core holds, found in the reference SF, with one of its holders
  function automatic bit pick_holder(output nb_line_addr_t line, output nb_core_t core);
    for (int attempt = 0; attempt < 8 + loop_bound_zero; attempt++) begin
      int       h;
      int       sset;
      int       w;
      sf_ways_t row;
      h = rnd(0, HotSets - 1);
      sset = hot_set[h] + (rnd(0, 1) * LLC_SETS);
      row = get_sf(sset);
      w = rnd(0, 11);
      if (row[w].valid) begin
        int cands[$];
        for (int c = 0; c < 16; c++) if (row[w].presence[c]) cands.push_back(c);
        core = nb_core_t'(cands[rnd(0, cands.size()-1)]);
        line = {row[w].tag, 9'(sset)};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Arbiter model: credits, spares, issue
  // ---------------------------------------------------------------------------

  int bankq [4];
  int egress[4];

  typedef struct {
    int due;
    int bank;
    bit egress;
  } credit_t;

  credit_t credit_q[$];

  function automatic bit op_is_read(nb_pipe_opcode_e op);
    return (op == NB_OP_READ_SHARED) || (op == NB_OP_READ_UNIQUE) || (op == NB_OP_UPGRADE);
  endfunction

  function automatic bit op_needs_spare(nb_pipe_opcode_e op);
    return (op != NB_OP_EVICT_NOTICE) && (op != NB_OP_CLEANUP);
  endfunction

  pass_t       p0;
  pass_t       pl            [1:6];

  // CAM and record answers are held for the cycle the operation spends in P1
  bit          cam_next_hit;
  nb_trk_t     cam_next_tail;
  bit          cam_next_fwd;
  nb_pipe_rec_t rec_next;

  always @(posedge clk) begin
    trk_pipe_cam_hit_p1  <= cam_next_hit;
    trk_pipe_cam_tail_p1 <= cam_next_tail;
    trk_pipe_cam_fwd_p1  <= cam_next_fwd;
    trk_pipe_rec_p1      <= rec_next;
  end

  int idle_pct = 15;
  bit gen_random = 1'b1;
  bit force_issue = 1'b0;

  function automatic bit bank_open(int bank, bit read);
    return !pipe_arb_port_busy[bank] && bankq[bank] >= 2 && (!read || egress[bank] >= 1);
  endfunction

  task automatic arb_step();
    int          cand_trk [$];
    int          cand_req [$];
    bit          take_trk;
    int          spare;
    nb_pipe_op_t op;
    int          t;

    arb_pipe_valid_p0 = 1'b0;
    arb_pipe_op_p0 = '0;
    p0 = pass_none;
    cam_next_hit = 1'b0;
    cam_next_tail = '0;
    cam_next_fwd = 1'b0;
    rec_next = '0;
    if (!pipe_all_init_done || (!force_issue && rnd(0, 99) < idle_pct)) return;

    spare = -1;
    for (int u = NB_TRACKERS - 1; u >= WbbFirst; u--) begin
      if (tstate[u] == T_FREE) begin
        spare = u;
        break;
      end
    end

    for (int u = 0; u < NB_TRACKERS; u++) begin
      if (tstate[u] == T_READY && bank_open(
              bank_of(trec[u].line), op_is_read(tpass_op[u])
          ) && (!op_needs_spare(
              tpass_op[u]
          ) || spare >= 0))
        cand_trk.push_back(u);
    end
    if (first_free(0, WbbFirst) >= 0 && spare >= 0) begin
      for (int i = 0; i < req_q.size(); i++) begin
        if (bank_open(bank_of(req_q[i].line), 1'b1)) cand_req.push_back(i);
      end
    end
    if (cand_trk.size() == 0 && cand_req.size() == 0) return;
    take_trk = (cand_trk.size() != 0) && (cand_req.size() == 0 || rnd(0, 99) < 70);

    op = '0;
    if (take_trk) begin
      t = cand_trk[rnd(0, cand_trk.size()-1)];
      op.op = tpass_op[t];
      op.src = NB_SRC_TRACKER;
      op.repass = tpass_repass[t];
      op.trk = nb_trk_t'(t);
      op.line = trec[t].line;
    end else begin
      int   i;
      req_t r;
      i = cand_req[rnd(0, cand_req.size()-1)];
      r = req_q[i];
      req_q.delete(i);
      t = first_free(0, WbbFirst);
      trec[t] = '0;
      trec[t].op = r.op;
      trec[t].src = NB_SRC_CORE;
      trec[t].core = r.core;
      trec[t].txn = nb_txn_t'(rnd(0, 63));
      trec[t].line = r.line;
      trec[t].part = nb_part_t'(rnd(0, 15));
      // A read or an Upgrade never asks for an error answer, whatever its
      // atomic flags say
      trec[t].amo_reserved = rnd(0, 3) == 0;
      trec[t].amo_misaligned = rnd(0, 3) == 0;
      tcleanup[t] = '0;
      tpass_op[t] = r.op;
      tpass_repass[t] = 1'b0;
      tlife[t] = r.life;
      op.op = r.op;
      op.src = NB_SRC_CORE;
      op.trk = nb_trk_t'(t);
      op.core = r.core;
      op.line = r.line;
    end
    if (op_needs_spare(op.op)) begin
      op.spare_valid = 1'b1;
      op.spare_wbb   = nb_trk_t'(spare);
      tstate[spare]  = T_SPARE;
    end
    tstate[t] = T_PIPE;
    bankq[bank_of(op.line)] -= 2;
    if (op_is_read(op.op)) egress[bank_of(op.line)] -= 1;

    arb_pipe_valid_p0 = 1'b1;
    arb_pipe_op_p0 = op;
    p0.valid = 1'b1;
    p0.op = op;
    p0.rec = pipe_rec_of(t);
    cam_lookup(op.line, t, p0.cam_hit, p0.cam_tail, p0.cam_fwd);
    cam_next_hit = p0.cam_hit;
    cam_next_tail = p0.cam_tail;
    cam_next_fwd = p0.cam_fwd;
    rec_next = pipe_rec_of(t);
    hit(take_trk ? "issue_tracker" : "issue_core");
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the P1, P4 and P5 outputs
  // ---------------------------------------------------------------------------

  function automatic int lset_of_pass(pass_t p);
    return llc_set_of(p.op.line);
  endfunction

  task automatic check_p1();
    pass_t          p;
    nb_p1_outcome_e want;
    bit             can_fwd;
    bit             conflict;
    int             t;

    p = pl[1];
    if (pipe_all_p1_valid !== p.valid) fail("P1 valid differs from the issued operation");
    if (!p.valid) return;
    if (pipe_all_p1_result.op !== p.op) fail("P1 result carries another operation");
    if (pipe_trk_cam_valid_p1 !== !p.op.repass) fail("CAM lookup valid");
    if (pipe_trk_cam_line_p1 !== p.op.line || pipe_trk_cam_id_p1 !== p.op.trk)
      fail("CAM lookup key");

    conflict = 1'b0;
    for (int s = 2; s <= 5; s++) begin
      if (pl[s].valid && pl[s].proceed && lset_of_pass(pl[s]) == lset_of_pass(p)) conflict = 1'b1;
    end
    can_fwd = (p.op.op == NB_OP_READ_SHARED) || (p.op.op == NB_OP_READ_UNIQUE);
    p.fwd   = 1'b0;
    if (conflict) begin
      want = NB_P1_SQUASH;
    end else if (!p.op.repass && p.cam_hit && !(p.cam_fwd && can_fwd)) begin
      want = NB_P1_LINK;
    end else begin
      want  = NB_P1_PROCEED;
      p.fwd = !p.op.repass && p.cam_hit && p.cam_fwd && can_fwd;
    end
    if (pipe_all_p1_result.outcome !== want) begin
      fail($sformatf("P1 outcome %0d, expected %0d", pipe_all_p1_result.outcome, want));
    end
    if (pipe_all_p1_result.fwd !== p.fwd) fail("P1 fwd flag");
    if (p.fwd && pipe_all_p1_result.fwd_wbb !== p.cam_tail) fail("P1 fwd WBB");
    if (pipe_all_p1_result.tail !== p.cam_tail) fail("P1 tail");

    t = int'(p.op.trk);
    if (want == NB_P1_PROCEED) begin
      p.proceed = 1'b1;
      if (!p.op.repass) enter_cam(t);
      if (p.fwd) begin
        tfwd_src[t] = int'(p.cam_tail);
        hit("p1_fwd");
      end
      hit("p1_proceed");
    end else begin
      bankq[bank_of(p.op.line)] += 2;
      if (op_is_read(p.op.op)) egress[bank_of(p.op.line)] += 1;
      if (p.op.spare_valid) free_tracker(int'(p.op.spare_wbb));
      if (want == NB_P1_LINK) begin
        enter_cam(t);
        tstate[t] = T_LINKED;
        hit("p1_link");
      end else if (p.op.src == NB_SRC_CORE) begin
        req_t r;
        r.core = p.op.core;
        r.op   = p.op.op;
        r.line = p.op.line;
        r.life = tlife[t];
        req_q.push_back(r);
        free_tracker(t);
        hit("p1_squash");
      end else begin
        tstate[t] = T_READY;
        hit("p1_squash");
      end
    end
    pl[1] = p;
  endtask

  task automatic check_p4();
    pass_t p;
    exp_t  e;
    int    t;
    int    lset;
    int    sset;

    p = pl[4];
    if (!(p.valid && p.proceed)) begin
      if (pipe_trk_upd_valid_p4 || pipe_trk_alloc_valid_p4 || pipe_trk_spare_free_p4 ||
          pipe_dat_req_valid_p4[0] || pipe_dat_req_valid_p4[1] || pipe_arb_credit_valid_p4 ||
          pipe_reg_err_valid_p4)
        fail("P4 output without a pass");
      return;
    end
    e = p.exp;
    t = int'(p.op.trk);
    lset = llc_set_of(p.op.line);
    sset = sf_set_of(p.op.line);

    if (pipe_io_line_p4 !== p.op.line) fail("P4 line to the I/O port");
    if ((p.rec.amo_reserved || p.rec.amo_misaligned) &&
        (p.op.op inside {NB_OP_READ_SHARED, NB_OP_READ_UNIQUE, NB_OP_UPGRADE})) begin
      hit("read_amo_flags");
    end
    if (pipe_trk_upd_valid_p4 !== e.upd_valid || pipe_trk_upd_id_p4 !== p.op.trk)
      fail("plan valid or ID");
    if (pipe_trk_upd_plan_p4 !== e.plan) begin
      $display("flow %s op %0d line %h\n dut %h\n exp %h", e.flow, p.op.op, p.op.line,
               pipe_trk_upd_plan_p4, e.plan);
      fail({"plan differs in flow ", e.flow});
    end
    if (pipe_trk_alloc_valid_p4 !== e.alloc_valid) fail({"alloc valid in flow ", e.flow});
    if (e.alloc_valid) begin
      if (pipe_trk_alloc_id_p4 !== p.op.spare_wbb) fail("alloc ID is not the spare");
      if (pipe_trk_alloc_rec_p4 !== e.alloc_rec) begin
        $display(" dut %h\n exp %h", pipe_trk_alloc_rec_p4, e.alloc_rec);
        fail({"alloc record in flow ", e.flow});
      end
      if (pipe_trk_alloc_plan_p4 !== e.alloc_plan) begin
        $display(" dut %h\n exp %h", pipe_trk_alloc_plan_p4, e.alloc_plan);
        fail({"alloc plan in flow ", e.flow});
      end
    end
    if (pipe_trk_spare_free_p4 !== e.spare_free) fail({"spare free in flow ", e.flow});
    if (e.spare_free && pipe_trk_spare_free_id_p4 !== p.op.spare_wbb) fail("spare free ID");
    if (pipe_dat_req_valid_p4[0] !== e.bank_valid[0] || pipe_dat_req_valid_p4[1] !== e.bank_valid[1]) begin
      fail({"bank operation count in flow ", e.flow});
    end
    if (e.bank_valid[0] && pipe_dat_req_p4[0] !== e.bank0) begin
      $display(" dut %h\n exp %h", pipe_dat_req_p4[0], e.bank0);
      fail({"bank operation 0 in flow ", e.flow});
    end
    if (e.bank_valid[1] && pipe_dat_req_p4[1] !== e.bank1)
      fail({"bank operation 1 in flow ", e.flow});
    if (pipe_arb_credit_valid_p4 !== e.credit_valid) fail({"credit valid in flow ", e.flow});
    if (e.credit_valid) begin
      if (pipe_arb_credit_bank_p4 !== nb_bank_t'(bank_of(p.op.line))) fail("credit bank");
      if (pipe_arb_credit_egress_p4 !== e.credit_egress) fail({"egress credit in flow ", e.flow});
      if (pipe_arb_credit_bankq_p4 !== e.credit_bankq) fail({"queue credit in flow ", e.flow});
    end
    if (pipe_reg_err_valid_p4 !== e.err_valid) fail("error event valid");
    if (e.err_valid) begin
      if (pipe_reg_err_p4 !== e.err) begin
        $display(" dut %h\n exp %h", pipe_reg_err_p4, e.err);
        fail("error event");
      end
      if (pipe_reg_err_cnt_p4 !== e.err_cnt) begin
        $display(" dut %h\n exp %h", pipe_reg_err_cnt_p4, e.err_cnt);
        fail("error counts");
      end
    end
    hit(e.flow);

    // Reference state
    m_llc[lset] = e.llc_after;
    m_sf[sset] = e.sf_after;
    m_llc_mark[lset] = e.llc_mark_after;
    m_sf_mark[sset] = e.sf_mark_after;
    if (e.ptr_move) m_ptr[bank_of(p.op.line)] = e.ptr_next;
    if (pend_llc_ce.exists(lset) && pend_llc_ce[lset] != 0) hit("tag_ce");
    if (pend_llc_ue.exists(lset) && pend_llc_ue[lset] != 0) hit("tag_ue");
    if (pend_sf_ce.exists(sset) && pend_sf_ce[sset] != 0) hit("sf_ce");
    if (pend_sf_ue.exists(sset) && pend_sf_ue[sset] != 0) hit("sf_ue");
    pend_llc_ce.delete(lset);
    pend_llc_ue.delete(lset);
    pend_sf_ce.delete(sset);
    pend_sf_ue.delete(sset);

    // Credits and the bank queues
    bankq[bank_of(p.op.line)] += int'(e.credit_bankq);
    egress[bank_of(p.op.line)] += int'(e.credit_egress);
    for (int i = 0; i < 2; i++) begin
      if (e.bank_valid[i]) begin
        credit_t cr;
        cr.due = cycle + rnd(2, 12);
        cr.bank = bank_of(p.op.line);
        cr.egress = (i == 0) && (e.bank0.op == NB_BANK_READ_EGRESS);
        credit_q.push_back(cr);
      end
    end

    // The pass's tracker
    town[t] = '0;
    if (e.plan.own_llc) begin
      town[t].own_llc = 1'b1;
      town[t].llc_set = e.plan.llc_set;
      town[t].llc_way = e.plan.llc_way;
    end
    if (e.plan.own_sf) begin
      town[t].own_sf = 1'b1;
      town[t].sf_set = e.plan.sf_set;
      town[t].sf_way = e.plan.sf_way;
    end
    if (e.plan.repass) begin
      // A retire since the busy ways were sampled already counts as the wake-up
      tstate[t] = (last_retire >= p.p2_cycle) ? T_READY : T_WAITRET;
      tpass_repass[t] = 1'b1;
    end else begin
      tstate[t] = T_LIVE;
      tdue[t]   = cycle + ((tlife[t] != 0) ? tlife[t] : rnd(1, 40));
      tnext[t]  = NEXT_RETIRE;
      if (e.plan.snoop_owner && e.plan.snoop_op == NB_SNP_SHARED && rnd(0, 3) == 0) begin
        tnext[t] = NEXT_CLEANUP;
        for (int c = 0; c < 16; c++)
        if (e.plan.snoop_targets[c]) tcleanup[t] = nb_core_t'(c);
      end
      if ((e.plan.bank_write || e.plan.mem_write) && t >= WbbFirst) tfwd_ok[t] = (rnd(0, 1) == 1);
    end
    if (p.op.op == NB_OP_CLEANUP || p.op.op == NB_OP_DATA_WRITE) tlife[t] = 0;

    // The spare
    if (e.alloc_valid) begin
      int s;
      s = int'(p.op.spare_wbb);
      trec[s] = e.alloc_rec;
      tstate[s] = T_LIVE;
      tdue[s] = cycle + rnd(2, 40);
      tlife[s] = 0;
      town[s] = '0;
      if (e.alloc_plan.own_llc) begin
        town[s].own_llc = 1'b1;
        town[s].llc_set = e.alloc_plan.llc_set;
        town[s].llc_way = e.alloc_plan.llc_way;
      end
      enter_cam(s);
      if (e.alloc_plan.data_pass_if_dirty) begin
        tnext[s] = (rnd(0, 1) == 1) ? NEXT_DATA_PASS : NEXT_RETIRE;
      end else begin
        tnext[s]   = NEXT_RETIRE;
        tfwd_ok[s] = (rnd(0, 1) == 1);
      end
    end else if (e.spare_free) begin
      free_tracker(int'(p.op.spare_wbb));
    end
  endtask

  task automatic check_p5_event();
    pass_t p;
    p = pl[5];
    if (!(p.valid && p.proceed)) begin
      if (pipe_lrn_evt_valid_p5) fail("learning event without a pass");
      return;
    end
    if (pipe_lrn_evt_valid_p5 !== p.exp.lrn_valid)
      fail({"learning event valid in flow ", p.exp.flow});
    if (p.exp.lrn_valid && pipe_lrn_evt_p5 !== p.exp.lrn) begin
      $display(" dut %h\n exp %h", pipe_lrn_evt_p5, p.exp.lrn);
      fail({"learning event in flow ", p.exp.flow});
    end
  endtask

  task automatic check_rows(int lset, int sset);
    logic [NB_LLC_ROW_BITS-1:0] llc_bits;
    logic [ NB_SF_ROW_BITS-1:0] sf_bits;
    int                         bank;
    bank = lset % 4;
    llc_bits = bd_llc_read(bank, lset >> 2);
    sf_bits = bd_sf_read(bank, sset >> 2);
    if (llc_bits !== llc_encode(get_llc(lset), m_llc_mark.exists(lset) && m_llc_mark[lset])) begin
      $display(" dut %h\n exp %h", llc_bits, llc_encode(get_llc(lset), m_llc_mark.exists(
                                                        lset) && m_llc_mark[lset]));
      fail($sformatf("LLC row of set %0h differs", lset));
    end
    if (sf_bits !== sf_encode(get_sf(sset), m_sf_mark.exists(sset) && m_sf_mark[sset])) begin
      $display(" dut %h\n exp %h", sf_bits, sf_encode(get_sf(sset), m_sf_mark.exists(
                                                      sset) && m_sf_mark[sset]));
      fail($sformatf("SF row of set %0h differs", sset));
    end
  endtask

  task automatic check_all_zero();
    for (int b = 0; b < 4 + loop_bound_zero; b++) begin
      for (int r = 0; r < LlcRows + loop_bound_zero; r++) begin
        if (bd_llc_read(b, r) !== '0) fail("LLC row not cleared by the walk");
      end
      for (int r = 0; r < SfRows + loop_bound_zero; r++) begin
        if (bd_sf_read(b, r) !== '0) fail("SF row not cleared by the walk");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tracker activity, new work and error injection
  // ---------------------------------------------------------------------------

  function automatic bit set_in_flight(int lset);
    if (p0.valid && llc_set_of(p0.op.line) == lset) return 1'b1;
    for (int s = 1; s <= 6; s++) begin
      if (pl[s].valid && llc_set_of(pl[s].op.line) == lset) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic tracker_step();
    for (int t = 0; t < NB_TRACKERS; t++) begin
      if (tstate[t] == T_LIVE && cycle >= tdue[t]) begin
        case (tnext[t])
          NEXT_DATA_PASS: begin
            tstate[t] = T_READY;
            tpass_op[t] = NB_OP_DATA_WRITE;
            tpass_repass[t] = 1'b1;
            tnext[t] = NEXT_RETIRE;
          end
          NEXT_CLEANUP: begin
            tstate[t] = T_READY;
            tpass_op[t] = NB_OP_CLEANUP;
            tpass_repass[t] = 1'b1;
            tnext[t] = NEXT_RETIRE;
          end
          default: begin
            // A forwarding read outlives the WBB it copies from
            if (tfwd_src[t] < 0) retire(t);
          end
        endcase
      end
    end
  endtask

  task automatic new_work();
    if (!gen_random) return;
    if (req_q.size() < 10 && rnd(0, 99) < 60) begin
      req_t          r;
      nb_line_addr_t line;
      nb_core_t      core;
      int            k;
      r.core = nb_core_t'(rnd(0, Cores - 1));
      k = rnd(0, 99);
      r.op = (k < 50) ? NB_OP_READ_SHARED : (k < 78) ? NB_OP_READ_UNIQUE : NB_OP_UPGRADE;
      r.line = pick_line();
      if (r.op == NB_OP_UPGRADE && rnd(0, 99) < 70 && pick_holder(line, core)) begin
        r.line = line;
        r.core = core;
      end
      r.life = 0;
      req_q.push_back(r);
    end
    if (rnd(0, 99) < 18 && free_count(WbbFirst, NB_TRACKERS) > WbbKeep) begin
      nb_line_addr_t line;
      nb_core_t      core;
      int            t;
      if (rnd(0, 99) < 80 && pick_holder(line, core)) begin
        hit("evict_from_holder");
      end else begin
        line = pick_line();
        core = nb_core_t'(rnd(0, Cores - 1));
      end
      create_evict(line, core, (rnd(0, 99) < 70), 0, (rnd(0, 99) < 4) ? nb_class_e'(rnd(5, 7
                   )) : nb_class_e'(rnd(0, 4)), (rnd(0, 99) < 20), (rnd(0, 99) < 60));
    end
  endtask

  task automatic create_evict(nb_line_addr_t line, nb_core_t core, bit writeback, int life,
                              nb_class_e cls, bit dead, bit dirty);
    int t;
    t = first_free(WbbFirst, NB_TRACKERS);
    if (t < 0) fail("no WBB for an eviction");
    trec[t] = '0;
    trec[t].op = writeback ? NB_OP_WRITE_BACK : NB_OP_EVICT_NOTICE;
    trec[t].src = NB_SRC_TRACKER;
    trec[t].core = core;
    trec[t].txn = nb_txn_t'(rnd(0, 63));
    trec[t].line = line;
    trec[t].part = nb_part_t'(rnd(0, 15));
    trec[t].cls = cls;
    trec[t].dead = dead;
    trec[t].dirty = writeback && dirty;
    tstate[t] = T_READY;
    tpass_op[t] = trec[t].op;
    tpass_repass[t] = 1'b0;
    tlife[t] = life;
  endtask

  // Flip one bit (correctable), two bits (uncorrectable) or one damaged-mark
  // copy (kind 2, outvoted) of one way and note what the next pass must see
  task automatic inject_way(bit llc, int set, int w, int kind);
    int bank;
    int b0;
    int b1;
    bank = set % 4;
    if (llc) begin
      logic [NB_LLC_ROW_BITS-1:0] bits;
      if (llc_ce_at(set, w) || llc_ue_at(set, w)) return;
      bits = bd_llc_read(bank, set >> 2);
      b0   = rnd(0, 51);
      b1   = (b0 + rnd(1, 51)) % 52;
      if (kind == 2) begin
        bits[832+rnd(0, 2)] ^= 1'b1;
        hit("mark_copy_flip");
      end else begin
        bits[52*w+b0] ^= 1'b1;
        if (kind == 1) bits[52*w+b1] ^= 1'b1;
        if (kind == 1 && !pend_llc_ue.exists(set)) pend_llc_ue[set] = '0;
        if (kind == 0 && !pend_llc_ce.exists(set)) pend_llc_ce[set] = '0;
        if (kind == 1) pend_llc_ue[set][w] = 1'b1;
        else pend_llc_ce[set][w] = 1'b1;
      end
      bd_llc_write(bank, set >> 2, bits);
    end else begin
      logic [NB_SF_ROW_BITS-1:0] bits;
      if (sf_ce_at(set, w) || sf_ue_at(set, w)) return;
      bits = bd_sf_read(bank, set >> 2);
      b0   = rnd(0, 58);
      b1   = (b0 + rnd(1, 58)) % 59;
      if (kind == 2) begin
        bits[708+rnd(0, 2)] ^= 1'b1;
        hit("mark_copy_flip");
      end else begin
        bits[59*w+b0] ^= 1'b1;
        if (kind == 1) bits[59*w+b1] ^= 1'b1;
        if (kind == 1 && !pend_sf_ue.exists(set)) pend_sf_ue[set] = '0;
        if (kind == 0 && !pend_sf_ce.exists(set)) pend_sf_ce[set] = '0;
        if (kind == 1) pend_sf_ue[set][w] = 1'b1;
        else pend_sf_ce[set][w] = 1'b1;
      end
      bd_sf_write(bank, set >> 2, bits);
    end
  endtask

  task automatic inject_step();
    int h;
    int lset;
    int k;
    bit llc;
    if (!gen_random || rnd(0, 999) >= 8) return;
    h = rnd(0, HotSets - 1);
    lset = hot_set[h];
    if (set_in_flight(lset)) return;
    llc = (rnd(0, 1) == 0);
    k   = rnd(0, 11);
    inject_way(llc, llc ? lset : lset + rnd(0, 1) * LLC_SETS, llc ? rnd(0, 15) : rnd(0, 11),
               (k < 2) ? 1 : (k == 2) ? 2 : 0);
  endtask

  task automatic credit_step();
    for (int i = credit_q.size() - 1; i >= 0; i--) begin
      if (cycle >= credit_q[i].due) begin
        bankq[credit_q[i].bank] += 1;
        if (credit_q[i].egress) egress[credit_q[i].bank] += 1;
        credit_q.delete(i);
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (bankq[b] < 0 || bankq[b] > BankqMax) fail("bank-queue credits out of range");
      if (egress[b] < 0 || egress[b] > EgressMax) fail("egress credits out of range");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset of the testbench state
  // ---------------------------------------------------------------------------

  task automatic clear_state();
    for (int t = 0; t < NB_TRACKERS; t++) begin
      free_tracker(t);
      trec[t] = '0;
      tcleanup[t] = '0;
      tseq[t] = 0;
      tpass_repass[t] = 1'b0;
    end
    req_q.delete();
    credit_q.delete();
    m_llc.delete();
    m_sf.delete();
    m_llc_mark.delete();
    m_sf_mark.delete();
    pend_llc_ce.delete();
    pend_llc_ue.delete();
    pend_sf_ce.delete();
    pend_sf_ue.delete();
    for (int b = 0; b < 4; b++) begin
      m_ptr[b]  = 0;
      bankq[b]  = BankqMax;
      egress[b] = EgressMax;
    end
    p0 = pass_none;
    for (int s = 1; s <= 6; s++) pl[s] = pass_none;
    arb_pipe_valid_p0 = 1'b0;
    arb_pipe_op_p0 = '0;
    cam_next_hit = 1'b0;
    cam_next_tail = '0;
    cam_next_fwd = 1'b0;
    rec_next = '0;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle, at the falling edge
  // ---------------------------------------------------------------------------

  int init_wait = 0;
  bit init_seen = 1'b0;

  task automatic step();
    cycle++;
    if (cycle > max_cycles) begin
      for (int t = 0; t < NB_TRACKERS; t++) begin
        if (tstate[t] != T_FREE) begin
          $display("  tracker %0d state %s op %0d line %h", t, tstate[t].name(), tpass_op[t],
                   trec[t].line);
        end
      end
      fail($sformatf("watchdog with %0d requests queued", req_q.size()));
    end

    // Pipeline bookkeeping
    pl[6] = pl[5];
    pl[5] = pl[4];
    pl[4] = pl[3];
    pl[3] = (pl[2].valid && pl[2].proceed) ? pl[2] : pass_none;
    pl[2] = (pl[1].valid && pl[1].proceed) ? pl[1] : pass_none;
    pl[1] = p0;

    if (!pipe_all_init_done) begin
      init_wait++;
      if (init_wait > SfRows + 16) fail("initialization walk too long");
      if (pipe_all_p1_valid || pipe_trk_upd_valid_p4) fail("pipe active during the walk");
      arb_step();
      return;
    end
    if (!init_seen) begin
      if (init_wait < SfRows) fail("initialization walk too short");
      check_all_zero();
      init_seen = 1'b1;
      hit("init_walk");
      force_issue = 1'b1;
    end

    if (pl[6].valid && pl[6].proceed)
      check_rows(llc_set_of(pl[6].op.line), sf_set_of(pl[6].op.line));
    if (pl[3].valid) pl[3].exp = model_pass(pl[3]);
    check_p4();
    check_p5_event();
    check_p1();
    tracker_step();
    new_work();
    credit_step();
    inject_step();
    arb_step();
    if (force_issue) begin
      if (!p0.valid) fail("no operation issued in the first cycle after the walk");
      hit("first_cycle_issue");
      force_issue = 1'b0;
    end

    // Busy ways as the pipe samples them at the end of P2
    if (pl[2].valid && pl[2].proceed) begin
      pl[2].p2_cycle = cycle;
      pl[2].busy_llc = '0;
      pl[2].busy_sf  = '0;
      for (int t = 0; t < NB_TRACKERS; t++) begin
        if (t != int'(pl[2].op.trk)) begin
          if (town[t].own_llc && int'(town[t].llc_set) == llc_set_of(pl[2].op.line)) begin
            pl[2].busy_llc[town[t].llc_way] = 1'b1;
          end
          if (town[t].own_sf && int'(town[t].sf_set) == sf_set_of(pl[2].op.line)) begin
            pl[2].busy_sf[town[t].sf_way] = 1'b1;
          end
        end
      end
    end
  endtask

  // Every check runs from this one process, so the main sequence below only
  // waits and steers
  bit stepping = 1'b0;

  always @(negedge clk) begin
    if (stepping) step();
  end

  task automatic run_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(int low_cycles);
    @(negedge clk);
    stepping = 1'b0;
    rst_n = 1'b0;
    clear_state();
    repeat (low_cycles) @(negedge clk);
    push_first_request();
    rst_n = 1'b1;
    init_wait = 0;
    init_seen = 1'b0;
    stepping = 1'b1;
    hit("reset");
  endtask

  task automatic push_first_request();
    req_t r;
    r.core = 0;
    r.op   = NB_OP_READ_SHARED;
    r.line = pick_line();
    r.life = 0;
    req_q.push_back(r);
  endtask

  function automatic bit idle();
    if (req_q.size() != 0 || p0.valid) return 1'b0;
    for (int s = 1; s <= 6; s++) if (pl[s].valid) return 1'b0;
    for (int t = 0; t < NB_TRACKERS; t++) if (tstate[t] != T_FREE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain();
    gen_random = 1'b0;
    do begin
      @(negedge clk);
    end while (!idle());
    run_cycles(8);
  endtask

  // Directed: a full SF set with every way owned makes a read wait, a full
  // LLC set with every way owned makes a WriteBack wait, and one pass finds
  // correctable and uncorrectable errors in both rows at once
  task automatic directed_cases();
    int lset;
    lset = hot_set[0];
    gen_random = 1'b0;
    for (int i = 0; i < 13; i++) begin
      req_t r;
      r.core = 1;
      r.op   = NB_OP_READ_SHARED;
      r.line = make_line(lset, 1'b0, 1000 + i);
      r.life = 400;
      req_q.push_back(r);
    end
    drain();
    lset = hot_set[1];
    for (int i = 0; i < 17; i++) begin
      req_t r;
      r.core = 2;
      r.op   = NB_OP_READ_UNIQUE;
      r.line = make_line(lset, 1'(i % 2), 2000 + i);
      r.life = 3;
      req_q.push_back(r);
    end
    drain();
    for (int i = 0; i < 17; i++) begin
      create_evict(make_line(lset, 1'(i % 2), 2000 + i), 2, 1'b1, 400, NB_CLASS_C1, 1'b0, 1'b1);
    end
    drain();
    for (int k = 0; k < 5 + loop_bound_zero; k++) begin
      int plan_llc [5] = '{1, 1, 1, 0, 0};
      int plan_way [5] = '{1, 3, 7, 0, 2};
      int plan_kind[5] = '{1, 0, 0, 1, 0};
      inject_way(plan_llc[k] == 1, hot_set[3], plan_way[k], plan_kind[k]);
    end
    begin
      req_t r;
      r.core = 3;
      r.op   = NB_OP_READ_SHARED;
      r.line = make_line(hot_set[3], 1'b0, 77);
      r.life = 0;
      req_q.push_back(r);
    end
    drain();
    if (!cov.exists("repass_sf")) fail("directed full SF set did not wait");
    if (!cov.exists("repass_llc")) fail("directed full LLC set did not wait");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int    phase_cycles;
    string missing;
    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("cycles=%d", max_cycles)) begin
    end
    void'($urandom(seed));

    // Spec examples of the column list
    if (ecc_col[0] != 7'h07 || ecc_col[1] != 7'h0B || ecc_col[2] != 7'h0D || ecc_col[3] != 7'h0E ||
        ecc_col[4] != 7'h13 || ecc_col[35] != 7'h1F || ecc_col[36] != 7'h2F) begin
      fail("testbench column list does not match the code definition");
    end

    hot_set[0] = (LLC_SETS == 256) ? 8'h10 : 11'h410;
    hot_set[1] = (LLC_SETS == 256) ? 8'hA8 : 11'h0A8;
    hot_set[2] = (LLC_SETS == 256) ? 8'h55 : 11'h155;
    hot_set[3] = (LLC_SETS == 256) ? 8'h3E : 11'h73E;
    hot_set[4] = (LLC_SETS == 256) ? 8'hC7 : 11'h2C7;
    for (int h = 0; h < HotSets; h++) begin
      for (int i = 0; i < LinesPerSet; i++)
      hot_line[h][i] = make_line(hot_set[h], 1'(i % 2), 7 + 13 * i);
    end

    // Each phase starts from reset: the walk, an operation in the first cycle
    // after it, then directed waits or random traffic with a reset in the
    // middle of it
    phase_cycles = (max_cycles - 4 * (SfRows + 16) - 6000) / 3;
    for (int phase = 0; phase < 4 + loop_bound_zero; phase++) begin
      do_reset((phase == 0) ? 3 : rnd(1, 4));
      wait (init_seen);
      if (phase == 0) begin
        directed_cases();
      end else begin
        gen_random = 1'b1;
        idle_pct   = (phase == 2) ? 50 : 10;
        run_cycles(phase_cycles);
      end
    end
    drain();

    // Stale notices from a core that holds nothing rewrite every hot row, so
    // no injected error is left in the arrays, then every row is compared
    for (int k = 0; k < 2 * HotSets + loop_bound_zero; k++) begin
      create_evict(make_line(hot_set[k/2], 1'(k % 2), 3), 15, 1'b0, 0, NB_CLASS_C1, 1'b0, 1'b0);
    end
    drain();
    for (int k = 0; k < 2 * HotSets + loop_bound_zero; k++) begin
      check_rows(hot_set[k/2], hot_set[k/2] + (k % 2) * LLC_SETS);
    end
    for (int b = 0; b < 4 + loop_bound_zero; b++) begin
      if (bankq[b] != BankqMax || egress[b] != EgressMax) fail("credits did not come home");
    end

    missing = "";
    foreach (cov_need[i]) if (!cov.exists(cov_need[i])) missing = {missing, " ", cov_need[i]};
    foreach (cov[name]) $display("  %-24s %0d", name, cov[name]);
    if (missing != "") fail({"flows never reached:", missing});
    $display("TEST PASSED");
    $finish;
  end

endmodule
