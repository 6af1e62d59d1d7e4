// Write side of the memory port: write-pending table, AW and W issue, B
//
// A write holds a write-pending-table entry from its acceptance to its B, and
// the entry index is its AWID. Entries of one line form a chain through their
// tail bits, and each waits for the B of the one before it. AWs are picked
// round robin from the entries that are free to go, and W beats are read from
// the tracker's buffer in AW order into a small FIFO in front of the W channel,
// from the cycle the AW is presented, without waiting for AWREADY.

module nb_mem_wr
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trackers
    input  logic        trk_mem_wr_valid,
    output logic        mem_trk_wr_ready,
    input  nb_mem_req_t trk_mem_wr,
    output logic        mem_trk_wr_done_valid,
    output nb_trk_t     mem_trk_wr_done_id,

    // Line buffer reads for W
    output logic         mem_lb_rd_valid,
    input  logic         lb_mem_rd_ready,
    output nb_lb_rd_t    mem_lb_rd,
    input  logic         lb_mem_rdata_valid,
    input  nb_lb_rdata_t lb_mem_rdata,

    // AW
    output logic                       slice_mem_awvalid,
    input  logic                       mem_slice_awready,
    output logic     [NB_MEM_ID_W-1:0] slice_mem_awid,
    output nb_addr_t                   slice_mem_awaddr,

    // W
    output logic     slice_mem_wvalid,
    input  logic     mem_slice_wready,
    output nb_data_t slice_mem_wdata,
    output logic     slice_mem_wlast,
    output logic     slice_mem_wuser,

    // B
    input  logic                   mem_slice_bvalid,
    output logic                   slice_mem_bready,
    input  logic [NB_MEM_ID_W-1:0] mem_slice_bid,
    input  logic [            1:0] mem_slice_bresp,

    // Outstanding cap, already limited to 1..48
    input logic [NB_MEM_ID_W-1:0] wr_cap,

    // Ordering lookup for the read in the read intake register
    input  logic                            rd_wr_look_valid,
    input  nb_line_addr_t                   rd_wr_look_line,
    output logic                            wr_rd_dep_hit,
    output logic          [NB_MEM_ID_W-1:0] wr_rd_dep_idx,
    output logic                            wr_rd_free_valid,
    output logic          [NB_MEM_ID_W-1:0] wr_rd_free_idx,

    // Error event, one cycle per failed B
    output logic          wr_err_valid,
    output nb_line_addr_t wr_err_line,

    // Entries in use, from acceptance to B
    output logic [NB_WPT_ENTRIES-1:0] mem_maint_wpt_valid
);

  localparam int unsigned Entries = NB_WPT_ENTRIES;
  localparam int unsigned IdW = NB_MEM_ID_W;
  localparam int unsigned AwQueueDepth = 4;
  localparam int unsigned WFifoDepth = 3;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef logic [IdW-1:0] entry_idx_t;

  typedef struct packed {
    nb_trk_t  trk;
    logic     last;
    logic     poison;
    nb_data_t data;
  } w_beat_t;

  localparam int unsigned WBeatW = $bits(w_beat_t);
  localparam int unsigned TrkW = $bits(nb_trk_t);

  logic                                       live_q;

  // Intake register
  logic                                       in_valid_q;
  nb_mem_req_t                                in_req_q;
  logic                                       in_take;

  // Write-pending table
  logic          [               Entries-1:0] valid_q;
  logic          [               Entries-1:0] issued_q;
  logic          [               Entries-1:0] tail_q;
  logic          [               Entries-1:0] blocked_q;
  entry_idx_t                                 dep_q           [Entries];
  nb_line_addr_t                              line_q          [Entries];
  nb_trk_t                                    trk_q           [Entries];
  entry_idx_t                                 free_cnt_q;
  entry_idx_t                                 alloc_idx;
  logic          [               Entries-1:0] live_tail;
  logic          [               Entries-1:0] write_match;
  logic          [               Entries-1:0] read_match;
  logic                                       write_dep_hit;
  entry_idx_t                                 write_dep_idx;
  entry_idx_t                                 read_match_idx;
  logic                                       read_alloc_hit;

  // B stage
  logic                                       b_take;
  logic                                       b_valid_q;
  entry_idx_t                                 b_id_q;
  logic                                       b_error_q;
  logic                                       b_in_range;
  logic                                       free_now;
  logic          [               Entries-1:0] free_vec;

  // AW issue
  logic                                       aw_free;
  logic                                       aw_load;
  logic          [               Entries-1:0] pick_request;
  logic                                       pick_valid;
  entry_idx_t                                 pick_idx;
  entry_idx_t                                 pick_pointer_q;
  entry_idx_t                                 outstanding_q;
  nb_line_addr_t                              aw_line_q;
  entry_idx_t                                 line_sel;
  nb_line_addr_t                              line_read;
  logic                                       err_lookup_q;
  entry_idx_t                                 err_idx_q;

  // W sequencing
  logic                                       awq_empty;
  logic          [$clog2(AwQueueDepth+1)-1:0] awq_count;
  logic          [                  TrkW-1:0] awq_head_bits;
  logic                                       fetch_beat_q;
  logic                                       fetch_grant;
  logic                                       inflight_q;
  logic                                       inflight_last_q;
  nb_trk_t                                    inflight_trk_q;
  logic          [  $clog2(WFifoDepth+1)-1:0] wfifo_count;
  logic                                       wfifo_empty;
  logic                                       wfifo_room;
  logic          [                WBeatW-1:0] wfifo_head_bits;
  w_beat_t                                    wfifo_head;
  w_beat_t                                    wfifo_push_beat;
  logic                                       w_take;

  // Reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Intake

  // The registered write always finds an entry next cycle, so take a new one
  // only while an entry is left beyond the one it will use
  assign mem_trk_wr_ready = live_q && (free_cnt_q > entry_idx_t'(in_valid_q));
  assign in_take          = trk_mem_wr_valid && mem_trk_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_take;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      in_req_q <= trk_mem_wr;
    end
  end

  // Lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        alloc_idx = entry_idx_t'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cnt_q <= entry_idx_t'(Entries);
    end else if (in_valid_q != free_now) begin
      free_cnt_q <= in_valid_q ? free_cnt_q - 1'b1 : free_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Line lookups. Only chain tails match, and an entry freed this cycle no
  // longer counts. The write in the intake register is allocated this cycle,
  // so a read looking up the same line waits for it as well.

  assign live_tail = valid_q & tail_q & ~free_vec;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      write_match[i] = live_tail[i] && in_valid_q && (line_q[i] == in_req_q.line);
      read_match[i]  = live_tail[i] && rd_wr_look_valid && (line_q[i] == rd_wr_look_line);
    end
  end

  always_comb begin
    write_dep_idx  = '0;
    read_match_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      write_dep_idx |= write_match[i] ? entry_idx_t'(i) : '0;
      read_match_idx |= read_match[i] ? entry_idx_t'(i) : '0;
    end
  end

  assign write_dep_hit    = |write_match;
  assign read_alloc_hit   = in_valid_q && rd_wr_look_valid && (in_req_q.line == rd_wr_look_line);
  assign wr_rd_dep_hit    = read_alloc_hit || (|read_match);
  assign wr_rd_dep_idx    = read_alloc_hit ? alloc_idx : read_match_idx;

  // ---------------------------------------------------------------------------
  // B

  assign slice_mem_bready = live_q;
  assign b_take           = mem_slice_bvalid && slice_mem_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= b_take;
      if (b_take) begin
        b_id_q    <= mem_slice_bid;
        b_error_q <= (mem_slice_bresp != RespOkay);
      end
    end
  end

  // A B for an entry with no AW out is ignored, and the checker flags it
  assign b_in_range = (b_id_q < entry_idx_t'(Entries));
  assign free_now   = b_valid_q && b_in_range && valid_q[b_id_q] && issued_q[b_id_q];

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      free_vec[i] = free_now && (b_id_q == entry_idx_t'(i));
    end
  end

  assign wr_rd_free_valid = free_now;
  assign wr_rd_free_idx = b_id_q;

  // An entry drops for at least one cycle between two writes, because the
  // lowest-free pick sees it free only after the B has cleared it
  assign mem_maint_wpt_valid = valid_q;

  // The line is read a cycle after the entry is freed. A new write can take
  // the entry in that cycle, but its line is written only at the end of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_lookup_q <= 1'b0;
      err_idx_q    <= '0;
      wr_err_valid <= 1'b0;
    end else begin
      err_lookup_q <= free_now && b_error_q;
      if (free_now && b_error_q) begin
        err_idx_q <= b_id_q;
      end
      wr_err_valid <= err_lookup_q;
    end
  end

  always_ff @(posedge clk) begin
    if (err_lookup_q) begin
      wr_err_line <= line_read;
    end
  end

  // ---------------------------------------------------------------------------
  // AW issue

  assign pick_request = valid_q & ~issued_q & ~blocked_q;

  nb_mem_rr_pick #(
      .N    (Entries),
      .IDX_W(IdW)
  ) u_aw_pick (
      .request    (pick_request),
      .pointer    (pick_pointer_q),
      .grant_valid(pick_valid),
      .grant_index(pick_idx)
  );

  // One read port of the line table serves AW issue and, for one cycle after
  // a failed B, the error event. AW issue skips that cycle.
  assign line_sel = err_lookup_q ? err_idx_q : pick_idx;
  assign line_read = line_q[line_sel];

  // A loaded AW joins the W queue at once, so it needs a free place there
  assign aw_free = !slice_mem_awvalid || mem_slice_awready;
  assign aw_load = aw_free && pick_valid && !err_lookup_q && (outstanding_q < wr_cap) &&
                   (32'(awq_count) < AwQueueDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_mem_awvalid <= 1'b0;
      slice_mem_awid    <= '0;
      pick_pointer_q    <= '0;
    end else begin
      if (aw_free) begin
        slice_mem_awvalid <= aw_load;
      end
      if (aw_load) begin
        slice_mem_awid <= pick_idx;
        pick_pointer_q <= (pick_idx == entry_idx_t'(Entries - 1)) ? '0 : pick_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_line_q <= line_read;
    end
  end

  assign slice_mem_awaddr = {aw_line_q, NB_LINE_OFFSET_W'(0)};

  // Counted from the AW register load to the B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (aw_load != free_now) begin
      outstanding_q <= aw_load ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table entries

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic alloc;
    logic issue;

    assign alloc = in_valid_q && (alloc_idx == entry_idx_t'(entry));
    assign issue = aw_load && (pick_idx == entry_idx_t'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[entry]   <= 1'b0;
        issued_q[entry]  <= 1'b0;
        tail_q[entry]    <= 1'b0;
        blocked_q[entry] <= 1'b0;
        dep_q[entry]     <= '0;
      end else if (alloc) begin
        valid_q[entry]   <= 1'b1;
        issued_q[entry]  <= 1'b0;
        tail_q[entry]    <= 1'b1;
        blocked_q[entry] <= write_dep_hit;
        dep_q[entry]     <= write_dep_idx;
      end else begin
        if (free_vec[entry]) begin
          valid_q[entry] <= 1'b0;
          tail_q[entry]  <= 1'b0;
        end else if (write_match[entry]) begin
          tail_q[entry] <= 1'b0;
        end
        if (issue) begin
          issued_q[entry] <= 1'b1;
        end
        if (free_now && (dep_q[entry] == b_id_q)) begin
          blocked_q[entry] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc) begin
        line_q[entry] <= in_req_q.line;
        trk_q[entry]  <= in_req_q.trk;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // W sequencing: AW order, two beats each
  // A write joins the W queue when its AW is loaded, not when it is taken.
  // AXI lets a slave hold AWREADY until it sees WVALID, so W must never wait
  // for the AW handshake.

  nb_mem_fifo #(
      .WIDTH(TrkW),
      .DEPTH(AwQueueDepth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_load),
      .push_data(TrkW'(trk_q[pick_idx])),
      .pop      (fetch_grant && fetch_beat_q),
      .head     (awq_head_bits),
      .empty    (awq_empty),
      .full     (),
      .count    (awq_count)
  );

  // Read data comes back one cycle after the grant and cannot wait, so ask
  // only while the W FIFO has a slot for it
  assign wfifo_room      = (32'(wfifo_count) + 32'(inflight_q)) < WFifoDepth;
  assign mem_lb_rd_valid = !awq_empty && wfifo_room;
  assign mem_lb_rd       = '{trk: nb_trk_t'(awq_head_bits), beat: fetch_beat_q};
  assign fetch_grant     = mem_lb_rd_valid && lb_mem_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_q    <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_trk_q  <= '0;
    end else begin
      inflight_q <= fetch_grant;
      if (fetch_grant) begin
        fetch_beat_q    <= !fetch_beat_q;
        inflight_last_q <= fetch_beat_q;
        inflight_trk_q  <= nb_trk_t'(awq_head_bits);
      end
    end
  end

  assign wfifo_push_beat = '{
          trk: inflight_trk_q,
          last: inflight_last_q,
          poison: lb_mem_rdata.poison,
          data: lb_mem_rdata.data
      };

  nb_mem_fifo #(
      .WIDTH(WBeatW),
      .DEPTH(WFifoDepth)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inflight_q),
      .push_data(wfifo_push_beat),
      .pop      (w_take),
      .head     (wfifo_head_bits),
      .empty    (wfifo_empty),
      .full     (),
      .count    (wfifo_count)
  );

  assign wfifo_head       = w_beat_t'(wfifo_head_bits);
  assign slice_mem_wvalid = !wfifo_empty;
  assign slice_mem_wdata  = wfifo_head.data;
  // Last and poison come from storage without reset, so we qualify them with
  // valid to leave reset with every control output known
  assign slice_mem_wlast  = slice_mem_wvalid && wfifo_head.last;
  assign slice_mem_wuser  = slice_mem_wvalid && wfifo_head.poison;
  assign w_take           = slice_mem_wvalid && mem_slice_wready;

  // The tracker may reuse its buffer once the last beat is on the W channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_trk_wr_done_valid <= 1'b0;
      mem_trk_wr_done_id    <= '0;
    end else begin
      mem_trk_wr_done_valid <= w_take && wfifo_head.last;
      if (w_take && wfifo_head.last) begin
        mem_trk_wr_done_id <= wfifo_head.trk;
      end
    end
  end

endmodule
