// DAT and RSP channels toward the L2s
//
// DAT merges five sources a whole line at a time in round robin: the hit FIFO
// of each bank and the tracker path, which reads MSHR buffers through the line
// buffer. A bank beat that finds its FIFO empty and the channel free goes
// straight into the DAT output register, so a hit adds one register stage.
// RSP messages from the trackers pass through a small FIFO.

module nb_egress
  import nb_pkg::*;
#(
    parameter int unsigned HIT_LINES = 3
) (
    input logic clk,
    input logic rst_n,

    // Bank hit beats, never stalled
    input  logic        dat_egr_valid         [NB_BANKS],
    input  nb_dat_msg_t dat_egr_msg           [NB_BANKS],
    output logic        egr_arb_hit_credit_ret[NB_BANKS],

    // Tracker DAT and RSP
    input  logic        trk_egr_dat_valid,
    output logic        egr_trk_dat_ready,
    input  nb_dat_hdr_t trk_egr_dat_hdr,
    input  logic        trk_egr_dat_poison,
    output logic        egr_trk_dat_done_valid,
    output nb_trk_t     egr_trk_dat_done_id,
    input  logic        trk_egr_rsp_valid,
    output logic        egr_trk_rsp_ready,
    input  nb_rsp_msg_t trk_egr_rsp,

    // MSHR buffer reads
    output logic         egr_lb_rd_valid,
    input  logic         lb_egr_rd_ready,
    output nb_lb_rd_t    egr_lb_rd,
    output logic         egr_lb_rd_atomic,
    input  logic         lb_egr_rdata_valid,
    input  nb_lb_rdata_t lb_egr_rdata,

    // DAT
    output logic        slice_l2_dat_valid,
    input  logic        l2_slice_dat_ready,
    output nb_dat_msg_t slice_l2_dat_msg,

    // RSP
    output logic        slice_l2_rsp_valid,
    input  logic        l2_slice_rsp_ready,
    output nb_rsp_msg_t slice_l2_rsp_msg
);

  localparam int unsigned HitBeats = NB_BEATS * HIT_LINES;
  localparam int unsigned Sources = NB_BANKS + 1;
  localparam int unsigned SrcW = $clog2(Sources);
  localparam logic [SrcW-1:0] SrcTracker = SrcW'(NB_BANKS);
  localparam int unsigned TrkBeats = 4;
  localparam int unsigned TrkLineW = $clog2(TrkBeats + 1);
  localparam int unsigned HdrDepth = 2;
  localparam int unsigned RspDepth = 2;
  localparam int unsigned MsgW = $bits(nb_dat_msg_t);
  localparam int unsigned HdrW = $bits(nb_dat_hdr_t) + 1;
  localparam int unsigned RspW = $bits(nb_rsp_msg_t);

  // Bank FIFOs
  logic                                 bank_push       [NB_BANKS];
  logic                                 bank_pop        [NB_BANKS];
  logic                                 bank_empty      [NB_BANKS];
  logic        [              MsgW-1:0] bank_head_bits  [NB_BANKS];
  logic                                 bank_flit_valid [NB_BANKS];
  nb_dat_msg_t                          bank_flit       [NB_BANKS];

  // Tracker path
  logic                                 hdr_push;
  logic                                 hdr_pop;
  logic                                 hdr_empty;
  logic                                 hdr_full;
  logic        [              HdrW-1:0] hdr_head_bits;
  nb_dat_hdr_t                          hdr_head;
  logic                                 read_beat_q;
  logic                                 read_last;
  logic                                 read_grant;
  logic                                 inflight_q;
  logic                                 inflight_last_q;
  nb_dat_hdr_t                          inflight_hdr_q;
  logic                                 hdr_head_poison;
  logic                                 inflight_poison_q;
  nb_dat_msg_t                          trk_push_flit;
  logic                                 trk_pop;
  logic                                 trk_empty;
  logic        [$clog2(TrkBeats+1)-1:0] trk_count;
  logic        [              MsgW-1:0] trk_head_bits;
  nb_dat_msg_t                          trk_flit;
  logic        [          TrkLineW-1:0] trk_lines_q;
  logic                                 trk_line_in;
  logic                                 trk_line_out;

  // DAT arbitration
  logic        [           Sources-1:0] line_request;
  logic                                 pick_valid;
  logic        [              SrcW-1:0] pick_src;
  logic        [              SrcW-1:0] rr_pointer_q;
  logic                                 lock_q;
  logic        [              SrcW-1:0] owner_q;
  logic        [              SrcW-1:0] sel_src;
  logic                                 sel_valid;
  nb_dat_msg_t                          sel_flit;
  logic                                 out_free;
  logic                                 out_load;
  logic                                 out_from_trk_q;
  logic                                 dat_take;

  // RSP
  logic        [              RspW-1:0] rsp_head_bits;
  logic                                 rsp_empty;
  logic                                 rsp_full;

  // ---------------------------------------------------------------------------
  // Bank hit FIFOs. The arbiter hands out one credit per line of room, so a
  // beat always finds a slot.

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank
    logic bypass;

    assign bypass          = out_load && (sel_src == SrcW'(bank)) && bank_empty[bank];
    assign bank_push[bank] = dat_egr_valid[bank] && !bypass;
    assign bank_pop[bank]  = out_load && (sel_src == SrcW'(bank)) && !bank_empty[bank];

    nb_mem_fifo #(
        .WIDTH(MsgW),
        .DEPTH(HitBeats)
    ) u_hit_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (bank_push[bank]),
        .push_data(dat_egr_msg[bank]),
        .pop      (bank_pop[bank]),
        .head     (bank_head_bits[bank]),
        .empty    (bank_empty[bank]),
        .full     (),
        .count    ()
    );

    // The FIFO head is older than a beat arriving now
    assign bank_flit_valid[bank] = !bank_empty[bank] || dat_egr_valid[bank];
    assign bank_flit[bank] = bank_empty[bank] ? dat_egr_msg[bank] : nb_dat_msg_t'(bank_head_bits[bank]);
    assign line_request[bank] = bank_flit_valid[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        egr_arb_hit_credit_ret[bank] <= 1'b0;
      end else begin
        egr_arb_hit_credit_ret[bank] <= out_load && (sel_src == SrcW'(bank)) && sel_flit.last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker path: header FIFO, buffer reads, beat FIFO

  assign egr_trk_dat_ready = !hdr_full;
  assign hdr_push          = trk_egr_dat_valid && egr_trk_dat_ready;

  nb_mem_fifo #(
      .WIDTH(HdrW),
      .DEPTH(HdrDepth)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hdr_push),
      .push_data({trk_egr_dat_poison, trk_egr_dat_hdr}),
      .pop      (hdr_pop),
      .head     (hdr_head_bits),
      .empty    (hdr_empty),
      .full     (hdr_full),
      .count    ()
  );

  // A forced poison (a read that lost its owner to a damaged row) marks both beats
  assign {hdr_head_poison, hdr_head} = hdr_head_bits;

  // An atomic result is one flit taken from beat 0. The modify step answers
  // that read, and only that one, from its old-value store.
  assign egr_lb_rd_atomic = hdr_head.op == NB_DAT_ATOMIC;
  assign read_last        = egr_lb_rd_atomic || read_beat_q;

  // Read data cannot be stalled, so ask only with a slot free for it
  assign egr_lb_rd_valid = !hdr_empty && (32'(trk_count) + 32'(inflight_q) < TrkBeats);
  assign egr_lb_rd       = '{trk: hdr_head.trk, beat: read_beat_q};
  assign read_grant      = egr_lb_rd_valid && lb_egr_rd_ready;
  assign hdr_pop         = read_grant && read_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q     <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q <= read_grant;
      if (read_grant) begin
        read_beat_q     <= !read_last;
        inflight_last_q <= read_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_grant) begin
      inflight_hdr_q    <= hdr_head;
      inflight_poison_q <= hdr_head_poison;
    end
  end

  assign trk_push_flit = '{
          core: inflight_hdr_q.core,
          txn: inflight_hdr_q.txn,
          trk: inflight_hdr_q.trk,
          op: inflight_hdr_q.op,
          state: inflight_hdr_q.state,
          c4: inflight_hdr_q.c4,
          data: lb_egr_rdata.data,
          poison: lb_egr_rdata.poison || inflight_poison_q,
          last: inflight_last_q
      };

  nb_mem_fifo #(
      .WIDTH(MsgW),
      .DEPTH(TrkBeats)
  ) u_trk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inflight_q),
      .push_data(trk_push_flit),
      .pop      (trk_pop),
      .head     (trk_head_bits),
      .empty    (trk_empty),
      .full     (),
      .count    (trk_count)
  );

  assign trk_flit = nb_dat_msg_t'(trk_head_bits);
  assign trk_pop = out_load && (sel_src == SrcTracker);

  // The tracker path competes only with a whole message buffered, so its
  // flits never leave gaps on DAT
  assign trk_line_in = inflight_q && inflight_last_q;
  assign trk_line_out = trk_pop && trk_flit.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_lines_q <= '0;
    end else if (trk_line_in != trk_line_out) begin
      trk_lines_q <= trk_line_in ? trk_lines_q + 1'b1 : trk_lines_q - 1'b1;
    end
  end

  assign line_request[NB_BANKS] = (trk_lines_q != '0);

  // ---------------------------------------------------------------------------
  // DAT arbitration, a line at a time

  nb_mem_rr_pick #(
      .N    (Sources),
      .IDX_W(SrcW)
  ) u_line_pick (
      .request    (line_request),
      .pointer    (rr_pointer_q),
      .grant_valid(pick_valid),
      .grant_index(pick_src)
  );

  assign sel_src = lock_q ? owner_q : pick_src;

  always_comb begin
    sel_valid = 1'b0;
    sel_flit  = trk_flit;
    if (sel_src == SrcTracker) begin
      sel_valid = lock_q ? !trk_empty : pick_valid;
    end else begin
      for (int bank = 0; bank < NB_BANKS; bank++) begin
        if (sel_src == SrcW'(bank)) begin
          sel_valid = bank_flit_valid[bank];
          sel_flit  = bank_flit[bank];
        end
      end
    end
  end

  assign out_free = !slice_l2_dat_valid || l2_slice_dat_ready;
  assign out_load = out_free && sel_valid;
  assign dat_take = slice_l2_dat_valid && l2_slice_dat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_l2_dat_valid <= 1'b0;
      out_from_trk_q     <= 1'b0;
      lock_q             <= 1'b0;
      owner_q            <= '0;
      rr_pointer_q       <= '0;
    end else begin
      if (out_free) begin
        slice_l2_dat_valid <= out_load;
      end
      if (out_load) begin
        out_from_trk_q <= (sel_src == SrcTracker);
        lock_q         <= !sel_flit.last;
        owner_q        <= sel_src;
        if (!lock_q) begin
          rr_pointer_q <= (sel_src == SrcW'(Sources - 1)) ? '0 : sel_src + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      slice_l2_dat_msg <= sel_flit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_trk_dat_done_valid <= 1'b0;
      egr_trk_dat_done_id    <= '0;
    end else begin
      egr_trk_dat_done_valid <= dat_take && out_from_trk_q && slice_l2_dat_msg.last;
      if (dat_take && out_from_trk_q && slice_l2_dat_msg.last) begin
        egr_trk_dat_done_id <= slice_l2_dat_msg.trk;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RSP

  assign egr_trk_rsp_ready = !rsp_full;

  nb_mem_fifo #(
      .WIDTH(RspW),
      .DEPTH(RspDepth)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (trk_egr_rsp_valid && egr_trk_rsp_ready),
      .push_data(trk_egr_rsp),
      .pop      (slice_l2_rsp_valid && l2_slice_rsp_ready),
      .head     (rsp_head_bits),
      .empty    (rsp_empty),
      .full     (rsp_full),
      .count    ()
  );

  assign slice_l2_rsp_valid = !rsp_empty;
  assign slice_l2_rsp_msg   = nb_rsp_msg_t'(rsp_head_bits);

endmodule
