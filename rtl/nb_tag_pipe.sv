// Tag pipeline P1 to P5: LLC tag and SF rows of one set per cycle
//
// P0 drives the row address of the target bank, P1 takes the row out of the
// RAM beside the hazard CAM and set-conflict checks, P2 corrects every way,
// P3 compares tags and picks victims, P4 runs the decision table and P5
// writes both rows back with fresh check bits. Any operation that leaves P1
// rewrites the rows it read, so correctable errors are always scrubbed. After
// reset the rows of all four banks are walked to all-invalid in parallel.

module nb_tag_pipe
  import nb_pkg::*;
  import nb_tag_pkg::*;
  import nb_entry_ecc::*;
  import nb_maint_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input logic clk,
  input logic rst_n,

  // Arbiter
  input  logic                arb_pipe_valid_p0,
  input  nb_pipe_op_t         arb_pipe_op_p0,
  output logic                pipe_all_p1_valid,
  output nb_p1_result_t       pipe_all_p1_result,
  output logic                pipe_all_init_done,
  output logic                pipe_arb_port_busy       [NB_BANKS],
  output logic                pipe_arb_credit_valid_p4,
  output nb_bank_t            pipe_arb_credit_bank_p4,
  output logic                pipe_arb_credit_egress_p4,
  output logic          [1:0] pipe_arb_credit_bankq_p4,

  // Trackers
  output logic          pipe_trk_cam_valid_p1,
  output nb_line_addr_t pipe_trk_cam_line_p1,
  output nb_trk_t       pipe_trk_cam_id_p1,
  input  logic          trk_pipe_cam_hit_p1,
  input  nb_trk_t       trk_pipe_cam_tail_p1,
  input  logic          trk_pipe_cam_fwd_p1,
  input  logic          trk_pipe_stale_p1,
  input  nb_pipe_rec_t  trk_pipe_rec_p1,
  input  nb_trk_own_t   trk_pipe_own             [NB_TRACKERS],
  output logic          pipe_trk_upd_valid_p4,
  output nb_trk_t       pipe_trk_upd_id_p4,
  output nb_trk_plan_t  pipe_trk_upd_plan_p4,
  output logic          pipe_trk_alloc_valid_p4,
  output nb_trk_t       pipe_trk_alloc_id_p4,
  output nb_trk_rec_t   pipe_trk_alloc_rec_p4,
  output nb_trk_plan_t  pipe_trk_alloc_plan_p4,
  output logic          pipe_trk_spare_free_p4,
  output nb_trk_t       pipe_trk_spare_free_id_p4,
  output nb_line_addr_t pipe_io_line_p4,

  // Data banks
  output logic         pipe_dat_req_valid_p4[2],
  output nb_bank_req_t pipe_dat_req_p4      [2],

  // Errors and learning
  output logic            pipe_reg_err_valid_p4,
  output nb_err_evt_t     pipe_reg_err_p4,
  output nb_tag_err_cnt_t pipe_reg_err_cnt_p4,
  output logic            pipe_lrn_evt_valid_p5,
  output nb_lrn_evt_t     pipe_lrn_evt_p5,

  // Partitions and maintenance
  input  nb_way_mask_t   reg_pipe_part_mask [NB_PARTS],
  input  nb_part_count_t reg_pipe_part_limit[NB_PARTS],
  output nb_part_count_t pipe_reg_part_occ  [NB_PARTS],
  input  logic           maint_pipe_flush_active,
  input  nb_part_mask_t  maint_pipe_reclaim_part,
  input  logic           maint_pipe_recount_start,
  input  logic           maint_pipe_recount_commit,
  input  nb_maint_defer_list_t maint_pipe_defer,
  output logic           pipe_maint_valid_p5,
  output nb_maint_p4_t   pipe_maint_p5
);

  localparam int unsigned LlcRows = LLC_SETS / NB_BANKS;
  localparam int unsigned SfRows = 2 * LLC_SETS / NB_BANKS;
  localparam int unsigned LlcRowW = $clog2(LlcRows);
  localparam int unsigned SfRowW = $clog2(SfRows);
  localparam int unsigned LlcMarkLsb = NB_LLC_WAYS * NB_LLC_WAY_BITS;
  localparam int unsigned SfMarkLsb = NB_SF_WAYS * NB_SF_WAY_BITS;

  typedef logic [NB_LLC_ROW_BITS-1:0] llc_bits_t;
  typedef logic [NB_SF_ROW_BITS-1:0] sf_bits_t;

  function automatic logic majority(logic [NB_MARK_COPIES-1:0] copies);
    return (copies[0] && copies[1]) || (copies[0] && copies[2]) || (copies[1] && copies[2]);
  endfunction

  function automatic logic [LlcRowW-1:0] llc_row_of(nb_line_addr_t line);
    return line[LlcRowW+NB_BANK_W-1:NB_BANK_W];
  endfunction

  function automatic logic [SfRowW-1:0] sf_row_of(nb_line_addr_t line);
    return line[SfRowW+NB_BANK_W-1:NB_BANK_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization walk
  // ---------------------------------------------------------------------------

  logic [SfRowW-1:0] init_row_q;
  logic              init_done_q;
  logic              init_sf;
  logic              init_llc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == SfRowW'(SfRows - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_sf            = !init_done_q;
  assign init_llc           = !init_done_q && (init_row_q < SfRowW'(LlcRows));
  assign pipe_all_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Stage registers declared ahead of the RAM ports that use them
  // ---------------------------------------------------------------------------

  logic                       p1_valid_q;
  nb_pipe_op_t                p1_op_q;

  logic                       p2_valid_q;
  nb_pipe_op_t                p2_op_q;
  nb_pipe_rec_t               p2_rec_q;
  logic                       p2_fwd_q;
  nb_trk_t                    p2_fwd_wbb_q;
  llc_bits_t                  p2_llc_bits_q;
  sf_bits_t                   p2_sf_bits_q;

  logic                       p3_valid_q;
  nb_pipe_op_t                p3_op_q;
  nb_pipe_rec_t               p3_rec_q;
  logic                       p3_fwd_q;
  nb_trk_t                    p3_fwd_wbb_q;
  nb_llc_row_t                p3_llc_q;
  nb_sf_row_t                 p3_sf_q;
  nb_llc_ways_t               p3_llc_ce_q;
  nb_llc_ways_t               p3_llc_ue_q;
  nb_sf_ways_t                p3_sf_ce_q;
  nb_sf_ways_t                p3_sf_ue_q;
  logic                       p3_llc_mark_q;
  logic                       p3_sf_mark_q;
  nb_llc_ways_t               p3_llc_busy_q;
  nb_sf_ways_t                p3_sf_busy_q;

  logic                       p4_valid_q;
  nb_pipe_op_t                p4_op_q;
  nb_pipe_rec_t               p4_rec_q;
  logic                       p4_fwd_q;
  nb_trk_t                    p4_fwd_wbb_q;
  nb_llc_row_t                p4_llc_q;
  nb_sf_row_t                 p4_sf_q;
  nb_llc_ways_t               p4_llc_ce_q;
  nb_llc_ways_t               p4_llc_ue_q;
  nb_sf_ways_t                p4_sf_ce_q;
  nb_sf_ways_t                p4_sf_ue_q;
  logic                       p4_llc_mark_q;
  logic                       p4_sf_mark_q;
  nb_tag_look_t               p4_look_q;
  nb_llc_ways_t               p4_llc_busy_q;
  nb_sf_ways_t                p4_sf_busy_q;
  logic                       p4_reclaim_line_q;
  logic                       p4_reclaim_outside_q;

  logic                       p5_valid_q;
  nb_bank_t                   p5_bank_q;
  nb_llc_set_t                p5_set_q;
  logic         [LlcRowW-1:0] p5_llc_row_q;
  logic         [ SfRowW-1:0] p5_sf_row_q;
  nb_llc_row_t                p5_llc_q;
  nb_sf_row_t                 p5_sf_q;
  logic                       p5_llc_mark_q;
  logic                       p5_sf_mark_q;

  // ---------------------------------------------------------------------------
  // Row RAMs, one LLC and one SF array per bank
  // ---------------------------------------------------------------------------

  nb_bank_t                   p0_bank;
  logic         [LlcRowW-1:0] p0_llc_row;
  logic         [ SfRowW-1:0] p0_sf_row;
  llc_bits_t                  p5_llc_bits;
  sf_bits_t                   p5_sf_bits;
  llc_bits_t                  llc_rdata     [NB_BANKS];
  sf_bits_t                   sf_rdata      [NB_BANKS];

  assign p0_bank    = nb_bank_of(arb_pipe_op_p0.line);
  assign p0_llc_row = llc_row_of(arb_pipe_op_p0.line);
  assign p0_sf_row  = sf_row_of(arb_pipe_op_p0.line);

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank
    logic                    p0_read;
    logic                    p5_write;
    logic                    llc_en;
    logic                    llc_we;
    logic      [LlcRowW-1:0] llc_addr;
    llc_bits_t               llc_wdata;
    logic                    sf_en;
    logic                    sf_we;
    logic      [ SfRowW-1:0] sf_addr;
    sf_bits_t                sf_wdata;

    assign p0_read = arb_pipe_valid_p0 && (p0_bank == nb_bank_t'(bank));
    assign p5_write = p5_valid_q && (p5_bank_q == nb_bank_t'(bank));

    assign pipe_arb_port_busy[bank] = p5_write;

    // The walk writes all-zero rows, whose check bits are zero as well
    assign llc_en = init_llc || p5_write || p0_read;
    assign llc_we = init_llc || p5_write;
    assign llc_addr = init_sf ? init_row_q[LlcRowW-1:0] : p5_write ? p5_llc_row_q : p0_llc_row;
    assign llc_wdata = init_sf ? '0 : p5_llc_bits;

    assign sf_en = init_sf || p5_write || p0_read;
    assign sf_we = init_sf || p5_write;
    assign sf_addr = init_sf ? init_row_q : p5_write ? p5_sf_row_q : p0_sf_row;
    assign sf_wdata = init_sf ? '0 : p5_sf_bits;

    nb_ram_sp #(
      .DEPTH(LlcRows),
      .WIDTH(NB_LLC_ROW_BITS)
    ) u_llc_ram (
      .clk  (clk),
      .en   (llc_en),
      .we   (llc_we),
      .addr (llc_addr),
      .wdata(llc_wdata),
      .rdata(llc_rdata[bank])
    );

    nb_ram_sp #(
      .DEPTH(SfRows),
      .WIDTH(NB_SF_ROW_BITS)
    ) u_sf_ram (
      .clk  (clk),
      .en   (sf_en),
      .we   (sf_we),
      .addr (sf_addr),
      .wdata(sf_wdata),
      .rdata(sf_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // P1: CAM, set conflicts, outcome, record read
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_op_q    <= '0;
    end else begin
      p1_valid_q <= arb_pipe_valid_p0;
      if (arb_pipe_valid_p0) begin
        p1_op_q <= arb_pipe_op_p0;
      end
    end
  end

  nb_llc_set_t p1_set;
  nb_llc_set_t p2_set;
  nb_llc_set_t p3_set;
  nb_llc_set_t p4_set;
  logic        p1_conflict;
  logic        p1_stale;
  logic        p1_squash;
  logic        p1_cam_check;
  logic        p1_can_fwd;
  logic        p1_fwd;
  logic        p1_link;
  logic        p1_proceed;

  // Two passes on one SF set are always on one LLC set, so comparing LLC
  // sets also covers SF-set conflicts
  assign p1_set = nb_llc_set_of(p1_op_q.line, LLC_SETS);
  assign p2_set = nb_llc_set_of(p2_op_q.line, LLC_SETS);
  assign p3_set = nb_llc_set_of(p3_op_q.line, LLC_SETS);
  assign p4_set = nb_llc_set_of(p4_op_q.line, LLC_SETS);

  assign p1_conflict = (p2_valid_q && (p2_set == p1_set)) || (p3_valid_q && (p3_set == p1_set)) ||
                       (p4_valid_q && (p4_set == p1_set)) || (p5_valid_q && (p5_set_q == p1_set));

  // A re-pass whose tracker got a WBB put in front of it since P0 is no
  // longer first in its chain, so its slot becomes a bubble
  assign p1_stale = p1_op_q.repass && trk_pipe_stale_p1;
  assign p1_squash = p1_conflict || p1_stale;

  assign p1_cam_check = p1_valid_q && !p1_op_q.repass && !p1_op_q.setway;
  assign p1_can_fwd   = (p1_op_q.op == NB_OP_READ_SHARED) || (p1_op_q.op == NB_OP_READ_UNIQUE);
  assign p1_fwd = p1_cam_check && trk_pipe_cam_hit_p1 && trk_pipe_cam_fwd_p1 && p1_can_fwd;
  assign p1_link = p1_cam_check && trk_pipe_cam_hit_p1 && !p1_fwd;
  assign p1_proceed = p1_valid_q && !p1_squash && !p1_link;

  assign pipe_trk_cam_valid_p1 = p1_cam_check;
  assign pipe_trk_cam_line_p1 = p1_op_q.line;
  assign pipe_trk_cam_id_p1 = p1_op_q.trk;

  assign pipe_all_p1_valid = p1_valid_q;

  always_comb begin
    pipe_all_p1_result         = '0;
    pipe_all_p1_result.outcome = p1_squash ? NB_P1_SQUASH : p1_link ? NB_P1_LINK : NB_P1_PROCEED;
    pipe_all_p1_result.fwd     = p1_fwd && !p1_squash;
    pipe_all_p1_result.fwd_wbb = p1_fwd ? trk_pipe_cam_tail_p1 : '0;
    pipe_all_p1_result.tail    = trk_pipe_cam_tail_p1;
    pipe_all_p1_result.op      = p1_op_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_proceed;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_proceed) begin
      p2_op_q       <= p1_op_q;
      p2_rec_q      <= trk_pipe_rec_p1;
      p2_fwd_q      <= p1_fwd;
      p2_fwd_wbb_q  <= trk_pipe_cam_tail_p1;
      p2_llc_bits_q <= llc_rdata[nb_bank_of(p1_op_q.line)];
      p2_sf_bits_q  <= sf_rdata[nb_bank_of(p1_op_q.line)];
    end
  end

  // ---------------------------------------------------------------------------
  // P2: SECDED on every way, damaged marks, busy ways
  // ---------------------------------------------------------------------------

  nb_llc_row_t  p2_llc;
  nb_sf_row_t   p2_sf;
  nb_llc_ways_t p2_llc_ce;
  nb_llc_ways_t p2_llc_ue;
  nb_sf_ways_t  p2_sf_ce;
  nb_sf_ways_t  p2_sf_ue;

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_llc_ecc
    logic          [NB_LLC_WAY_BITS-1:0] raw;
    nb_ecc_data_t                        data;
    nb_ecc_check_t                       syndrome;
    nb_ecc_data_t                        flip;
    nb_llc_entry_t                       fixed;

    assign raw            = p2_llc_bits_q[way*NB_LLC_WAY_BITS+:NB_LLC_WAY_BITS];
    assign data           = nb_ecc_data_t'(raw[NB_LLC_ENTRY_W-1:0]);
    assign syndrome       = nb_ecc_syndrome(data, raw[NB_LLC_WAY_BITS-1:NB_LLC_ENTRY_W]);
    assign flip           = nb_ecc_flip(syndrome, NB_LLC_ENTRY_W);
    assign fixed          = nb_llc_entry_t'(raw[NB_LLC_ENTRY_W-1:0] ^ flip[NB_LLC_ENTRY_W-1:0]);

    assign p2_llc_ce[way] = (flip != '0) || nb_ecc_check_bit_error(syndrome);
    assign p2_llc_ue[way] = (syndrome != '0) && !p2_llc_ce[way];

    // An uncorrectable way is dropped to invalid and written back so
    assign p2_llc[way]    = p2_llc_ue[way] ? '0 : fixed;
  end

  for (genvar way = 0; way < NB_SF_WAYS; way++) begin : g_sf_ecc
    logic          [NB_SF_WAY_BITS-1:0] raw;
    nb_ecc_check_t                      syndrome;
    nb_ecc_data_t                       flip;
    nb_ecc_data_t                       fixed;

    assign raw = p2_sf_bits_q[way*NB_SF_WAY_BITS+:NB_SF_WAY_BITS];
    assign syndrome = nb_ecc_syndrome(raw[NB_SF_ENTRY_W-1:0], raw[NB_SF_WAY_BITS-1:NB_SF_ENTRY_W]);
    assign flip = nb_ecc_flip(syndrome, NB_SF_ENTRY_W);
    assign fixed = raw[NB_SF_ENTRY_W-1:0] ^ flip;

    assign p2_sf_ce[way] = (flip != '0) || nb_ecc_check_bit_error(syndrome);
    assign p2_sf_ue[way] = (syndrome != '0) && !p2_sf_ce[way];
    assign p2_sf[way] = p2_sf_ue[way] ? '0 : nb_sf_entry_t'(fixed);
  end

  // Busy ways: every tracker but the pass's own
  nb_llc_set_t  p2_llc_set;
  nb_sf_set_t   p2_sf_set;
  nb_llc_ways_t p2_llc_busy;
  nb_sf_ways_t  p2_sf_busy;

  assign p2_llc_set = nb_llc_set_of(p2_op_q.line, LLC_SETS);
  assign p2_sf_set  = nb_sf_set_of(p2_op_q.line, LLC_SETS);

  always_comb begin
    p2_llc_busy = '0;
    p2_sf_busy  = '0;
    for (int trk = 0; trk < NB_TRACKERS; trk++) begin
      if (nb_trk_t'(trk) != p2_op_q.trk) begin
        if (trk_pipe_own[trk].own_llc && (trk_pipe_own[trk].llc_set == p2_llc_set)) begin
          p2_llc_busy[trk_pipe_own[trk].llc_way] = 1'b1;
        end
        if (trk_pipe_own[trk].own_sf && (trk_pipe_own[trk].sf_set == p2_sf_set) &&
            (trk_pipe_own[trk].sf_way < nb_sf_way_t'(NB_SF_WAYS))) begin
          p2_sf_busy[trk_pipe_own[trk].sf_way] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_op_q       <= p2_op_q;
      p3_rec_q      <= p2_rec_q;
      p3_fwd_q      <= p2_fwd_q;
      p3_fwd_wbb_q  <= p2_fwd_wbb_q;
      p3_llc_q      <= p2_llc;
      p3_sf_q       <= p2_sf;
      p3_llc_ce_q   <= p2_llc_ce;
      p3_llc_ue_q   <= p2_llc_ue;
      p3_sf_ce_q    <= p2_sf_ce;
      p3_sf_ue_q    <= p2_sf_ue;
      p3_llc_mark_q <= majority(p2_llc_bits_q[LlcMarkLsb+:NB_MARK_COPIES]);
      p3_sf_mark_q  <= majority(p2_sf_bits_q[SfMarkLsb+:NB_MARK_COPIES]);
      p3_llc_busy_q <= p2_llc_busy;
      p3_sf_busy_q  <= p2_sf_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // P3: compares and victims
  // ---------------------------------------------------------------------------

  nb_sf_way_t   sf_pointer_q   [NB_BANKS];
  nb_tag_look_t p3_look;
  nb_way_mask_t alloc_mask;
  logic         p4_at_limit;
  nb_llc_row_t  p4_llc_after;
  logic          p4_walk;
  logic          dec_maint_valid;
  nb_maint_p4_t  dec_maint;

  assign p4_walk = (p4_op_q.op == NB_OP_MAINT_SETWAY) &&
                   ((p4_op_q.maint_kind == NB_MAINT_FLUSH_LLC) ||
                    (p4_op_q.maint_kind == NB_MAINT_RECLAIM));

  nb_llc_entry_t p3_target;
  logic          p3_reclaim_line;
  logic          p3_reclaim_outside;
  logic          p4_walk_full;
  logic          p4_reclaim_evict;

  nb_part u_part (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_part_mask   (reg_pipe_part_mask),
    .reg_part_limit  (reg_pipe_part_limit),
    .part_reg_occ    (pipe_reg_part_occ),
    .p2_valid        (p2_valid_q),
    .p2_part         (p2_rec_q.part),
    .part_mask_p3    (alloc_mask),
    .p3_valid        (p3_valid_q),
    .p3_part         (p3_rec_q.part),
    .p4_valid        (p4_valid_q),
    .p4_part         (p4_rec_q.part),
    .part_at_limit_p4(p4_at_limit),
    .p4_llc_old      (p4_llc_q),
    .p4_llc_new      (p4_llc_after),
    .p4_walk         (p4_walk),
    .p4_walk_busy    (dec_maint.busy),
    .p4_walk_way     (p4_op_q.setway_way),
    .p4_set          (p4_set),
    .recount_start   (maint_pipe_recount_start),
    .recount_commit  (maint_pipe_recount_commit),
    .walk_defer      (maint_pipe_defer),
    .p3_walk_part    (p3_target.part),
    .part_walk_full_p4(p4_walk_full)
  );

  // A reclaim pass takes its way when the line's partition is being
  // reclaimed and the way lies outside its mask, or the walk has already
  // kept as many of the partition's lines as its limit allows
  assign p3_target          = p3_llc_q[p3_op_q.setway_way];
  assign p3_reclaim_line    = p3_target.valid && maint_pipe_reclaim_part[p3_target.part];
  assign p3_reclaim_outside = !reg_pipe_part_mask[p3_target.part][p3_op_q.setway_way];
  assign p4_reclaim_evict   = p4_reclaim_line_q && (p4_reclaim_outside_q || p4_walk_full);

  nb_tag_lookup #(
    .LLC_SETS(LLC_SETS)
  ) u_lookup (
    .line          (p3_op_q.line),
    .core          (p3_rec_q.core),
    .llc_row       (p3_llc_q),
    .sf_row        (p3_sf_q),
    .llc_busy      (p3_llc_busy_q),
    .sf_busy       (p3_sf_busy_q),
    .part          (p3_rec_q.part),
    .alloc_mask    (alloc_mask),
    .sf_pointer    (sf_pointer_q[nb_bank_of(p3_op_q.line)]),
    .look          (p3_look)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_op_q       <= p3_op_q;
      p4_rec_q      <= p3_rec_q;
      p4_fwd_q      <= p3_fwd_q;
      p4_fwd_wbb_q  <= p3_fwd_wbb_q;
      p4_llc_q      <= p3_llc_q;
      p4_sf_q       <= p3_sf_q;
      p4_llc_ce_q   <= p3_llc_ce_q;
      p4_llc_ue_q   <= p3_llc_ue_q;
      p4_sf_ce_q    <= p3_sf_ce_q;
      p4_sf_ue_q    <= p3_sf_ue_q;
      p4_llc_mark_q <= p3_llc_mark_q;
      p4_sf_mark_q  <= p3_sf_mark_q;
      p4_look_q     <= p3_look;
      p4_llc_busy_q <= p3_llc_busy_q;
      p4_sf_busy_q  <= p3_sf_busy_q;
      p4_reclaim_line_q    <= p3_reclaim_line;
      p4_reclaim_outside_q <= p3_reclaim_outside;
    end
  end

  // At its limit a partition replaces one of its own lines or bypasses
  nb_tag_look_t p4_look;

  always_comb begin
    p4_look = p4_look_q;
    if (p4_at_limit) begin
      p4_look.llc_vic_found   = p4_look_q.llc_own_found;
      p4_look.llc_vic_invalid = 1'b0;
      p4_look.llc_vic_way     = p4_look_q.llc_own_way;
      p4_look.llc_vic_entry   = p4_look_q.llc_own_entry;
      p4_look.llc_vic_wait    = p4_look_q.llc_own_wait;
      p4_look.llc_aged_rrpv   = p4_look_q.llc_own_aged_rrpv;
    end
  end

  // ---------------------------------------------------------------------------
  // P4: decision table
  // ---------------------------------------------------------------------------

  logic        dec_lrn_valid;
  nb_lrn_evt_t dec_lrn;
  nb_llc_row_t dec_llc_next;
  nb_sf_row_t  dec_sf_next;
  logic        dec_llc_mark;
  logic        dec_sf_mark;
  logic        dec_pointer_move;
  nb_sf_way_t  dec_pointer_next;

  nb_decide #(
    .LLC_SETS(LLC_SETS)
  ) u_decide (
    .valid        (p4_valid_q),
    .op           (p4_op_q),
    .rec          (p4_rec_q),
    .fwd          (p4_fwd_q),
    .fwd_wbb      (p4_fwd_wbb_q),
    .look         (p4_look),
    .llc_row      (p4_llc_q),
    .sf_row       (p4_sf_q),
    .llc_ce       (p4_llc_ce_q),
    .llc_ue       (p4_llc_ue_q),
    .sf_ce        (p4_sf_ce_q),
    .sf_ue        (p4_sf_ue_q),
    .llc_mark     (p4_llc_mark_q),
    .sf_mark      (p4_sf_mark_q),
    .upd_valid    (pipe_trk_upd_valid_p4),
    .upd_plan     (pipe_trk_upd_plan_p4),
    .alloc_valid  (pipe_trk_alloc_valid_p4),
    .alloc_rec    (pipe_trk_alloc_rec_p4),
    .alloc_plan   (pipe_trk_alloc_plan_p4),
    .spare_free   (pipe_trk_spare_free_p4),
    .bank_valid   (pipe_dat_req_valid_p4),
    .bank_req     (pipe_dat_req_p4),
    .credit_valid (pipe_arb_credit_valid_p4),
    .credit_egress(pipe_arb_credit_egress_p4),
    .credit_bankq (pipe_arb_credit_bankq_p4),
    .err_valid    (pipe_reg_err_valid_p4),
    .err          (pipe_reg_err_p4),
    .err_cnt      (pipe_reg_err_cnt_p4),
    .lrn_valid    (dec_lrn_valid),
    .lrn          (dec_lrn),
    .llc_next     (dec_llc_next),
    .sf_next      (dec_sf_next),
    .llc_mark_next(dec_llc_mark),
    .sf_mark_next (dec_sf_mark),
    .pointer_move (dec_pointer_move),
    .pointer_next (dec_pointer_next),
    .flush_active (maint_pipe_flush_active),
    .llc_busy     (p4_llc_busy_q),
    .sf_busy      (p4_sf_busy_q),
    .reclaim_evict(p4_reclaim_evict),
    .maint_valid  (dec_maint_valid),
    .maint_result (dec_maint)
  );

  assign p4_llc_after = dec_llc_next;

  // Set/way outcome back to the maintenance engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_maint_valid_p5 <= 1'b0;
    end else begin
      pipe_maint_valid_p5 <= p4_valid_q && dec_maint_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q && dec_maint_valid) begin
      pipe_maint_p5 <= dec_maint;
    end
  end

  assign pipe_trk_upd_id_p4        = p4_op_q.trk;
  assign pipe_trk_alloc_id_p4      = p4_op_q.spare_wbb;
  assign pipe_trk_spare_free_id_p4 = p4_op_q.spare_wbb;
  assign pipe_io_line_p4           = p4_op_q.line;
  assign pipe_arb_credit_bank_p4   = nb_bank_of(p4_op_q.line);

  // SF rotating pointers
  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_pointer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sf_pointer_q[bank] <= '0;
      end else if (dec_pointer_move && (nb_bank_of(p4_op_q.line) == nb_bank_t'(bank))) begin
        sf_pointer_q[bank] <= dec_pointer_next;
      end
    end
  end

  // Learning event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_lrn_evt_valid_p5 <= 1'b0;
      pipe_lrn_evt_p5       <= '0;
    end else begin
      pipe_lrn_evt_valid_p5 <= p4_valid_q && dec_lrn_valid;
      if (p4_valid_q && dec_lrn_valid) begin
        pipe_lrn_evt_p5 <= dec_lrn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P5: row write with fresh check bits
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q) begin
      p5_bank_q     <= nb_bank_of(p4_op_q.line);
      p5_set_q      <= p4_set;
      p5_llc_row_q  <= llc_row_of(p4_op_q.line);
      p5_sf_row_q   <= sf_row_of(p4_op_q.line);
      p5_llc_q      <= dec_llc_next;
      p5_sf_q       <= dec_sf_next;
      p5_llc_mark_q <= dec_llc_mark;
      p5_sf_mark_q  <= dec_sf_mark;
    end
  end

  for (genvar way = 0; way < NB_LLC_WAYS; way++) begin : g_llc_enc
    assign p5_llc_bits[way*NB_LLC_WAY_BITS+:NB_LLC_WAY_BITS] = {
      nb_llc_check(p5_llc_q[way]), p5_llc_q[way]
    };
  end
  assign p5_llc_bits[LlcMarkLsb+:NB_MARK_COPIES] = {NB_MARK_COPIES{p5_llc_mark_q}};

  for (genvar way = 0; way < NB_SF_WAYS; way++) begin : g_sf_enc
    assign p5_sf_bits[way*NB_SF_WAY_BITS+:NB_SF_WAY_BITS] = {
      nb_sf_check(p5_sf_q[way]), p5_sf_q[way]
    };
  end
  assign p5_sf_bits[SfMarkLsb+:NB_MARK_COPIES] = {NB_MARK_COPIES{p5_sf_mark_q}};

endmodule
