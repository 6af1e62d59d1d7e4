// Shared parameters, message formats and unit interfaces of the slice

package nb_pkg;

  // Geometry
  localparam int unsigned NB_ADDR_W = 48;
  localparam int unsigned NB_LINE_OFFSET_W = 6;
  localparam int unsigned NB_LINE_ADDR_W = NB_ADDR_W - NB_LINE_OFFSET_W;
  localparam int unsigned NB_DATA_W = 256;
  localparam int unsigned NB_STRB_W = NB_DATA_W / 8;
  localparam int unsigned NB_BEATS = 2;
  localparam int unsigned NB_WORDS_PER_BEAT = NB_DATA_W / 64;

  localparam int unsigned NB_CORES = 16;
  localparam int unsigned NB_CORE_W = 4;
  localparam int unsigned NB_TXN_W = 6;
  localparam int unsigned NB_CLASS_W = 3;
  localparam int unsigned NB_PARTS = 16;
  localparam int unsigned NB_PART_W = 4;

  localparam int unsigned NB_BANKS = 4;
  localparam int unsigned NB_BANK_W = 2;
  localparam int unsigned NB_LLC_WAYS = 16;
  localparam int unsigned NB_LLC_WAY_W = 4;
  localparam int unsigned NB_SF_WAYS = 12;
  localparam int unsigned NB_SF_WAY_W = 4;
  localparam int unsigned NB_RRPV_W = 2;

  // The two build sizes differ only in these set counts. The SF always has
  // twice as many sets as the LLC, so the SF set index contains the LLC one.
  localparam int unsigned NB_LLC_SETS_FULL = 2048;
  localparam int unsigned NB_LLC_SETS_PNR = 256;

  // Index fields are sized for the full build. Tags are sized for the pnr
  // build and kept in both, because the few extra bits fit the tag macros.
  localparam int unsigned NB_LLC_SET_W = 11;
  localparam int unsigned NB_SF_SET_W = 12;
  localparam int unsigned NB_LLC_ROW_W = NB_LLC_SET_W - NB_BANK_W;
  localparam int unsigned NB_SF_ROW_W = NB_SF_SET_W - NB_BANK_W;
  localparam int unsigned NB_LLC_TAG_LSB = 8;
  localparam int unsigned NB_SF_TAG_LSB = 9;
  localparam int unsigned NB_LLC_TAG_W = NB_LINE_ADDR_W - NB_LLC_TAG_LSB;
  localparam int unsigned NB_SF_TAG_W = NB_LINE_ADDR_W - NB_SF_TAG_LSB;
  localparam int unsigned NB_DATA_ROW_W = NB_LLC_ROW_W + NB_LLC_WAY_W + 1;

  // Trackers: MSHRs are 0 to 47, write-back buffers 48 to 79
`ifdef NB_FORMAL_TRACKERS
  // Proof size only: two MSHRs and two WBBs, with one WBB held back from
  // write-back intake as the four are at the product size. IDs keep their
  // product width.
  localparam int unsigned NB_MSHRS = 2;
  localparam int unsigned NB_WBBS = 2;
  localparam int unsigned NB_WBB_RESERVE = 1;
`elsif NB_LAYOUT_TRACKERS
  // Layout size of the tracker-sized units of syn/units.txt, never simulated
  localparam int unsigned NB_MSHRS = 8;
  localparam int unsigned NB_WBBS = 8;
  localparam int unsigned NB_WBB_RESERVE = 4;
`else
  localparam int unsigned NB_MSHRS = 48;
  localparam int unsigned NB_WBBS = 32;
  localparam int unsigned NB_WBB_RESERVE = 4;
`endif
  localparam int unsigned NB_TRACKERS = NB_MSHRS + NB_WBBS;
  localparam int unsigned NB_TRK_W = 7;
  localparam int unsigned NB_MSHR_W = 6;
  localparam int unsigned NB_SNOOP_CNT_W = 5;

  // AXI
  localparam int unsigned NB_MEM_ID_W = 6;
  localparam int unsigned NB_WPT_ENTRIES = 48;
  localparam int unsigned NB_IO_ID_W = 8;
  localparam int unsigned NB_IO_AWUSER_W = 1 + NB_PART_W;
  localparam int unsigned NB_APB_ADDR_W = 12;

  // Learning
  localparam int unsigned NB_CLASSES = 5;
  localparam int unsigned NB_LEARN_CNT_W = 8;
  localparam int unsigned NB_SAMPLE_EVICT_W = 7;
  localparam int unsigned NB_VERDICT_W = 4 * NB_CORES;

  typedef logic [NB_LINE_ADDR_W-1:0] nb_line_addr_t;
  typedef logic [NB_ADDR_W-1:0] nb_addr_t;
  typedef logic [NB_DATA_W-1:0] nb_data_t;
  typedef logic [NB_CORE_W-1:0] nb_core_t;
  typedef logic [NB_TXN_W-1:0] nb_txn_t;
  typedef logic [NB_TRK_W-1:0] nb_trk_t;
  typedef logic [NB_PART_W-1:0] nb_part_t;
  typedef logic [NB_CORES-1:0] nb_core_mask_t;
  typedef logic [NB_LLC_SET_W-1:0] nb_llc_set_t;
  typedef logic [NB_SF_SET_W-1:0] nb_sf_set_t;
  typedef logic [NB_LLC_WAY_W-1:0] nb_llc_way_t;
  typedef logic [NB_SF_WAY_W-1:0] nb_sf_way_t;
  typedef logic [NB_BANK_W-1:0] nb_bank_t;

  // Upstream message encodings
  typedef enum logic [2:0] {
    NB_REQ_READ_SHARED = 3'd0,
    NB_REQ_READ_UNIQUE = 3'd1,
    NB_REQ_UPGRADE     = 3'd2,
    NB_REQ_ATOMIC      = 3'd3
  } nb_req_op_e;

  typedef enum logic [2:0] {
    NB_AMO_ADD  = 3'd0,
    NB_AMO_SWAP = 3'd1,
    NB_AMO_CAS  = 3'd2,
    NB_AMO_SMIN = 3'd3,
    NB_AMO_SMAX = 3'd4,
    NB_AMO_UMIN = 3'd5,
    NB_AMO_UMAX = 3'd6
  } nb_amo_op_e;

  typedef enum logic {
    NB_WB_WRITE_BACK   = 1'b0,
    NB_WB_EVICT_NOTICE = 1'b1
  } nb_wb_op_e;

  typedef enum logic {
    NB_SNP_SHARED     = 1'b0,
    NB_SNP_INVALIDATE = 1'b1
  } nb_snp_op_e;

  typedef enum logic [1:0] {
    NB_RSP_WB_ACK        = 2'd0,
    NB_RSP_UPGRADE_GRANT = 2'd1,
    NB_RSP_ERROR         = 2'd2
  } nb_rsp_op_e;

  typedef enum logic {
    NB_DAT_READ   = 1'b0,
    NB_DAT_ATOMIC = 1'b1
  } nb_dat_op_e;

  typedef enum logic [1:0] {
    NB_MESI_I = 2'd0,
    NB_MESI_S = 2'd1,
    NB_MESI_E = 2'd2,
    NB_MESI_M = 2'd3
  } nb_mesi_e;

  typedef enum logic [2:0] {
    NB_CLASS_C0 = 3'd0,
    NB_CLASS_C1 = 3'd1,
    NB_CLASS_C2 = 3'd2,
    NB_CLASS_C3 = 3'd3,
    NB_CLASS_C4 = 3'd4
  } nb_class_e;

  // REQ: L2 to slice, one flit
  typedef struct packed {
    nb_core_t   core;
    nb_txn_t    txn;
    nb_req_op_e op;
    nb_addr_t   addr;
    nb_part_t   part;
    nb_amo_op_e amo_op;
    logic       amo_dword;
    logic [63:0] amo_operand;
    logic [63:0] amo_compare;
  } nb_req_msg_t;

  // WB: L2 to slice, two flits for WriteBack, one for EvictNotice
  typedef struct packed {
    nb_core_t      core;
    nb_txn_t       txn;
    nb_wb_op_e     op;
    nb_line_addr_t line;
    logic          dirty;
    nb_class_e     cls;
    logic          dead;
    nb_part_t      part;
    nb_data_t      data;
    logic          poison;
    logic          last;
  } nb_wb_msg_t;

  // SNPRSP: L2 to slice, two flits with data, one without
  typedef struct packed {
    nb_core_t core;
    nb_trk_t  trk;
    logic     final_shared;
    logic     has_data;
    logic     dirty;
    nb_data_t data;
    logic     poison;
    logic     last;
  } nb_snprsp_msg_t;

  // ACK: L2 to slice
  typedef struct packed {
    nb_core_t core;
    nb_trk_t  trk;
  } nb_ack_msg_t;

  // SNP: slice to L2
  typedef struct packed {
    nb_core_t      core;
    nb_trk_t       trk;
    nb_snp_op_e    op;
    nb_line_addr_t line;
  } nb_snp_msg_t;

  // RSP: slice to L2
  typedef struct packed {
    nb_core_t   core;
    nb_txn_t    txn;
    nb_trk_t    trk;
    nb_rsp_op_e op;
    logic       dirty;
  } nb_rsp_msg_t;

  // DAT: slice to L2, two flits for a line, one for an atomic result
  typedef struct packed {
    nb_core_t   core;
    nb_txn_t    txn;
    nb_trk_t    trk;
    nb_dat_op_e op;
    nb_mesi_e   state;
    logic       c4;
    nb_data_t   data;
    logic       poison;
    logic       last;
  } nb_dat_msg_t;

  // Stored entries. Each way is protected by its own SECDED code.
  typedef struct packed {
    logic                    valid;
    logic                    dirty;
    nb_class_e               cls;
    nb_part_t                part;
    logic [NB_RRPV_W-1:0]    rrpv;
    logic [NB_LLC_TAG_W-1:0] tag;
  } nb_llc_entry_t;

  typedef struct packed {
    logic                   valid;
    logic                   excl;
    logic                   nru;
    nb_core_mask_t          presence;
    logic [NB_SF_TAG_W-1:0] tag;
  } nb_sf_entry_t;

  localparam int unsigned NB_LLC_ENTRY_W = $bits(nb_llc_entry_t);
  localparam int unsigned NB_SF_ENTRY_W = $bits(nb_sf_entry_t);
  localparam int unsigned NB_ENTRY_CHECK_W = 7;

  // Pipeline operations
  typedef enum logic [3:0] {
    NB_OP_READ_SHARED  = 4'd0,
    NB_OP_READ_UNIQUE  = 4'd1,
    NB_OP_UPGRADE      = 4'd2,
    NB_OP_ATOMIC       = 4'd3,
    NB_OP_WRITE_BACK   = 4'd4,
    NB_OP_EVICT_NOTICE = 4'd5,
    NB_OP_IO_WRITE     = 4'd6,
    NB_OP_IO_READ      = 4'd7,
    NB_OP_CLEANUP      = 4'd8,
    NB_OP_DATA_WRITE   = 4'd9,
    NB_OP_MAINT_LINE   = 4'd10,
    NB_OP_MAINT_SETWAY = 4'd11,
    NB_OP_SCRUB        = 4'd12
  } nb_pipe_opcode_e;

  // Maintenance and scrub passes. A line pass carries its kind in the
  // tracker record, a set/way pass in the operation itself.
  typedef enum logic [2:0] {
    NB_MAINT_NONE         = 3'd0,
    NB_MAINT_CLEAN        = 3'd1,
    NB_MAINT_CLEAN_INVAL  = 3'd2,
    NB_MAINT_FLUSH_LLC    = 3'd3,
    NB_MAINT_RECLAIM      = 3'd4,
    NB_MAINT_SF_PROBE     = 3'd5,
    NB_MAINT_DAMAGE_CLEAR = 3'd6
  } nb_maint_kind_e;

  typedef enum logic [2:0] {
    NB_SRC_TRACKER = 3'd0,
    NB_SRC_CORE    = 3'd1,
    NB_SRC_IO      = 3'd2,
    NB_SRC_MAINT   = 3'd3,
    NB_SRC_SCRUB   = 3'd4
  } nb_op_source_e;

  // What P0 hands to P1. Everything else about the operation is read from its
  // tracker record, which is written no later than P0.
  typedef struct packed {
    nb_pipe_opcode_e op;
    nb_op_source_e   src;
    logic            repass;
    nb_trk_t         trk;
    nb_core_t        core;
    nb_line_addr_t   line;
    logic            spare_valid;
    nb_trk_t         spare_wbb;
    logic            setway;
    nb_llc_way_t     setway_way;
    nb_maint_kind_e  maint_kind;
  } nb_pipe_op_t;

  typedef enum logic [1:0] {
    NB_P1_PROCEED = 2'd0,
    NB_P1_LINK    = 2'd1,
    NB_P1_SQUASH  = 2'd2
  } nb_p1_outcome_e;

  // Request record of a tracker, as the allocation ports write it. The
  // atomic's operands go to the modify step's operand store instead, and
  // P4 judges an atomic's error answer from the two flags alone.
  typedef struct packed {
    nb_pipe_opcode_e op;
    nb_op_source_e   src;
    nb_core_t        core;
    nb_txn_t         txn;
    nb_line_addr_t   line;
    nb_part_t        part;
    nb_class_e       cls;
    logic            dead;
    logic            dirty;
    logic            stash;
    logic            maint;
    logic            maint_inval;
    logic            amo_reserved;
    logic            amo_misaligned;
    logic            amo_beat;
  } nb_trk_rec_t;

  // What the pipe reads of the record of its P1 operation
  typedef struct packed {
    nb_pipe_opcode_e op;
    nb_core_t        core;
    nb_txn_t         txn;
    nb_part_t        part;
    nb_class_e       cls;
    logic            dead;
    logic            dirty;
    logic            stash;
    logic            maint;
    logic            maint_inval;
    logic            amo_reserved;
    logic            amo_misaligned;
    nb_core_t        cleanup_core;
  } nb_pipe_rec_t;

  // Work that a pass leaves for its tracker. The tracker completes it after
  // the pass: snoops, data arrival, DAT, RSP, memory write, second pass.
  typedef struct packed {
    logic          repass;
    nb_core_mask_t snoop_targets;
    nb_snp_op_e    snoop_op;
    logic          snoop_owner;
    logic          mem_read;
    logic          bank_read;
    logic          fwd_valid;
    nb_trk_t       fwd_wbb;
    logic          send_dat;
    nb_mesi_e      grant;
    logic          grant_m_if_dirty;
    logic          grant_c4;
    logic          force_poison;
    logic          dat_by_hit;
    logic          send_rsp;
    nb_rsp_op_e    rsp_op;
    logic          rsp_dirty;
    logic          wait_compack;
    logic          mem_write;
    logic          mem_write_if_dirty;
    logic          bank_write;
    logic          data_pass;
    logic          data_pass_if_dirty;
    logic          own_llc;
    nb_llc_set_t   llc_set;
    nb_llc_way_t   llc_way;
    logic          own_sf;
    nb_sf_set_t    sf_set;
    nb_sf_way_t    sf_way;
    // Atomics and I/O: modify the gathered line, hold it for the I/O port,
    // log a reserved atomic operation or WB class
    logic          modify;
    logic          io_read;
    logic          log_protocol;
  } nb_trk_plan_t;

  // A tracker asking for a pass: first pass of a write-back buffer, wake-up,
  // retry, cleanup or data pass
  typedef struct packed {
    nb_pipe_opcode_e op;
    nb_line_addr_t   line;
    logic            in_cam;
  } nb_trk_pass_t;

  // Ways a live tracker owns; victim choice and set/way walks skip them
  typedef struct packed {
    logic        own_llc;
    nb_llc_set_t llc_set;
    nb_llc_way_t llc_way;
    logic        own_sf;
    nb_sf_set_t  sf_set;
    nb_sf_way_t  sf_way;
  } nb_trk_own_t;

  // Result of the P1 checks, seen by the arbiter, the ingress and the trackers
  typedef struct packed {
    nb_p1_outcome_e outcome;
    logic           fwd;
    nb_trk_t        fwd_wbb;
    nb_trk_t        tail;
    nb_pipe_op_t    op;
  } nb_p1_result_t;

  // Data array operations from P4, at most two per pass, same bank
  typedef enum logic [1:0] {
    NB_BANK_READ_EGRESS = 2'd0,
    NB_BANK_READ_BUF    = 2'd1,
    NB_BANK_WRITE_BUF   = 2'd2,
    NB_BANK_SCRUB       = 2'd3
  } nb_bank_op_e;

  typedef struct packed {
    nb_core_t   core;
    nb_txn_t    txn;
    nb_trk_t    trk;
    nb_dat_op_e op;
    nb_mesi_e   state;
    logic       c4;
  } nb_dat_hdr_t;

  // The tag is that of the line held in the way (or written into it), so a
  // data error can log the full line address {tag, row[5:0], bank}
  typedef struct packed {
    nb_bank_op_e op;
    nb_bank_t    bank;
    logic [NB_LLC_ROW_W-1:0] row;
    nb_llc_way_t way;
    logic [NB_LLC_TAG_W-1:0] tag;
    nb_trk_t     trk;
    nb_dat_hdr_t hdr;
  } nb_bank_req_t;

  // One beat into a line buffer
  typedef struct packed {
    nb_trk_t  trk;
    logic     beat;
    nb_data_t data;
    logic     poison;
  } nb_lb_wr_t;

  typedef enum logic [2:0] {
    NB_LB_SRC_BANK  = 3'd0,
    NB_LB_SRC_MEM   = 3'd1,
    NB_LB_SRC_SNOOP = 3'd2,
    NB_LB_SRC_WB    = 3'd3,
    NB_LB_SRC_COPY  = 3'd4,
    NB_LB_SRC_ALU   = 3'd5,
    NB_LB_SRC_IO    = 3'd6
  } nb_lb_src_e;

  // A line buffer line completed: both beats written
  typedef struct packed {
    nb_trk_t    trk;
    nb_lb_src_e src;
    logic       poison;
  } nb_lb_done_t;

  // A line buffer read; data returns on the next cycle
  typedef struct packed {
    nb_trk_t trk;
    logic    beat;
  } nb_lb_rd_t;

  typedef struct packed {
    nb_data_t data;
    logic     poison;
  } nb_lb_rdata_t;

  // Tracker to consumers
  typedef struct packed {
    nb_trk_t       trk;
    nb_line_addr_t line;
  } nb_mem_req_t;

  // Snoop answer from ingress, after any data is in the line buffer
  typedef struct packed {
    nb_trk_t  trk;
    nb_core_t core;
    logic     final_shared;
    logic     has_data;
    logic     dirty;
    logic     poison;
  } nb_snp_answer_t;

  // Error and event reports
  typedef enum logic [3:0] {
    NB_ERR_DATA_CE      = 4'd0,
    NB_ERR_DATA_UE      = 4'd1,
    NB_ERR_TAG_CE       = 4'd2,
    NB_ERR_TAG_UE       = 4'd3,
    NB_ERR_SF_CE        = 4'd4,
    NB_ERR_SF_UE        = 4'd5,
    NB_ERR_AXI_READ     = 4'd6,
    NB_ERR_AXI_WRITE    = 4'd7,
    NB_ERR_PROTOCOL     = 4'd8,
    NB_ERR_IO           = 4'd9
  } nb_err_kind_e;

  typedef struct packed {
    nb_err_kind_e  kind;
    logic          addr_valid;
    nb_line_addr_t line;
    nb_bank_t      bank;
    logic [NB_SF_ROW_W-1:0] row;
    nb_llc_way_t   way;
  } nb_err_evt_t;

  // Error report lines of the ingress (REQ credit, WB last, SNPRSP last), of
  // the I/O port (AW, AR, reserved atomic or WB class), of the tracker file
  // (CompAck, snoop answer) and of the memory port (R, B)
  localparam int unsigned NB_ING_ERR_SOURCES = 3;
  localparam int unsigned NB_IO_ERR_SOURCES = 3;
  localparam int unsigned NB_TRK_ERR_SOURCES = 2;
  localparam int unsigned NB_MEM_ERR_SOURCES = 2;

  // Address decode
  function automatic nb_bank_t nb_bank_of(nb_line_addr_t line);
    return line[NB_BANK_W-1:0];
  endfunction

  function automatic nb_llc_set_t nb_llc_set_of(nb_line_addr_t line, int unsigned llc_sets);
    return nb_llc_set_t'(line[NB_LLC_SET_W-1:0] & nb_llc_set_t'(llc_sets - 1));
  endfunction

  function automatic nb_sf_set_t nb_sf_set_of(nb_line_addr_t line, int unsigned llc_sets);
    return nb_sf_set_t'(line[NB_SF_SET_W-1:0] & nb_sf_set_t'(2 * llc_sets - 1));
  endfunction

  function automatic logic [NB_LLC_TAG_W-1:0] nb_llc_tag_of(nb_line_addr_t line);
    return line[NB_LINE_ADDR_W-1:NB_LLC_TAG_LSB];
  endfunction

  function automatic logic [NB_SF_TAG_W-1:0] nb_sf_tag_of(nb_line_addr_t line);
    return line[NB_LINE_ADDR_W-1:NB_SF_TAG_LSB];
  endfunction

  // Four sample sets in every 256, one per bank: set bits [7:2] repeat bits [1:0]
  function automatic logic nb_is_sample_set(nb_llc_set_t set);
    return set[7:2] == {3{set[1:0]}};
  endfunction

  function automatic logic nb_is_mshr(nb_trk_t trk);
    return trk < nb_trk_t'(NB_MSHRS);
  endfunction

endpackage
