// Read side of the memory port: read table, AR issue and R data routing
//
// Every MSHR owns one slot of the read table, and its number is the ARID. A
// request waits in its slot until no older write to its line is pending, and a
// round-robin pick then moves one request per cycle to the AR register. R
// beats may interleave across IDs, so a beat bit per slot tells beat 0 from
// beat 1. Each beat reaches the line buffer through a two-entry skid buffer,
// which keeps rready registered.

module nb_mem_rd
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trackers
    input  logic        trk_mem_rd_valid,
    output logic        mem_trk_rd_ready,
    input  nb_mem_req_t trk_mem_rd,
    output logic        mem_trk_rd_done_valid,
    output nb_trk_t     mem_trk_rd_done_id,
    output logic        mem_trk_rd_done_err,

    // Line buffer
    output logic      mem_lb_wr_valid,
    input  logic      lb_mem_wr_ready,
    output nb_lb_wr_t mem_lb_wr,

    // AR
    output logic                       slice_mem_arvalid,
    input  logic                       mem_slice_arready,
    output logic     [NB_MEM_ID_W-1:0] slice_mem_arid,
    output nb_addr_t                   slice_mem_araddr,

    // R
    input  logic                       mem_slice_rvalid,
    output logic                       slice_mem_rready,
    input  logic     [NB_MEM_ID_W-1:0] mem_slice_rid,
    input  nb_data_t                   mem_slice_rdata,
    input  logic     [            1:0] mem_slice_rresp,
    input  logic                       mem_slice_ruser,

    // Outstanding cap, already limited to 1..48
    input logic [NB_MEM_ID_W-1:0] rd_cap,

    // Ordering against the write-pending table
    output logic                            rd_wr_look_valid,
    output nb_line_addr_t                   rd_wr_look_line,
    input  logic                            wr_rd_dep_hit,
    input  logic          [NB_MEM_ID_W-1:0] wr_rd_dep_idx,
    input  logic                            wr_rd_free_valid,
    input  logic          [NB_MEM_ID_W-1:0] wr_rd_free_idx,

    // Error event, one cycle per failed beat
    output logic          rd_err_valid,
    output nb_line_addr_t rd_err_line
);

  localparam int unsigned Slots = NB_MSHRS;
  localparam int unsigned IdW = NB_MEM_ID_W;
  localparam int unsigned SkidDepth = 2;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef logic [IdW-1:0] slot_idx_t;

  typedef struct packed {
    slot_idx_t id;
    logic      beat;
    logic      beat_error;
    logic      error;
    nb_data_t  data;
    logic      poison;
  } r_beat_t;

  localparam int unsigned RBeatW = $bits(r_beat_t);

  logic                       live_q;

  // Intake register
  logic                       in_valid_q;
  nb_mem_req_t                in_req_q;
  slot_idx_t                  in_slot;

  // Read table
  logic          [ Slots-1:0] wait_q;
  logic          [ Slots-1:0] open_q;
  logic          [ Slots-1:0] blocked_q;
  logic          [ Slots-1:0] beat_q;
  logic          [ Slots-1:0] error_q;
  slot_idx_t                  dep_q          [Slots];
  nb_line_addr_t              line_q         [Slots];

  // AR issue
  logic                       ar_free;
  logic                       ar_load;
  logic          [ Slots-1:0] pick_request;
  logic                       pick_valid;
  slot_idx_t                  pick_slot;
  slot_idx_t                  pick_pointer_q;
  slot_idx_t                  outstanding_q;
  nb_line_addr_t              ar_line_q;
  slot_idx_t                  line_sel;
  nb_line_addr_t              line_read;
  logic                       err_lookup_q;
  slot_idx_t                  err_slot_q;

  // R intake
  logic                       r_take;
  logic                       r_in_range;
  logic                       r_known;
  logic                       r_beat;
  logic                       r_error;
  logic                       r_last_taken;
  r_beat_t                    r_push_beat;
  logic                       skid_push;
  logic                       skid_pop;
  logic                       skid_empty;
  logic                       skid_full;
  logic          [RBeatW-1:0] skid_head_bits;
  r_beat_t                    skid_head;
  logic                       head_is_last;
  logic                       head_needs_err;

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

  // Every MSHR owns a table slot, so a request is never refused
  assign mem_trk_rd_ready = live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= trk_mem_rd_valid && mem_trk_rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_mem_rd_valid && mem_trk_rd_ready) begin
      in_req_q <= trk_mem_rd;
    end
  end

  assign in_slot          = slot_idx_t'(in_req_q.trk);
  assign rd_wr_look_valid = in_valid_q;
  assign rd_wr_look_line  = in_req_q.line;

  // ---------------------------------------------------------------------------
  // AR issue

  assign pick_request     = wait_q & ~blocked_q;

  nb_mem_rr_pick #(
      .N    (Slots),
      .IDX_W(IdW)
  ) u_ar_pick (
      .request    (pick_request),
      .pointer    (pick_pointer_q),
      .grant_valid(pick_valid),
      .grant_index(pick_slot)
  );

  // One read port of the line table serves AR issue and, for one cycle after
  // a failed beat, the error event. AR issue skips that cycle.
  assign line_sel  = err_lookup_q ? err_slot_q : pick_slot;
  assign line_read = line_q[line_sel];

  assign ar_free   = !slice_mem_arvalid || mem_slice_arready;
  assign ar_load   = ar_free && pick_valid && !err_lookup_q && (outstanding_q < rd_cap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_mem_arvalid <= 1'b0;
      slice_mem_arid    <= '0;
      pick_pointer_q    <= '0;
    end else begin
      if (ar_free) begin
        slice_mem_arvalid <= ar_load;
      end
      if (ar_load) begin
        slice_mem_arid <= pick_slot;
        pick_pointer_q <= (pick_slot == slot_idx_t'(Slots - 1)) ? '0 : pick_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_line_q <= line_read;
    end
  end

  assign slice_mem_araddr = {ar_line_q, NB_LINE_OFFSET_W'(0)};

  // Counted from the AR register load to the last R beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_load != r_last_taken) begin
      outstanding_q <= ar_load ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // R intake

  assign slice_mem_rready = live_q && !skid_full;
  assign r_take = mem_slice_rvalid && slice_mem_rready;
  assign r_in_range = (mem_slice_rid < slot_idx_t'(Slots));
  assign r_known = r_in_range && open_q[mem_slice_rid];
  assign r_beat = r_in_range && beat_q[mem_slice_rid];
  assign r_error = (mem_slice_rresp != RespOkay);
  assign r_last_taken = r_take && r_known && r_beat;

  assign r_push_beat = '{
          id: mem_slice_rid,
          beat: r_beat,
          beat_error: r_error,
          error: r_error || (r_beat && r_in_range && error_q[mem_slice_rid]),
          data: mem_slice_rdata,
          poison: mem_slice_ruser || r_error
      };

  // A beat for an ID with no read open is dropped, and the checker flags it
  assign skid_push = r_take && r_known;

  nb_mem_fifo #(
      .WIDTH(RBeatW),
      .DEPTH(SkidDepth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (skid_push),
      .push_data(r_push_beat),
      .pop      (skid_pop),
      .head     (skid_head_bits),
      .empty    (skid_empty),
      .full     (skid_full),
      .count    ()
  );

  assign skid_head = r_beat_t'(skid_head_bits);

  // ---------------------------------------------------------------------------
  // Line buffer write and completion

  assign head_is_last = skid_head.beat;
  assign head_needs_err = skid_head.beat_error;

  assign mem_lb_wr_valid = !skid_empty;
  assign mem_lb_wr = '{
          trk: nb_trk_t'(skid_head.id),
          beat: skid_head.beat,
          data: skid_head.data,
          poison: skid_head.poison
      };
  assign skid_pop = mem_lb_wr_valid && lb_mem_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_trk_rd_done_valid <= 1'b0;
      mem_trk_rd_done_id    <= '0;
      mem_trk_rd_done_err   <= 1'b0;
    end else begin
      mem_trk_rd_done_valid <= skid_pop && head_is_last;
      if (skid_pop && head_is_last) begin
        mem_trk_rd_done_id  <= nb_trk_t'(skid_head.id);
        mem_trk_rd_done_err <= skid_head.error;
      end
    end
  end

  // Every failed beat is one error event on the read line, two cycles after
  // its pop. The slot keeps its line for this lookup, because the tracker can
  // send a new read for it only after the done that leaves in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_lookup_q <= 1'b0;
      err_slot_q   <= '0;
      rd_err_valid <= 1'b0;
    end else begin
      err_lookup_q <= skid_pop && head_needs_err;
      if (skid_pop && head_needs_err) begin
        err_slot_q <= skid_head.id;
      end
      rd_err_valid <= err_lookup_q;
    end
  end

  always_ff @(posedge clk) begin
    if (err_lookup_q) begin
      rd_err_line <= line_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Read table

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic alloc;
    logic issue;
    logic r_hit;

    assign alloc = in_valid_q && (in_slot == slot_idx_t'(slot));
    assign issue = ar_load && (pick_slot == slot_idx_t'(slot));
    assign r_hit = skid_push && (mem_slice_rid == slot_idx_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[slot]    <= 1'b0;
        open_q[slot]    <= 1'b0;
        blocked_q[slot] <= 1'b0;
        beat_q[slot]    <= 1'b0;
        error_q[slot]   <= 1'b0;
        dep_q[slot]     <= '0;
      end else begin
        if (alloc) begin
          wait_q[slot]    <= 1'b1;
          blocked_q[slot] <= wr_rd_dep_hit;
          dep_q[slot]     <= wr_rd_dep_idx;
        end else begin
          if (issue) begin
            wait_q[slot] <= 1'b0;
          end
          if (wr_rd_free_valid && (dep_q[slot] == wr_rd_free_idx)) begin
            blocked_q[slot] <= 1'b0;
          end
        end

        if (issue) begin
          open_q[slot] <= 1'b1;
        end else if (r_hit && beat_q[slot]) begin
          open_q[slot] <= 1'b0;
        end

        if (r_hit) begin
          beat_q[slot]  <= !beat_q[slot];
          error_q[slot] <= !beat_q[slot] && r_error;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc) begin
        line_q[slot] <= in_req_q.line;
      end
    end
  end

endmodule
