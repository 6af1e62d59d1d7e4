// Upstream intake: REQ entries and credits, WB, SNPRSP and ACK
//
// Each core owns two REQ entries kept in arrival order. The head entry is
// offered to the arbiter, marked in flight when it issues, and popped (with a
// credit returned) when P1 proceeds or links it, or offered again when P1
// squashes it. WriteBacks and EvictNotices take a WBB at their first flit and
// stream their data into its line buffer; snoop answers stream their data into
// the tracker's buffer and are reported once the last beat is written.

module nb_ingress
  import nb_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic pipe_all_init_done,

  // REQ
  input  logic        l2_slice_req_valid,
  output logic        slice_l2_req_ready,
  input  nb_req_msg_t l2_slice_req_msg,

  // WB
  input  logic       l2_slice_wb_valid,
  output logic       slice_l2_wb_ready,
  input  nb_wb_msg_t l2_slice_wb_msg,

  // SNPRSP
  input  logic           l2_slice_snprsp_valid,
  output logic           slice_l2_snprsp_ready,
  input  nb_snprsp_msg_t l2_slice_snprsp_msg,

  // ACK
  input  logic        l2_slice_ack_valid,
  output logic        slice_l2_ack_ready,
  input  nb_ack_msg_t l2_slice_ack_msg,

  // Credit return
  output logic     slice_l2_credit_valid,
  output nb_core_t slice_l2_credit_core,

  // Arbiter
  output logic        ing_arb_req_valid[NB_CORES],
  output nb_req_msg_t ing_arb_req_msg  [NB_CORES],
  input  logic        arb_ing_issue_p0,
  input  nb_core_t    arb_ing_issue_core_p0,

  // P1 outcome
  input  logic          pipe_all_p1_valid,
  input  nb_p1_result_t pipe_all_p1_result,

  // Trackers
  input  logic           trk_ing_wbb_avail,
  input  nb_trk_t        trk_ing_wbb_id,
  output logic           ing_trk_wbb_alloc,
  output nb_trk_rec_t    ing_trk_wbb_rec,
  output logic           ing_trk_wbb_ready,
  output nb_trk_t        ing_trk_wbb_ready_id,
  output logic           ing_trk_snp_answer_valid,
  output nb_snp_answer_t ing_trk_snp_answer,
  output logic           ing_trk_ack_valid,
  output nb_ack_msg_t    ing_trk_ack,
  output nb_trk_t        ing_trk_snp_query_trk,
  output nb_core_t       ing_trk_snp_query_core,
  input  logic           trk_ing_snp_query_expected,
  input  logic           trk_ing_snp_query_data,

  // Line buffers
  output logic      ing_lb_wb_want,
  output logic      ing_lb_wb_valid,
  input  logic      lb_ing_wb_ready,
  output nb_lb_wr_t ing_lb_wb,
  output logic      ing_lb_snp_want,
  output logic      ing_lb_snp_valid,
  input  logic      lb_ing_snp_ready,
  output nb_lb_wr_t ing_lb_snp,

  // Errors, one line per channel
  output logic        ing_reg_err_valid[NB_ING_ERR_SOURCES],
  output nb_err_evt_t ing_reg_err      [NB_ING_ERR_SOURCES]
);

  localparam int unsigned EntriesPerCore = 2;

  // ---------------------------------------------------------------------------
  // REQ entries
  // ---------------------------------------------------------------------------

  logic [1:0]  req_count_q   [NB_CORES];
  logic        req_head_q    [NB_CORES];
  logic        req_inflight_q[NB_CORES];

  logic     req_accept;
  logic     req_credit_returning;
  logic     req_overflow;
  logic     p1_core_valid;
  logic     p1_core_pop;
  nb_core_t p1_core;

  assign slice_l2_req_ready = pipe_all_init_done;
  assign req_accept         = l2_slice_req_valid && slice_l2_req_ready;

  // An entry whose credit is still on its way back is not yet the core's, so
  // a REQ in that cycle has no credit and must not take it from the next one
  assign req_credit_returning = slice_l2_credit_valid &&
                                (slice_l2_credit_core == l2_slice_req_msg.core);
  assign req_overflow = req_accept &&
                        ((req_count_q[l2_slice_req_msg.core] + 2'(req_credit_returning)) >=
                         2'(EntriesPerCore));

  assign p1_core_valid = pipe_all_p1_valid && (pipe_all_p1_result.op.src == NB_SRC_CORE);
  assign p1_core_pop   = p1_core_valid && (pipe_all_p1_result.outcome != NB_P1_SQUASH);
  assign p1_core       = pipe_all_p1_result.op.core;

  for (genvar core = 0; core < NB_CORES; core++) begin : g_core
    logic push;
    logic pop;
    logic issue;
    logic settle;
    logic tail;

    // Each core keeps its entries in flops of its own. One array over all
    // cores would be inferred as a single memory past the flow's size limit.
    nb_req_msg_t [EntriesPerCore-1:0] req_entry_q;

    assign push   = req_accept && !req_overflow && (l2_slice_req_msg.core == nb_core_t'(core));
    assign pop    = p1_core_pop && (p1_core == nb_core_t'(core));
    assign settle = p1_core_valid && (p1_core == nb_core_t'(core));
    assign issue  = arb_ing_issue_p0 && (arb_ing_issue_core_p0 == nb_core_t'(core));
    assign tail   = req_head_q[core] ^ req_count_q[core][0];

    // Entry storage
    always_ff @(posedge clk) begin
      if (push) begin
        req_entry_q[tail] <= l2_slice_req_msg;
      end
    end

    // Occupancy and order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_count_q[core]    <= '0;
        req_head_q[core]     <= 1'b0;
        req_inflight_q[core] <= 1'b0;
      end else begin
        if (push || pop) begin
          req_count_q[core] <= req_count_q[core] + 2'(push) - 2'(pop);
        end
        if (pop) begin
          req_head_q[core] <= !req_head_q[core];
        end
        if (issue || settle) begin
          req_inflight_q[core] <= issue;
        end
      end
    end

    assign ing_arb_req_valid[core] = (req_count_q[core] != '0) && !req_inflight_q[core];
    assign ing_arb_req_msg[core]   = req_entry_q[req_head_q[core]];
  end

  // Credit return, one per cycle because P1 settles one operation per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_l2_credit_valid <= 1'b0;
      slice_l2_credit_core  <= '0;
    end else begin
      slice_l2_credit_valid <= p1_core_pop;
      if (p1_core_pop) begin
        slice_l2_credit_core <= p1_core;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WB intake
  // ---------------------------------------------------------------------------

  typedef enum logic {
    WB_HEADER,
    WB_SECOND
  } wb_state_e;

  wb_state_e wb_state_q;
  nb_trk_t   wb_trk_q;
  logic      wb_is_notice;
  logic      wb_first_take;
  logic      wb_second_take;
  logic      wb_bad_last;

  assign wb_is_notice = (l2_slice_wb_msg.op == NB_WB_EVICT_NOTICE);

  // The first flit needs a WBB, and its data beat needs the line buffer
  assign wb_first_take = pipe_all_init_done && l2_slice_wb_valid && (wb_state_q == WB_HEADER) &&
                         trk_ing_wbb_avail && (wb_is_notice || lb_ing_wb_ready);
  assign wb_second_take = l2_slice_wb_valid && (wb_state_q == WB_SECOND) && lb_ing_wb_ready;

  assign slice_l2_wb_ready = wb_first_take || wb_second_take;

  // The want looks at no ready, because the line buffer's readies look at it
  assign ing_lb_wb_want = l2_slice_wb_valid &&
                          ((wb_state_q == WB_SECOND) ||
                           (pipe_all_init_done && trk_ing_wbb_avail && !wb_is_notice));

  assign ing_lb_wb_valid = (wb_first_take && !wb_is_notice) || wb_second_take;
  always_comb begin
    ing_lb_wb.trk    = (wb_state_q == WB_HEADER) ? trk_ing_wbb_id : wb_trk_q;
    ing_lb_wb.beat   = (wb_state_q == WB_SECOND);
    ing_lb_wb.data   = l2_slice_wb_msg.data;
    ing_lb_wb.poison = l2_slice_wb_msg.poison;
  end

  // WBB record from the first flit
  assign ing_trk_wbb_alloc = wb_first_take;
  always_comb begin
    ing_trk_wbb_rec        = '0;
    ing_trk_wbb_rec.op     = wb_is_notice ? NB_OP_EVICT_NOTICE : NB_OP_WRITE_BACK;
    ing_trk_wbb_rec.src    = NB_SRC_TRACKER;
    ing_trk_wbb_rec.core   = l2_slice_wb_msg.core;
    ing_trk_wbb_rec.txn    = l2_slice_wb_msg.txn;
    ing_trk_wbb_rec.line   = l2_slice_wb_msg.line;
    ing_trk_wbb_rec.part   = l2_slice_wb_msg.part;
    ing_trk_wbb_rec.cls    = l2_slice_wb_msg.cls;
    ing_trk_wbb_rec.dead   = l2_slice_wb_msg.dead;
    ing_trk_wbb_rec.dirty  = l2_slice_wb_msg.dirty && !wb_is_notice;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_state_q <= WB_HEADER;
      wb_trk_q   <= '0;
    end else begin
      if (wb_first_take && !wb_is_notice) begin
        wb_state_q <= WB_SECOND;
        wb_trk_q   <= trk_ing_wbb_id;
      end else if (wb_second_take) begin
        wb_state_q <= WB_HEADER;
      end
    end
  end

  // The WBB may ask for its pass once its last beat is in the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trk_wbb_ready    <= 1'b0;
      ing_trk_wbb_ready_id <= '0;
    end else begin
      ing_trk_wbb_ready <= (wb_first_take && wb_is_notice) || wb_second_take;
      if (wb_first_take || wb_second_take) begin
        ing_trk_wbb_ready_id <= (wb_state_q == WB_HEADER) ? trk_ing_wbb_id : wb_trk_q;
      end
    end
  end

  assign wb_bad_last = (wb_first_take && (l2_slice_wb_msg.last != wb_is_notice)) ||
                       (wb_second_take && !l2_slice_wb_msg.last);

  // ---------------------------------------------------------------------------
  // SNPRSP intake
  // ---------------------------------------------------------------------------

  typedef enum logic {
    SNP_HEADER,
    SNP_SECOND
  } snp_state_e;

  snp_state_e snp_state_q;
  logic       snp_first_poison_q;
  logic       snp_keep_q;
  logic       snp_keep;
  logic       snp_header_take;
  logic       snp_second_take;
  logic       snp_write;
  logic       snp_answer;
  logic       snp_bad_last;

  // Data is written only for the tracker that wants it (the owner of a read,
  // or a back-invalidation); any other data beat is taken and dropped so it
  // cannot land in a buffer that is being filled from elsewhere
  assign ing_trk_snp_query_trk  = l2_slice_snprsp_msg.trk;
  assign ing_trk_snp_query_core = l2_slice_snprsp_msg.core;
  assign snp_keep = (snp_state_q == SNP_HEADER) ?
                    (trk_ing_snp_query_expected && trk_ing_snp_query_data) : snp_keep_q;

  assign snp_header_take = pipe_all_init_done && l2_slice_snprsp_valid &&
                           (snp_state_q == SNP_HEADER) &&
                           (!l2_slice_snprsp_msg.has_data || !snp_keep || lb_ing_snp_ready);
  assign snp_second_take = l2_slice_snprsp_valid && (snp_state_q == SNP_SECOND) &&
                           (!snp_keep || lb_ing_snp_ready);

  assign slice_l2_snprsp_ready = snp_header_take || snp_second_take;

  // A first beat wants the buffer whether or not the tracker keeps its data,
  // which keeps the tracker lookup off the WB ready. A beat that is dropped
  // only costs its turn.
  assign ing_lb_snp_want = l2_slice_snprsp_valid &&
                           ((snp_state_q == SNP_SECOND) ? snp_keep_q :
                            (pipe_all_init_done && l2_slice_snprsp_msg.has_data));

  assign snp_write = ((snp_header_take && l2_slice_snprsp_msg.has_data) || snp_second_take) &&
                     snp_keep;
  assign ing_lb_snp_valid = snp_write;
  always_comb begin
    ing_lb_snp.trk    = l2_slice_snprsp_msg.trk;
    ing_lb_snp.beat   = (snp_state_q == SNP_SECOND);
    ing_lb_snp.data   = l2_slice_snprsp_msg.data;
    ing_lb_snp.poison = l2_slice_snprsp_msg.poison;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_state_q        <= SNP_HEADER;
      snp_first_poison_q <= 1'b0;
      snp_keep_q         <= 1'b0;
    end else begin
      if (snp_header_take && l2_slice_snprsp_msg.has_data) begin
        snp_state_q        <= SNP_SECOND;
        snp_first_poison_q <= l2_slice_snprsp_msg.poison;
        snp_keep_q         <= snp_keep;
      end else if (snp_second_take) begin
        snp_state_q <= SNP_HEADER;
      end
    end
  end

  // Answer after the data, so the tracker never reads a half-written buffer
  assign snp_answer = (snp_header_take && !l2_slice_snprsp_msg.has_data) || snp_second_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trk_snp_answer_valid <= 1'b0;
      ing_trk_snp_answer       <= '0;
    end else begin
      ing_trk_snp_answer_valid <= snp_answer;
      if (snp_answer) begin
        ing_trk_snp_answer.trk          <= l2_slice_snprsp_msg.trk;
        ing_trk_snp_answer.core         <= l2_slice_snprsp_msg.core;
        ing_trk_snp_answer.final_shared <= l2_slice_snprsp_msg.final_shared;
        ing_trk_snp_answer.has_data     <= l2_slice_snprsp_msg.has_data;
        ing_trk_snp_answer.dirty        <= l2_slice_snprsp_msg.dirty &&
                                           l2_slice_snprsp_msg.has_data;
        ing_trk_snp_answer.poison       <= snp_second_take &&
                                           (snp_first_poison_q || l2_slice_snprsp_msg.poison);
      end
    end
  end

  assign snp_bad_last = (snp_header_take &&
                         (l2_slice_snprsp_msg.last == l2_slice_snprsp_msg.has_data)) ||
                        (snp_second_take && !l2_slice_snprsp_msg.last);

  // ---------------------------------------------------------------------------
  // ACK intake
  // ---------------------------------------------------------------------------

  assign slice_l2_ack_ready = pipe_all_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trk_ack_valid <= 1'b0;
      ing_trk_ack       <= '0;
    end else begin
      ing_trk_ack_valid <= l2_slice_ack_valid && slice_l2_ack_ready;
      if (l2_slice_ack_valid && slice_l2_ack_ready) begin
        ing_trk_ack <= l2_slice_ack_msg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol errors: a REQ beyond the core's credits is dropped, a bad last
  // flag is logged and the message is taken as its opcode says
  // ---------------------------------------------------------------------------

  // Each channel reports on a line of its own, because errors of two channels
  // can meet in one cycle and the register block counts every line
  logic          err_arrive[NB_ING_ERR_SOURCES];
  logic          err_addr_valid[NB_ING_ERR_SOURCES];
  nb_line_addr_t err_line[NB_ING_ERR_SOURCES];

  assign err_arrive[0]     = req_overflow;
  assign err_addr_valid[0] = 1'b1;
  assign err_line[0]       = l2_slice_req_msg.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
  assign err_arrive[1]     = wb_bad_last;
  assign err_addr_valid[1] = 1'b1;
  assign err_line[1]       = l2_slice_wb_msg.line;
  assign err_arrive[2]     = snp_bad_last;
  assign err_addr_valid[2] = 1'b0;
  assign err_line[2]       = '0;

  for (genvar source = 0; source < NB_ING_ERR_SOURCES; source++) begin : g_err
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ing_reg_err_valid[source] <= 1'b0;
        ing_reg_err[source]       <= '0;
      end else begin
        ing_reg_err_valid[source] <= err_arrive[source];
        if (err_arrive[source]) begin
          ing_reg_err[source].kind       <= NB_ERR_PROTOCOL;
          ing_reg_err[source].addr_valid <= err_addr_valid[source];
          ing_reg_err[source].line       <= err_line[source];
          ing_reg_err[source].bank       <= '0;
          ing_reg_err[source].row        <= '0;
          ing_reg_err[source].way        <= '0;
        end
      end
    end
  end

endmodule
