// One data bank: the in-order operation queue and the port sequencer of its RAM.
// Reads take the port for two cycles, come back from the staged RAM three
// cycles later and pass SECDED before they leave for the egress or a line
// buffer. Writes fetch their beats from the
// line buffer ahead of time, so a write at the head also takes only two
// cycles. Every beat with an error is repaired by a scrub of its line that
// goes ahead of the queue, and later operations on that line wait for it.

module nb_data_bank
  import nb_pkg::*;
  import nb_ecc_pkg::*;
#(
    parameter  int unsigned LLC_SETS     = NB_LLC_SETS_FULL,
    parameter  int unsigned BANK         = 0,
    parameter  int unsigned QUEUE_DEPTH  = 8,
    parameter  int unsigned REPAIR_DEPTH = 4,
    localparam int unsigned RAM_DEPTH    = LLC_SETS * NB_LLC_WAYS * NB_BEATS / NB_BANKS,
    localparam int unsigned RAM_ADDR_W   = $clog2(RAM_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Operations from P4
    input  logic         pipe_dat_req_valid_p4[2],
    input  nb_bank_req_t pipe_dat_req_p4      [2],
    output logic         dat_arb_credit_ret,

    // Data RAM
    output logic                     bank_ram_en,
    output logic                     bank_ram_we,
    output logic [   RAM_ADDR_W-1:0] bank_ram_addr,
    output logic [NB_ECC_BEAT_W-1:0] bank_ram_wdata,
    input  logic [NB_ECC_BEAT_W-1:0] ram_bank_rdata,

    // Hit beats
    output logic        dat_egr_valid,
    output nb_dat_msg_t dat_egr_msg,

    // Beats into a line buffer
    output logic      dat_lb_fill_valid,
    output nb_lb_wr_t dat_lb_fill,
    input  logic      lb_dat_fill_room,

    // Line buffer reads for writes
    output logic         dat_lb_rd_valid,
    input  logic         lb_dat_rd_ready,
    output nb_lb_rd_t    dat_lb_rd,
    input  logic         lb_dat_rdata_valid,
    input  nb_lb_rdata_t lb_dat_rdata,
    output logic         dat_trk_wr_done_valid,
    output nb_trk_t      dat_trk_wr_done_id,

    // Error events
    output logic             dat_reg_err_valid,
    output nb_err_evt_t      dat_reg_err,
    output nb_ecc_word_cnt_t dat_reg_err_ce_words,
    output nb_ecc_word_cnt_t dat_reg_err_ue_words
);

  localparam int unsigned ROW_USED_W = $clog2(LLC_SETS / NB_BANKS);

  // Row bits below the tag: with them and the bank, the tag rebuilds the line
  localparam int unsigned ROW_LOW_W = NB_LLC_TAG_LSB - NB_BANK_W;

  // Read latency of nb_ram_sp_staged, and how far back a read can still
  // order a repair (its second beat reaches the SECDED stage one cycle after
  // the RAM returns it)
  localparam int unsigned RAM_LATENCY = 3;
  localparam int unsigned HISTORY = RAM_LATENCY + 2;

  typedef logic [NB_LLC_ROW_W-1:0] nb_bank_row_t;
  typedef logic [NB_LLC_TAG_W-1:0] nb_bank_tag_t;

  typedef struct packed {
    nb_bank_row_t row;
    nb_llc_way_t  way;
  } nb_bank_loc_t;

  typedef struct packed {
    nb_bank_op_e  op;
    logic         report;
    logic         beat;
    nb_bank_loc_t loc;
    nb_bank_tag_t tag;
    nb_trk_t      trk;
    nb_dat_hdr_t  hdr;
  } nb_bank_beat_t;

  // Queue entry; the bank field is implied
  typedef struct packed {
    nb_bank_op_e op;
    nb_bank_row_t row;
    nb_llc_way_t way;
    nb_bank_tag_t tag;
    nb_trk_t trk;
    nb_dat_hdr_t hdr;
  } nb_bank_entry_t;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_PENDING = 2'd1,
    SLOT_FULL    = 2'd2
  } nb_slot_state_e;

  typedef enum logic [1:0] {
    WSEL_SLOT0  = 2'd0,
    WSEL_SLOT1  = 2'd1,
    WSEL_REPAIR = 2'd2
  } nb_wdata_sel_e;

  typedef enum logic [2:0] {
    SCRUB_IDLE   = 3'd0,
    SCRUB_READ1  = 3'd1,
    SCRUB_WAIT0  = 3'd2,
    SCRUB_WAIT1  = 3'd3,
    SCRUB_WRITE0 = 3'd4,
    SCRUB_WRITE1 = 3'd5
  } nb_scrub_step_e;

  // Operations for this bank
  logic           push_valid      [2];
  nb_bank_entry_t push_entry      [2];
  logic           fetch_push_valid[2];
  nb_trk_t        fetch_push_trk  [2];
  nb_bank_entry_t head;
  logic           head_valid;
  logic           issue_head;

  for (genvar i = 0; i < 2; i++) begin : g_push
    assign push_valid[i] = pipe_dat_req_valid_p4[i] && pipe_dat_req_p4[i].bank == nb_bank_t'(BANK);
    assign fetch_push_valid[i] = push_valid[i] && pipe_dat_req_p4[i].op == NB_BANK_WRITE_BUF;
    assign fetch_push_trk[i] = pipe_dat_req_p4[i].trk;
    assign push_entry[i].op = pipe_dat_req_p4[i].op;
    assign push_entry[i].row = pipe_dat_req_p4[i].row;
    assign push_entry[i].way = pipe_dat_req_p4[i].way;
    assign push_entry[i].tag = pipe_dat_req_p4[i].tag;
    assign push_entry[i].trk = pipe_dat_req_p4[i].trk;
    assign push_entry[i].hdr = pipe_dat_req_p4[i].hdr;
  end

  nb_fifo_2in #(
      .entry_t(nb_bank_entry_t),
      .DEPTH  (QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_entry(push_entry),
      .pop       (issue_head),
      .head_valid(head_valid),
      .head      (head)
  );

  // Write data fetch
  logic                               fetch_valid;
  nb_trk_t                            fetch_trk;
  logic                               fetch_beat_q;
  logic                               fetch_grant;
  nb_slot_state_e                     slot_state_q    [2];
  logic           [NB_ECC_BEAT_W-1:0] slot_row_q      [2];
  logic                               slot_consume    [2];
  logic                               rd_beat_q;
  nb_trk_t                            rd_trk_q;
  logic                               wr_done_valid_q;
  nb_trk_t                            wr_done_id_q;

  nb_fifo_2in #(
      .entry_t(nb_trk_t),
      .DEPTH  (QUEUE_DEPTH)
  ) u_fetch_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_push_valid),
      .push_entry(fetch_push_trk),
      .pop       (fetch_grant && fetch_beat_q),
      .head_valid(fetch_valid),
      .head      (fetch_trk)
  );

  assign dat_lb_rd_valid = fetch_valid && slot_state_q[fetch_beat_q] == SLOT_FREE;
  assign dat_lb_rd.trk = fetch_trk;
  assign dat_lb_rd.beat = fetch_beat_q;
  assign fetch_grant = dat_lb_rd_valid && lb_dat_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_q <= 1'b0;
      slot_state_q <= '{SLOT_FREE, SLOT_FREE};
      wr_done_valid_q <= 1'b0;
    end else begin
      if (fetch_grant) begin
        fetch_beat_q <= !fetch_beat_q;
      end
      for (int k = 0; k < 2; k++) begin
        if (fetch_grant && fetch_beat_q == k[0]) begin
          slot_state_q[k] <= SLOT_PENDING;
        end else if (lb_dat_rdata_valid && rd_beat_q == k[0]) begin
          slot_state_q[k] <= SLOT_FULL;
        end else if (slot_consume[k]) begin
          slot_state_q[k] <= SLOT_FREE;
        end
      end
      wr_done_valid_q <= lb_dat_rdata_valid && rd_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_grant) begin
      rd_beat_q <= fetch_beat_q;
      rd_trk_q  <= fetch_trk;
    end
    if (lb_dat_rdata_valid && rd_beat_q) begin
      wr_done_id_q <= rd_trk_q;
    end
    for (int k = 0; k < 2; k++) begin
      if (lb_dat_rdata_valid && rd_beat_q == k[0]) begin
        slot_row_q[k] <= nb_ecc_encode_beat(lb_dat_rdata.data, lb_dat_rdata.poison);
      end
    end
  end

  assign dat_trk_wr_done_valid = wr_done_valid_q;
  assign dat_trk_wr_done_id = wr_done_id_q;

  // Repair requests
  logic         repair_push    [2];
  nb_bank_loc_t repair_push_loc[2];
  logic         repair_valid;
  nb_bank_loc_t repair_loc;
  logic         start_repair;

  nb_fifo_2in #(
      .entry_t(nb_bank_loc_t),
      .DEPTH  (REPAIR_DEPTH)
  ) u_repair_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(repair_push),
      .push_entry(repair_push_loc),
      .pop       (start_repair),
      .head_valid(repair_valid),
      .head      (repair_loc)
  );

  // Head eligibility
  nb_bank_loc_t head_loc;
  logic         head_op_ready;
  logic         line_blocked;
  logic         head_ready;
  logic         fill_busy_q;
  logic         hist_valid_q  [1:HISTORY];
  nb_bank_loc_t hist_loc_q    [1:HISTORY];

  assign head_loc.row = head.row;
  assign head_loc.way = head.way;

  // A read issued two to four cycles ago may still order a repair of its
  // line, so an operation on that line must not slip in before it.
  always_comb begin
    line_blocked = 1'b0;
    for (int k = 2; k <= HISTORY; k++) begin
      if (hist_valid_q[k] && hist_loc_q[k] == head_loc) begin
        line_blocked = 1'b1;
      end
    end
  end

  always_comb begin
    unique case (head.op)
      NB_BANK_READ_BUF: head_op_ready = lb_dat_fill_room && !fill_busy_q;
      NB_BANK_WRITE_BUF: head_op_ready = slot_state_q[0] == SLOT_FULL && slot_state_q[1] != SLOT_FREE;
      default: head_op_ready = 1'b1;
    endcase
  end

  assign head_ready = head_valid && head_op_ready && !line_blocked && !repair_valid;

  // Port sequencer
  nb_scrub_step_e scrub_step_q;
  nb_bank_loc_t   scrub_loc_q;
  nb_bank_tag_t   scrub_tag_q;
  logic           scrub_report_q;
  logic           second_due_q;
  logic           second_write_q;
  nb_bank_beat_t  second_beat_q;
  logic           read_issue;
  nb_bank_beat_t  read_beat;
  nb_bank_loc_t   port_loc;
  logic           port_beat;
  nb_wdata_sel_e  port_wsel;
  logic           start_scrub;
  nb_bank_beat_t  head_beat;
  nb_bank_beat_t  head_second;

  assign head_beat.op = head.op;
  assign head_beat.report = 1'b1;
  assign head_beat.beat = 1'b0;
  assign head_beat.loc = head_loc;
  assign head_beat.tag = head.tag;
  assign head_beat.trk = head.trk;
  assign head_beat.hdr = head.hdr;

  always_comb begin
    head_second = head_beat;
    head_second.beat = 1'b1;
  end

  always_comb begin
    bank_ram_en = 1'b0;
    bank_ram_we = 1'b0;
    port_loc = head_loc;
    port_beat = 1'b0;
    port_wsel = WSEL_SLOT0;
    read_issue = 1'b0;
    read_beat = head_beat;
    issue_head = 1'b0;
    start_repair = 1'b0;

    if (scrub_step_q != SCRUB_IDLE) begin
      port_loc = scrub_loc_q;
      read_beat.op = NB_BANK_SCRUB;
      read_beat.report = scrub_report_q;
      read_beat.beat = 1'b1;
      read_beat.loc = scrub_loc_q;
      read_beat.tag = scrub_tag_q;
      unique case (scrub_step_q)
        SCRUB_READ1: begin
          bank_ram_en = 1'b1;
          port_beat   = 1'b1;
          read_issue  = 1'b1;
        end
        SCRUB_WRITE0: begin
          bank_ram_en = 1'b1;
          bank_ram_we = 1'b1;
          port_wsel   = WSEL_REPAIR;
        end
        SCRUB_WRITE1: begin
          bank_ram_en = 1'b1;
          bank_ram_we = 1'b1;
          port_beat   = 1'b1;
          port_wsel   = WSEL_REPAIR;
        end
        default: ;
      endcase
    end else if (second_due_q) begin
      bank_ram_en = 1'b1;
      bank_ram_we = second_write_q;
      port_loc = second_beat_q.loc;
      port_beat = 1'b1;
      port_wsel = WSEL_SLOT1;
      read_issue = !second_write_q;
      read_beat = second_beat_q;
    end else if (repair_valid) begin
      bank_ram_en = 1'b1;
      port_loc = repair_loc;
      read_issue = 1'b1;
      read_beat.op = NB_BANK_SCRUB;
      read_beat.report = 1'b0;
      read_beat.loc = repair_loc;
      start_repair = 1'b1;
    end else if (head_ready) begin
      bank_ram_en = 1'b1;
      bank_ram_we = head.op == NB_BANK_WRITE_BUF;
      read_issue  = head.op != NB_BANK_WRITE_BUF;
      issue_head  = 1'b1;
    end
  end

  assign start_scrub = start_repair || (issue_head && head.op == NB_BANK_SCRUB);
  assign slot_consume[0] = issue_head && head.op == NB_BANK_WRITE_BUF;
  assign slot_consume[1] = second_due_q && second_write_q;
  assign bank_ram_addr = {port_loc.row[ROW_USED_W-1:0], port_loc.way, port_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_step_q <= SCRUB_IDLE;
      second_due_q <= 1'b0;
      fill_busy_q  <= 1'b0;
      hist_valid_q <= '{default: 1'b0};
    end else begin
      if (start_scrub) begin
        scrub_step_q <= SCRUB_READ1;
      end else if (scrub_step_q == SCRUB_WRITE1) begin
        scrub_step_q <= SCRUB_IDLE;
      end else if (scrub_step_q != SCRUB_IDLE) begin
        scrub_step_q <= nb_scrub_step_e'(scrub_step_q + 3'd1);
      end
      second_due_q <= issue_head && head.op != NB_BANK_SCRUB;
      if (issue_head && head.op == NB_BANK_READ_BUF) begin
        fill_busy_q <= 1'b1;
      end else if (dat_lb_fill_valid && dat_lb_fill.beat) begin
        fill_busy_q <= 1'b0;
      end
      hist_valid_q[1] <= issue_head && (head.op == NB_BANK_READ_EGRESS || head.op == NB_BANK_READ_BUF);
      for (int k = 2; k <= HISTORY; k++) begin
        hist_valid_q[k] <= hist_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_scrub) begin
      scrub_loc_q <= port_loc;
      // A repair reports nothing, so the tag it picks up here is unused
      scrub_tag_q <= head.tag;
      scrub_report_q <= !start_repair;
    end
    if (issue_head) begin
      second_write_q <= head.op == NB_BANK_WRITE_BUF;
      second_beat_q  <= head_second;
    end
    hist_loc_q[1] <= head_loc;
    for (int k = 2; k <= HISTORY; k++) begin
      hist_loc_q[k] <= hist_loc_q[k-1];
    end
  end

  // Read pipeline: the staged RAM, then SECDED into the result register
  logic                ram_valid_q    [1:RAM_LATENCY];
  nb_bank_beat_t       ram_beat_q     [1:RAM_LATENCY];
  logic                result_valid_q;
  nb_bank_beat_t       result_beat_q;
  nb_ecc_beat_result_t result_q;
  logic                result_read;
  logic                result_error;
  logic                first_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid_q    <= '{default: 1'b0};
      result_valid_q <= 1'b0;
      first_error_q  <= 1'b0;
    end else begin
      ram_valid_q[1] <= read_issue;
      for (int k = 2; k <= RAM_LATENCY; k++) begin
        ram_valid_q[k] <= ram_valid_q[k-1];
      end
      result_valid_q <= ram_valid_q[RAM_LATENCY];
      first_error_q  <= result_read && !result_beat_q.beat && result_error;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      ram_beat_q[1] <= read_beat;
    end
    for (int k = 2; k <= RAM_LATENCY; k++) begin
      if (ram_valid_q[k-1]) begin
        ram_beat_q[k] <= ram_beat_q[k-1];
      end
    end
    if (ram_valid_q[RAM_LATENCY]) begin
      result_beat_q <= ram_beat_q[RAM_LATENCY];
      result_q      <= nb_ecc_decode_beat(ram_bank_rdata);
    end
  end

  assign result_read = result_valid_q && (result_beat_q.op == NB_BANK_READ_EGRESS || result_beat_q.op == NB_BANK_READ_BUF);
  assign result_error = result_q.ce_words != '0 || result_q.de_words != '0;

  // Outputs
  assign dat_egr_valid = result_valid_q && result_beat_q.op == NB_BANK_READ_EGRESS;
  assign dat_egr_msg.core = result_beat_q.hdr.core;
  assign dat_egr_msg.txn = result_beat_q.hdr.txn;
  assign dat_egr_msg.trk = result_beat_q.hdr.trk;
  assign dat_egr_msg.op = result_beat_q.hdr.op;
  assign dat_egr_msg.state = result_beat_q.hdr.state;
  assign dat_egr_msg.c4 = result_beat_q.hdr.c4;
  assign dat_egr_msg.data = result_q.data;
  assign dat_egr_msg.poison = result_q.poison;
  assign dat_egr_msg.last = result_beat_q.beat;

  assign dat_lb_fill_valid = result_valid_q && result_beat_q.op == NB_BANK_READ_BUF;
  assign dat_lb_fill.trk = result_beat_q.trk;
  assign dat_lb_fill.beat = result_beat_q.beat;
  assign dat_lb_fill.data = result_q.data;
  assign dat_lb_fill.poison = result_q.poison;

  assign dat_reg_err_valid = result_valid_q && result_beat_q.report && result_error;
  assign dat_reg_err.kind = result_q.de_words != '0 ? NB_ERR_DATA_UE : NB_ERR_DATA_CE;
  assign dat_reg_err.addr_valid = 1'b1;
  assign dat_reg_err.line = {
    result_beat_q.tag, result_beat_q.loc.row[ROW_LOW_W-1:0], nb_bank_t'(BANK)
  };
  assign dat_reg_err.bank = nb_bank_t'(BANK);
  assign dat_reg_err.row = NB_SF_ROW_W'(result_beat_q.loc.row);
  assign dat_reg_err.way = result_beat_q.loc.way;
  assign dat_reg_err_ce_words = result_q.ce_words;
  assign dat_reg_err_ue_words = result_q.de_words;

  // A read that found an error orders one repair of its line after beat 1
  assign repair_push[0] = result_read && result_beat_q.beat && (first_error_q || result_error);
  assign repair_push_loc[0] = result_beat_q.loc;
  assign repair_push[1] = 1'b0;
  assign repair_push_loc[1] = result_beat_q.loc;

  // Write data
  always_comb begin
    unique case (port_wsel)
      WSEL_SLOT1:  bank_ram_wdata = slot_row_q[1];
      WSEL_REPAIR: bank_ram_wdata = {result_q.check, result_q.data};
      default:     bank_ram_wdata = slot_row_q[0];
    endcase
  end

  // Credit for the slot the issued operation left
  logic credit_ret_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_ret_q <= 1'b0;
    end else begin
      credit_ret_q <= issue_head;
    end
  end

  assign dat_arb_credit_ret = credit_ret_q;

endmodule
