// APB register block: identification, status, interrupts, error log, caps,
// maintenance commands and partitions
//
// Every access completes in its first access phase. Error events from the
// units are counted per kind, the first one since the last clear is kept with
// its location, and each kind raises its interrupt status bit. Maintenance
// commands are checked here and handed to the engine, which reports busy and
// done back into NB_STATUS.

module nb_regs
  import nb_pkg::*;
  import nb_ecc_pkg::*;
  import nb_tag_pkg::*;
  import nb_maint_pkg::*;
#(
  parameter int unsigned LLC_SETS = NB_LLC_SETS_FULL
) (
  input  logic clk,
  input  logic rst_n,
  input  logic rst_live,

  // APB
  input  logic                     apb_slice_psel,
  input  logic                     apb_slice_penable,
  input  logic                     apb_slice_pwrite,
  input  logic [NB_APB_ADDR_W-1:0] apb_slice_paddr,
  input  logic [31:0]              apb_slice_pwdata,
  input  logic [3:0]               apb_slice_pstrb,
  output logic [31:0]              slice_apb_prdata,
  output logic                     slice_apb_pready,
  output logic                     slice_apb_pslverr,

  output logic slice_irq,

  // Status
  input  logic pipe_all_init_done,

  // Error events
  input  logic             pipe_reg_err_valid_p4,
  input  nb_err_evt_t      pipe_reg_err_p4,
  input  nb_tag_err_cnt_t  pipe_reg_err_cnt_p4,
  input  logic             dat_reg_err_valid   [NB_BANKS],
  input  nb_err_evt_t      dat_reg_err         [NB_BANKS],
  input  nb_ecc_word_cnt_t dat_reg_err_ce_words[NB_BANKS],
  input  nb_ecc_word_cnt_t dat_reg_err_ue_words[NB_BANKS],
  input  logic        mem_reg_err_valid[NB_MEM_ERR_SOURCES],
  input  nb_err_evt_t mem_reg_err      [NB_MEM_ERR_SOURCES],
  input  logic        trk_reg_err_valid[NB_TRK_ERR_SOURCES],
  input  nb_err_evt_t trk_reg_err      [NB_TRK_ERR_SOURCES],
  input  logic        ing_reg_err_valid[NB_ING_ERR_SOURCES],
  input  nb_err_evt_t ing_reg_err      [NB_ING_ERR_SOURCES],
  input  logic        io_reg_err_valid [NB_IO_ERR_SOURCES],
  input  nb_err_evt_t io_reg_err       [NB_IO_ERR_SOURCES],

  // Learning and statistics block
  input logic        learn_reg_hit,
  input logic [31:0] learn_reg_rdata,

  // Configuration
  output logic [5:0] reg_mem_rd_cap,
  output logic [5:0] reg_mem_wr_cap,
  output logic [5:0] reg_io_cap,
  output logic [5:0] reg_maint_mshr_cap,

  // Partitions
  output nb_way_mask_t   reg_part_mask [NB_PARTS],
  output nb_part_count_t reg_part_limit[NB_PARTS],
  input  nb_part_count_t part_reg_occ  [NB_PARTS],

  // Maintenance engine and scrubber
  output logic          reg_maint_cmd_valid,
  output nb_maint_cmd_t reg_maint_cmd,
  output logic          reg_maint_reclaim_valid,
  output nb_part_mask_t reg_maint_reclaim_part,
  output logic          reg_maint_damage_clear,
  input  logic          maint_reg_cmd_busy,
  input  logic          maint_reg_flush_busy,
  input  logic          maint_reg_reclaim_busy,
  input  logic          maint_reg_damage_busy,
  input  logic          maint_reg_cmd_done,
  input  logic          maint_reg_flush_done,
  input  logic          maint_reg_reclaim_done,
  output logic          reg_scrub_enable,
  output logic [15:0]   reg_scrub_interval
);

  // Register offsets
  localparam logic [NB_APB_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [NB_APB_ADDR_W-1:0] AddrVersion = 12'h004;
  localparam logic [NB_APB_ADDR_W-1:0] AddrConfig0 = 12'h008;
  localparam logic [NB_APB_ADDR_W-1:0] AddrConfig1 = 12'h00C;
  localparam logic [NB_APB_ADDR_W-1:0] AddrStatus = 12'h010;
  localparam logic [NB_APB_ADDR_W-1:0] AddrIrqStatus = 12'h014;
  localparam logic [NB_APB_ADDR_W-1:0] AddrIrqEnable = 12'h018;
  localparam logic [NB_APB_ADDR_W-1:0] AddrErrFirst = 12'h200;
  localparam logic [NB_APB_ADDR_W-1:0] AddrErrLast = 12'h224;
  localparam logic [NB_APB_ADDR_W-1:0] AddrErrCtrl = 12'h230;
  localparam logic [NB_APB_ADDR_W-1:0] AddrErrInfo = 12'h234;
  localparam logic [NB_APB_ADDR_W-1:0] AddrErrAddrLo = 12'h238;
  localparam logic [NB_APB_ADDR_W-1:0] AddrErrAddrHi = 12'h23C;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMemCaps = 12'h300;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMshrCaps = 12'h304;
  localparam logic [NB_APB_ADDR_W-1:0] AddrScrubCtrl = 12'h308;

  localparam logic [NB_APB_ADDR_W-1:0] AddrMaintCmd = 12'h400;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMaintStartLo = 12'h404;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMaintStartHi = 12'h408;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMaintEndLo = 12'h40C;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMaintEndHi = 12'h410;
  localparam logic [NB_APB_ADDR_W-1:0] AddrMaintSetway = 12'h414;

  localparam logic [31:0] IdValue = 32'h4E42_4C43;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned ErrKinds = 10;
  localparam int unsigned IrqBits = 11;
  localparam logic [IrqBits-1:0] IrqDefined = 11'h77F;
  localparam int unsigned MemSource = NB_BANKS + 1;
  localparam int unsigned TrkSource = MemSource + NB_MEM_ERR_SOURCES;
  localparam int unsigned IngSource = TrkSource + NB_TRK_ERR_SOURCES;
  localparam int unsigned IoSource = IngSource + NB_ING_ERR_SOURCES;
  localparam int unsigned Sources = IoSource + NB_IO_ERR_SOURCES;
  localparam logic [NB_APB_ADDR_W-1:0] AddrDamageStatus = 12'h240;
  localparam logic [NB_APB_ADDR_W-1:0] AddrDamageCount = 12'h244;
  localparam logic [NB_APB_ADDR_W-1:0] AddrDamageCtrl = 12'h248;

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  // No access completes while the slice is in reset. rst_live is a copy of
  // the synchronized reset that drives no clear, so an access in the first
  // cycle after the end of reset takes effect, and the clear net stays out of
  // the logic.
  logic                     access;
  logic                     write_access;
  logic                     read_access;
  logic [NB_APB_ADDR_W-1:0] addr;
  logic [31:0]              byte_mask;

  assign access       = apb_slice_psel && apb_slice_penable && rst_live;
  assign write_access = access && apb_slice_pwrite;
  assign read_access  = access && !apb_slice_pwrite;
  assign addr         = apb_slice_paddr;

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_mask
    assign byte_mask[8*byte_index+:8] = {8{apb_slice_pstrb[byte_index]}};
  end

  assign slice_apb_pready = rst_live;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  logic        source_valid[Sources];
  nb_err_evt_t source_event[Sources];

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank_source
    assign source_valid[bank] = dat_reg_err_valid[bank];
    assign source_event[bank] = dat_reg_err[bank];
  end
  assign source_valid[NB_BANKS]     = pipe_reg_err_valid_p4;
  assign source_event[NB_BANKS]     = pipe_reg_err_p4;
  for (genvar index = 0; index < NB_MEM_ERR_SOURCES; index++) begin : g_mem_source
    assign source_valid[MemSource + index] = mem_reg_err_valid[index];
    assign source_event[MemSource + index] = mem_reg_err[index];
  end
  for (genvar index = 0; index < NB_TRK_ERR_SOURCES; index++) begin : g_trk_source
    assign source_valid[TrkSource + index] = trk_reg_err_valid[index];
    assign source_event[TrkSource + index] = trk_reg_err[index];
  end
  for (genvar index = 0; index < NB_ING_ERR_SOURCES; index++) begin : g_ing_source
    assign source_valid[IngSource + index] = ing_reg_err_valid[index];
    assign source_event[IngSource + index] = ing_reg_err[index];
  end
  for (genvar index = 0; index < NB_IO_ERR_SOURCES; index++) begin : g_io_source
    assign source_valid[IoSource + index] = io_reg_err_valid[index];
    assign source_event[IoSource + index] = io_reg_err[index];
  end

  // Counts per kind this cycle. Data errors count words and tag and SF errors
  // count ways, so those come from the units' own counts, not from events.
  // Every other source adds one, also when several fire in one cycle.
  logic [7:0] kind_hits[ErrKinds];

  always_comb begin
    for (int kind = 0; kind < ErrKinds; kind++) begin
      kind_hits[kind] = '0;
      for (int source = MemSource; source < Sources; source++) begin
        if (source_valid[source] && (source_event[source].kind == nb_err_kind_e'(kind))) begin
          kind_hits[kind] = kind_hits[kind] + 8'd1;
        end
      end
    end
    for (int bank = 0; bank < NB_BANKS; bank++) begin
      if (dat_reg_err_valid[bank]) begin
        kind_hits[NB_ERR_DATA_CE] = kind_hits[NB_ERR_DATA_CE] + 8'(dat_reg_err_ce_words[bank]);
        kind_hits[NB_ERR_DATA_UE] = kind_hits[NB_ERR_DATA_UE] + 8'(dat_reg_err_ue_words[bank]);
      end
    end
    // The pipe's counts are meaningful only with its event valid
    if (pipe_reg_err_valid_p4) begin
      kind_hits[NB_ERR_TAG_CE] = 8'(pipe_reg_err_cnt_p4.tag_ce);
      kind_hits[NB_ERR_TAG_UE] = 8'(pipe_reg_err_cnt_p4.tag_ue);
      kind_hits[NB_ERR_SF_CE]  = 8'(pipe_reg_err_cnt_p4.sf_ce);
      kind_hits[NB_ERR_SF_UE]  = 8'(pipe_reg_err_cnt_p4.sf_ue);
    end
  end

  // First event of the cycle: the lowest kind code, then the lowest source.
  // We find the kind first and then the source, which takes a few gate
  // levels instead of a compare chain through every source.
  logic [ErrKinds-1:0] kind_seen;
  nb_err_kind_e        first_kind;
  logic [Sources-1:0]  kind_match;
  logic [Sources-1:0]  first_pick;
  logic                any_event;
  nb_err_evt_t         first_event;

  always_comb begin
    for (int kind = 0; kind < ErrKinds; kind++) begin
      kind_seen[kind] = 1'b0;
      for (int source = 0; source < Sources; source++) begin
        kind_seen[kind] = kind_seen[kind] ||
                          (source_valid[source] && (source_event[source].kind == nb_err_kind_e'(kind)));
      end
    end
  end

  always_comb begin
    first_kind = NB_ERR_IO;
    for (int kind = ErrKinds - 1; kind >= 0; kind--) begin
      if (kind_seen[kind]) first_kind = nb_err_kind_e'(kind);
    end
  end

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      kind_match[source] = source_valid[source] && (source_event[source].kind == first_kind);
    end
    first_pick = kind_match & ~(kind_match - Sources'(1));
  end

  always_comb begin
    any_event   = kind_match != '0;
    first_event = '0;
    for (int source = 0; source < Sources; source++) begin
      first_event = first_event | (first_pick[source] ? source_event[source] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [31:0]        err_count_q[ErrKinds];
  logic               first_valid_q;
  nb_err_evt_t        first_event_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_set;
  logic [31:0]        mshr_caps_q;
  logic [31:0]        scrub_ctrl_q;
  logic [5:0]         read_cap_q;
  logic [5:0]         write_cap_q;
  logic               err_clear_first;
  logic               err_clear_counts;

  assign err_clear_first  = write_access && (addr == AddrErrCtrl) &&
                            apb_slice_pstrb[0] && apb_slice_pwdata[0];
  assign err_clear_counts = write_access && (addr == AddrErrCtrl) &&
                            apb_slice_pstrb[0] && apb_slice_pwdata[1];

  // Counters
  for (genvar kind = 0; kind < ErrKinds; kind++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_count_q[kind] <= '0;
      end else if (err_clear_counts) begin
        err_count_q[kind] <= '0;
      end else if (kind_hits[kind] != '0) begin
        err_count_q[kind] <= (err_count_q[kind] > ~32'(kind_hits[kind])) ? '1 :
                             err_count_q[kind] + 32'(kind_hits[kind]);
      end
    end
  end

  // First-error record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_event_q <= '0;
    end else if (err_clear_first) begin
      first_valid_q <= 1'b0;
      first_event_q <= '0;
    end else if (any_event && !first_valid_q) begin
      first_valid_q <= 1'b1;
      first_event_q <= first_event;
    end
  end

  // Damaged-mark status. The write that starts a clear zeroes it, because a
  // mark set behind the clear walk stays in the array and must stay reported.
  // A mark set in the cycle of that write counts after the zeroing.
  logic        llc_mark_set;
  logic        sf_mark_set;
  logic        llc_marked_q;
  logic        sf_marked_q;
  logic [15:0] llc_mark_count_q;
  logic [15:0] sf_mark_count_q;

  assign llc_mark_set = pipe_reg_err_valid_p4 && pipe_reg_err_cnt_p4.llc_mark_set;
  assign sf_mark_set  = pipe_reg_err_valid_p4 && pipe_reg_err_cnt_p4.sf_mark_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llc_marked_q     <= 1'b0;
      sf_marked_q      <= 1'b0;
      llc_mark_count_q <= '0;
      sf_mark_count_q  <= '0;
    end else if (reg_maint_damage_clear) begin
      llc_marked_q     <= llc_mark_set;
      sf_marked_q      <= sf_mark_set;
      llc_mark_count_q <= 16'(llc_mark_set);
      sf_mark_count_q  <= 16'(sf_mark_set);
    end else begin
      if (llc_mark_set) begin
        llc_marked_q <= 1'b1;
        if (llc_mark_count_q != 16'hFFFF) llc_mark_count_q <= llc_mark_count_q + 16'd1;
      end
      if (sf_mark_set) begin
        sf_marked_q <= 1'b1;
        if (sf_mark_count_q != 16'hFFFF) sf_mark_count_q <= sf_mark_count_q + 16'd1;
      end
    end
  end

  // Interrupt events
  always_comb begin
    irq_set     = '0;
    irq_set[0]  = kind_hits[NB_ERR_DATA_UE] != '0;
    irq_set[1]  = kind_hits[NB_ERR_TAG_UE] != '0;
    irq_set[2]  = kind_hits[NB_ERR_SF_UE] != '0;
    irq_set[3]  = kind_hits[NB_ERR_AXI_READ] != '0;
    irq_set[4]  = kind_hits[NB_ERR_AXI_WRITE] != '0;
    irq_set[5]  = kind_hits[NB_ERR_PROTOCOL] != '0;
    irq_set[6]  = kind_hits[NB_ERR_IO] != '0;
    irq_set[8]  = maint_reg_cmd_done;
    irq_set[9]  = maint_reg_flush_done;
    irq_set[10] = maint_reg_reclaim_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (write_access && (addr == AddrIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~(apb_slice_pwdata[IrqBits-1:0] &
                                          byte_mask[IrqBits-1:0])) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (write_access && (addr == AddrIrqEnable)) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[IrqBits-1:0]) |
                        (apb_slice_pwdata[IrqBits-1:0] & byte_mask[IrqBits-1:0] & IrqDefined);
      end
    end
  end

  assign slice_irq = |(irq_status_q & irq_enable_q);

  // Clamp helpers
  function automatic logic [5:0] clamp_cap(logic [5:0] value, logic [5:0] high);
    if (value == '0) return 6'd1;
    if (value > high) return high;
    return value;
  endfunction

  // Control registers
  logic [15:0] scrub_interval_new;

  assign scrub_interval_new = (scrub_ctrl_q[31:16] & ~byte_mask[31:16]) |
                              (apb_slice_pwdata[31:16] & byte_mask[31:16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cap_q   <= 6'd48;
      write_cap_q  <= 6'd48;
      mshr_caps_q  <= 32'h0000_0408;
      scrub_ctrl_q <= 32'h0400_0000;
    end else if (write_access) begin
      if (addr == AddrMemCaps) begin
        if (apb_slice_pstrb[0]) read_cap_q <= clamp_cap(apb_slice_pwdata[5:0], 6'd48);
        if (apb_slice_pstrb[1]) write_cap_q <= clamp_cap(apb_slice_pwdata[13:8], 6'd48);
      end
      if (addr == AddrMshrCaps) begin
        if (apb_slice_pstrb[0]) mshr_caps_q[5:0] <= clamp_cap(apb_slice_pwdata[5:0], 6'd32);
        if (apb_slice_pstrb[1]) mshr_caps_q[13:8] <= clamp_cap(apb_slice_pwdata[13:8], 6'd32);
      end
      if (addr == AddrScrubCtrl) begin
        if (apb_slice_pstrb[0]) scrub_ctrl_q[0] <= apb_slice_pwdata[0];
        if (apb_slice_pstrb[3:2] != '0) begin
          scrub_ctrl_q[31:16] <= (scrub_interval_new < 16'd16) ? 16'd16 : scrub_interval_new;
        end
      end
    end
  end

  // Partition masks and limits, and maintenance operands. A write that
  // clears a mask bit or lowers a limit asks for a reclaim walk.
  nb_way_mask_t   part_mask_q [NB_PARTS];
  nb_part_count_t part_limit_q[NB_PARTS];
  nb_part_mask_t  reclaim_ask;
  logic [31:0] maint_start_lo_q;
  logic [15:0] maint_start_hi_q;
  logic [31:0] maint_end_lo_q;
  logic [15:0] maint_end_hi_q;
  logic [31:0] maint_setway_q;

  for (genvar part = 0; part < NB_PARTS; part++) begin : g_part
    logic           mask_write;
    logic           limit_write;
    nb_way_mask_t   mask_new;
    nb_part_count_t limit_new;
    assign mask_write  = write_access && (addr == 12'h500 + 12'(16 * part));
    assign limit_write = write_access && (addr == 12'h504 + 12'(16 * part));
    assign mask_new    = (part_mask_q[part] & ~byte_mask[15:0]) |
                         (apb_slice_pwdata[15:0] & byte_mask[15:0]);
    assign limit_new   = (part_limit_q[part] & ~byte_mask[15:0]) |
                         (apb_slice_pwdata[15:0] & byte_mask[15:0]);
    assign reclaim_ask[part] = (mask_write && ((part_mask_q[part] & ~mask_new) != '0)) ||
                               (limit_write && (limit_new < part_limit_q[part]));
    assign reg_part_mask[part]  = part_mask_q[part];
    assign reg_part_limit[part] = part_limit_q[part];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_mask_q[part]  <= 16'hFFFF;
        part_limit_q[part] <= 16'hFFFF;
      end else begin
        if (mask_write) begin
          part_mask_q[part] <= mask_new;
        end
        if (limit_write) begin
          part_limit_q[part] <= limit_new;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_start_lo_q <= '0;
      maint_start_hi_q <= '0;
      maint_end_lo_q   <= '0;
      maint_end_hi_q   <= '0;
      maint_setway_q   <= '0;
    end else if (write_access) begin
      if (addr == AddrMaintStartLo) begin
        maint_start_lo_q <= ((maint_start_lo_q & ~byte_mask) | (apb_slice_pwdata & byte_mask)) &
                            32'hFFFF_FFC0;
      end
      if (addr == AddrMaintStartHi) begin
        maint_start_hi_q <= (maint_start_hi_q & ~byte_mask[15:0]) |
                            (apb_slice_pwdata[15:0] & byte_mask[15:0]);
      end
      if (addr == AddrMaintEndLo) begin
        maint_end_lo_q <= ((maint_end_lo_q & ~byte_mask) | (apb_slice_pwdata & byte_mask)) &
                          32'hFFFF_FFC0;
      end
      if (addr == AddrMaintEndHi) begin
        maint_end_hi_q <= (maint_end_hi_q & ~byte_mask[15:0]) |
                          (apb_slice_pwdata[15:0] & byte_mask[15:0]);
      end
      if (addr == AddrMaintSetway) begin
        maint_setway_q <= ((maint_setway_q & ~byte_mask) | (apb_slice_pwdata & byte_mask)) &
                          32'h000F_07FF;
      end
    end
  end

  assign reg_mem_rd_cap = read_cap_q;
  assign reg_mem_wr_cap = write_cap_q;
  assign reg_io_cap = mshr_caps_q[5:0];
  assign reg_maint_mshr_cap = mshr_caps_q[13:8];
  assign reg_scrub_enable = scrub_ctrl_q[0];
  assign reg_scrub_interval = scrub_ctrl_q[31:16];

  assign reg_maint_reclaim_valid = reclaim_ask != '0;
  assign reg_maint_reclaim_part  = reclaim_ask;
  assign reg_maint_damage_clear  = write_access && (addr == AddrDamageCtrl) &&
                                   apb_slice_pstrb[0] && apb_slice_pwdata[0];

  // ---------------------------------------------------------------------------
  // Maintenance commands and status
  // ---------------------------------------------------------------------------

  nb_maint_cmd_e cmd_op;
  logic          cmd_write;
  logic          cmd_setway;
  logic          cmd_ok;
  logic          flush_done_q;
  logic          reclaim_done_q;
  logic          maint_done_q;
  logic          maint_rejected_q;

  assign cmd_op     = nb_maint_cmd_e'(apb_slice_pwdata[2:0]);
  assign cmd_write  = write_access && (addr == AddrMaintCmd) && apb_slice_pstrb[0];
  assign cmd_setway = (cmd_op == NB_CMD_SETWAY_CLEAN) || (cmd_op == NB_CMD_SETWAY_CLEAN_INVAL);
  assign cmd_ok     = (cmd_op >= NB_CMD_RANGE_CLEAN) && (cmd_op <= NB_CMD_FULL_FLUSH) &&
                      !maint_reg_cmd_busy && !maint_reg_flush_busy &&
                      (!cmd_setway || (32'(maint_setway_q[10:0]) < LLC_SETS));

  assign reg_maint_cmd_valid = cmd_write && cmd_ok;

  always_comb begin
    reg_maint_cmd       = '0;
    reg_maint_cmd.op    = cmd_op;
    reg_maint_cmd.start = {maint_start_hi_q, maint_start_lo_q[31:6]};
    reg_maint_cmd.last  = {maint_end_hi_q, maint_end_lo_q[31:6]};
    reg_maint_cmd.set   = maint_setway_q[10:0];
    reg_maint_cmd.way   = maint_setway_q[19:16];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q     <= 1'b0;
      reclaim_done_q   <= 1'b0;
      maint_done_q     <= 1'b0;
      maint_rejected_q <= 1'b0;
    end else begin
      if (cmd_write && !cmd_ok) begin
        maint_rejected_q <= 1'b1;
      end else if (reg_maint_cmd_valid) begin
        maint_rejected_q <= 1'b0;
      end

      if (reg_maint_cmd_valid) maint_done_q <= 1'b0;
      else if (maint_reg_cmd_done) maint_done_q <= 1'b1;

      if (reg_maint_cmd_valid && (cmd_op == NB_CMD_FULL_FLUSH)) flush_done_q <= 1'b0;
      else if (maint_reg_flush_done) flush_done_q <= 1'b1;

      if (reg_maint_reclaim_valid) reclaim_done_q <= 1'b0;
      else if (maint_reg_reclaim_done) reclaim_done_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------

  logic [31:0] read_data;
  logic        read_hit;
  logic [31:0] status_word;
  logic [47:6] first_addr;

  assign status_word = {
    24'd0,
    maint_rejected_q,
    maint_done_q,
    maint_reg_cmd_busy,
    reclaim_done_q,
    maint_reg_reclaim_busy,
    flush_done_q,
    maint_reg_flush_busy,
    pipe_all_init_done
  };
  assign first_addr  = first_event_q.line;

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    case (addr)
      AddrId:        read_data = IdValue;
      AddrVersion:   read_data = VersionValue;
      AddrConfig0:   read_data = {8'(NB_SF_WAYS), 8'(NB_LLC_WAYS), 16'(LLC_SETS)};
      AddrConfig1:   read_data = {8'(NB_WBBS), 8'(NB_MSHRS), 16'(2 * LLC_SETS)};
      AddrStatus:    read_data = status_word;
      AddrIrqStatus: read_data = 32'(irq_status_q);
      AddrIrqEnable: read_data = 32'(irq_enable_q);
      AddrErrInfo: begin
        read_data[3:0]   = first_event_q.kind;
        read_data[7:4]   = first_event_q.way;
        read_data[9:8]   = first_event_q.bank;
        read_data[19:10] = first_event_q.row;
        read_data[30]    = first_valid_q && first_event_q.addr_valid;
        read_data[31]    = first_valid_q;
      end
      AddrErrAddrLo: read_data = {first_addr[31:6], 6'd0};
      AddrErrAddrHi: read_data = {16'd0, first_addr[47:32]};
      AddrMemCaps:   read_data = {18'd0, write_cap_q, 2'd0, read_cap_q};
      AddrMshrCaps:  read_data = mshr_caps_q;
      AddrScrubCtrl: read_data = scrub_ctrl_q;
      AddrErrCtrl:   read_data = '0;
      AddrDamageStatus: read_data = {29'd0, maint_reg_damage_busy, sf_marked_q, llc_marked_q};
      AddrDamageCtrl:   read_data = '0;
      AddrMaintCmd:     read_data = '0;
      AddrDamageCount:  read_data = {sf_mark_count_q, llc_mark_count_q};
      AddrMaintStartLo: read_data = maint_start_lo_q;
      AddrMaintStartHi: read_data = {16'd0, maint_start_hi_q};
      AddrMaintEndLo:   read_data = maint_end_lo_q;
      AddrMaintEndHi:   read_data = {16'd0, maint_end_hi_q};
      AddrMaintSetway:  read_data = maint_setway_q;
      default: begin
        if ((addr >= AddrErrFirst) && (addr <= AddrErrLast) && (addr[1:0] == 2'd0)) begin
          read_data = err_count_q[addr[5:2]];
        end else if ((addr[11:8] == 4'h5) && (addr[3:0] == 4'h0)) begin
          read_data = {16'd0, part_mask_q[addr[7:4]]};
        end else if ((addr[11:8] == 4'h5) && (addr[3:0] == 4'h4)) begin
          read_data = {16'd0, part_limit_q[addr[7:4]]};
        end else if ((addr[11:8] == 4'h5) && (addr[3:0] == 4'h8)) begin
          read_data = {16'd0, part_reg_occ[addr[7:4]]};
        end else if ((addr[11:8] == 4'h1) || (addr[11:8] == 4'h6)) begin
          // Learning block, registered in the setup phase
          read_hit  = learn_reg_hit;
          read_data = learn_reg_rdata;
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  assign slice_apb_prdata  = (read_access && read_hit) ? read_data : '0;
  assign slice_apb_pslverr = access && !read_hit;

endmodule
