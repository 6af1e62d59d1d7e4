// Read side of the I/O slave: AR and R
//
// Every accepted AR takes an entry of a small burst table, in AR order. A
// generator walks the lines of the oldest burst not yet split and offers one
// line operation per line, each under an I/O slot. The R engine walks the
// bursts in the same order: once the MSHR of the current line has its data,
// it reads the 32-byte window of every beat from the line buffer, then lets
// the MSHR go. Bursts therefore return whole and in AR order.

module nb_io_rd
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pipe_all_init_done,

    // AR
    input  logic                      io_slice_arvalid,
    output logic                      slice_io_arready,
    input  logic     [NB_IO_ID_W-1:0] io_slice_arid,
    input  nb_addr_t                  io_slice_araddr,
    input  logic     [           7:0] io_slice_arlen,
    input  logic     [           2:0] io_slice_arsize,
    input  logic     [           1:0] io_slice_arburst,

    // R
    output logic                      slice_io_rvalid,
    input  logic                      io_slice_rready,
    output logic     [NB_IO_ID_W-1:0] slice_io_rid,
    output nb_data_t                  slice_io_rdata,
    output logic     [           1:0] slice_io_rresp,
    output logic                      slice_io_rlast,
    output logic                      slice_io_ruser,

    // Slots
    input  logic        slot_rd_avail,
    input  nb_io_slot_t slot_rd_id,
    output logic        rd_slot_take,

    // Line operations toward the issue unit, and the MSHR each one got
    output logic      rd_issue_valid,
    output nb_io_op_t rd_issue_op,
    output logic      rd_issue_follows,
    input  logic      issue_rd_take,
    input  logic      issue_rd_bound,
    input  nb_trk_t   issue_rd_mshr,

    // Trackers and line buffer
    input  nb_io_mshr_vec_t trk_io_ready,
    input  nb_io_mshr_vec_t trk_io_poison,
    output nb_io_mshr_vec_t io_trk_done,
    output logic            io_lb_rd_valid,
    input  logic            lb_io_rd_ready,
    output nb_lb_rd_t       io_lb_rd,
    input  logic            lb_io_rdata_valid,
    input  nb_lb_rdata_t    lb_io_rdata,

    // Burst errors
    output logic          rd_err_valid,
    output nb_line_addr_t rd_err_line
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [NB_IO_ID_W-1:0] id;
    nb_addr_t              addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic                  error;
    nb_line_addr_t         last_line;
  } nb_io_rburst_t;

  typedef struct packed {
    logic [NB_IO_ID_W-1:0] id;
    nb_data_t              data;
    logic [1:0]            resp;
    logic                  last;
    logic                  poison;
  } nb_io_rbeat_t;

  typedef logic [NB_IO_BURST_W-1:0] nb_burst_idx_t;

  localparam int unsigned BeatW = $bits(nb_io_rbeat_t);

  // ---------------------------------------------------------------------------
  // Burst table: head drives R, split feeds the generator, tail takes AR
  // ---------------------------------------------------------------------------

  logic          [NB_IO_BURSTS-1:0] entry_valid_q;
  logic          [NB_IO_BURSTS-1:0] entry_split_q;
  nb_io_rburst_t                    entry_q       [NB_IO_BURSTS];
  nb_burst_idx_t                    head_q;
  nb_burst_idx_t                    split_q;
  nb_burst_idx_t                    tail_q;
  logic                             ar_take;
  logic                             ar_error;
  nb_addr_t                         ar_aligned;
  nb_addr_t                         ar_last_addr;
  nb_io_rburst_t                    ar_entry;

  assign slice_io_arready = pipe_all_init_done && !entry_valid_q[tail_q];
  assign ar_take = io_slice_arvalid && slice_io_arready;
  assign ar_error = (io_slice_arburst != NB_AXI_BURST_INCR) || (io_slice_arsize > 3'd5);
  assign ar_aligned = io_slice_araddr & ~((NB_ADDR_W'(1) << io_slice_arsize) - 1'b1);
  assign ar_last_addr     = (io_slice_arlen == '0) ? io_slice_araddr :
                            ar_aligned + (NB_ADDR_W'(io_slice_arlen) << io_slice_arsize);

  always_comb begin
    ar_entry           = '0;
    ar_entry.id        = io_slice_arid;
    ar_entry.addr      = io_slice_araddr;
    ar_entry.len       = io_slice_arlen;
    ar_entry.size      = io_slice_arsize;
    ar_entry.error     = ar_error;
    ar_entry.last_line = ar_last_addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      entry_q[tail_q] <= ar_entry;
    end
  end

  assign rd_err_valid = ar_take && ar_error;
  assign rd_err_line  = io_slice_araddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];

  // ---------------------------------------------------------------------------
  // Line generator
  // ---------------------------------------------------------------------------

  nb_io_rburst_t split;
  logic          split_pending;
  logic          split_started_q;
  nb_line_addr_t split_line_q;
  nb_line_addr_t gen_line;
  logic          gen_last;
  logic          gen_push;
  logic          op_valid_q;
  nb_io_op_t     op_q;
  logic          op_follows_q;
  logic          split_done;

  assign split = entry_q[split_q];
  assign split_pending = entry_valid_q[split_q] && !entry_split_q[split_q];
  assign gen_line = split_started_q ? split_line_q : split.addr[NB_ADDR_W-1:NB_LINE_OFFSET_W];
  assign gen_last = (gen_line == split.last_line);
  assign gen_push      = split_pending && !split.error && slot_rd_avail &&
                         (!op_valid_q || issue_rd_take);
  assign split_done = (split_pending && split.error) || (gen_push && gen_last);
  assign rd_slot_take = gen_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q         <= '0;
      split_started_q <= 1'b0;
      split_line_q    <= '0;
      op_valid_q      <= 1'b0;
      op_q            <= '0;
      op_follows_q    <= 1'b0;
    end else begin
      if (split_done) begin
        split_q         <= split_q + 1'b1;
        split_started_q <= 1'b0;
      end else if (gen_push) begin
        split_started_q <= 1'b1;
        split_line_q    <= gen_line + 1'b1;
      end
      if (gen_push) begin
        op_valid_q <= 1'b1;
        op_q <= '{
            op: NB_OP_IO_READ,
            line: gen_line,
            part: '0,
            stash: 1'b0,
            full: 1'b0,
            slot: slot_rd_id
        };
        op_follows_q <= split_started_q;
      end else if (issue_rd_take) begin
        op_valid_q <= 1'b0;
      end
    end
  end

  assign rd_issue_valid   = op_valid_q;
  assign rd_issue_op      = op_q;
  assign rd_issue_follows = op_follows_q;

  // MSHRs of issued line operations, in order
  localparam int unsigned MshrDepth = NB_IO_SLOTS;

  logic    [NB_TRK_W-1:0] mshr_head_bits;
  logic                   mshr_empty;
  logic                   mshr_pop;
  nb_trk_t                mshr_head;

  nb_mem_fifo #(
      .WIDTH(NB_TRK_W),
      .DEPTH(MshrDepth)
  ) u_mshr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_rd_bound),
      .push_data(issue_rd_mshr),
      .pop      (mshr_pop),
      .head     (mshr_head_bits),
      .empty    (mshr_empty),
      .full     (),
      .count    ()
  );

  assign mshr_head = nb_trk_t'(mshr_head_bits);

  // ---------------------------------------------------------------------------
  // R engine
  // ---------------------------------------------------------------------------

  nb_io_rburst_t                      cur;
  logic                               cur_valid;
  logic                               started_q;
  nb_addr_t                           addr_q;
  logic          [               8:0] left_q;
  nb_addr_t                           beat_addr;
  logic          [               8:0] beats_left;
  logic                               beat_last;
  logic          [NB_LINE_OFFSET_W:0] next_low;
  logic                               line_ends;
  logic          [     OutCountW-1:0] held_q;
  logic                               room;
  logic                               line_ready;
  logic                               beat_go;
  logic                               err_go;
  logic                               read_go;
  logic                               out_pop;

  assign cur        = entry_q[head_q];
  assign cur_valid  = entry_valid_q[head_q] && (!cur.error || entry_split_q[head_q]);
  assign beat_addr  = started_q ? addr_q : cur.addr;
  assign beats_left = started_q ? left_q : 9'(cur.len) + 9'd1;
  assign beat_last  = (beats_left == 9'd1);

  always_comb begin
    logic [NB_LINE_OFFSET_W-1:0] aligned;
    aligned  = beat_addr[NB_LINE_OFFSET_W-1:0] & ~((NB_LINE_OFFSET_W'(1) << cur.size) - 1'b1);
    next_low = {1'b0, aligned} + ((NB_LINE_OFFSET_W + 1)'(1) << cur.size);
  end

  assign line_ends      = beat_last || next_low[NB_LINE_OFFSET_W];
  assign room           = (held_q != OutCountW'(OutDepth));
  assign line_ready     = !mshr_empty && trk_io_ready[mshr_head[NB_MSHR_W-1:0]];

  // A read is granted by the line buffer; error beats need only room
  assign err_go         = cur_valid && cur.error && room;
  assign io_lb_rd_valid = cur_valid && !cur.error && room && line_ready;
  assign io_lb_rd       = '{trk: mshr_head, beat: beat_addr[NB_LINE_OFFSET_W-1]};
  assign read_go        = io_lb_rd_valid && lb_io_rd_ready;
  assign beat_go        = err_go || read_go;
  assign mshr_pop       = read_go && line_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      addr_q    <= '0;
      left_q    <= '0;
    end else if (beat_go) begin
      started_q <= !beat_last;
      addr_q    <= {beat_addr[NB_ADDR_W-1:NB_LINE_OFFSET_W], NB_LINE_OFFSET_W'(0)} +
                   NB_ADDR_W'(next_low);
      left_q <= beats_left - 9'd1;
    end
  end

  // The MSHR is let go a cycle after its last read, once the data is out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_trk_done <= '0;
    end else begin
      for (int m = 0; m < NB_MSHRS; m++) begin
        io_trk_done[m] <= mshr_pop && (mshr_head == nb_trk_t'(m));
      end
    end
  end

  // Beat side data waits one cycle for the buffer
  logic         pend_valid_q;
  logic         pend_read_q;
  nb_io_rbeat_t pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_read_q  <= 1'b0;
      pend_q       <= '0;
    end else begin
      pend_valid_q <= beat_go;
      if (beat_go) begin
        pend_read_q   <= read_go;
        pend_q.id     <= cur.id;
        pend_q.data   <= '0;
        pend_q.resp   <= cur.error ? NB_AXI_RESP_SLVERR : NB_AXI_RESP_OKAY;
        pend_q.last   <= beat_last;
        pend_q.poison <= read_go && trk_io_poison[mshr_head[NB_MSHR_W-1:0]];
      end
    end
  end

  nb_io_rbeat_t out_push;

  always_comb begin
    out_push = pend_q;
    if (pend_read_q) begin
      out_push.data   = lb_io_rdata.data;
      out_push.poison = pend_q.poison || lb_io_rdata.poison;
    end
  end

  logic         [BeatW-1:0] out_head_bits;
  logic                     out_empty;
  nb_io_rbeat_t             out_head;

  nb_mem_fifo #(
      .WIDTH(BeatW),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pend_valid_q),
      .push_data(out_push),
      .pop      (out_pop),
      .head     (out_head_bits),
      .empty    (out_empty),
      .full     (),
      .count    ()
  );

  assign out_head        = nb_io_rbeat_t'(out_head_bits);
  assign slice_io_rvalid = !out_empty;
  assign slice_io_rid    = out_head.id;
  assign slice_io_rdata  = out_head.data;
  assign slice_io_rresp  = out_head.resp;
  // Qualified with valid, as on the memory port's W channel, because the
  // beat storage has no reset
  assign slice_io_rlast  = slice_io_rvalid && out_head.last;
  assign slice_io_ruser  = slice_io_rvalid && out_head.poison;
  assign out_pop         = slice_io_rvalid && io_slice_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (beat_go != out_pop) begin
      held_q <= beat_go ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_split_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else begin
      if (ar_take) begin
        entry_valid_q[tail_q] <= 1'b1;
        entry_split_q[tail_q] <= 1'b0;
        tail_q                <= tail_q + 1'b1;
      end
      if (split_done) begin
        entry_split_q[split_q] <= 1'b1;
      end
      if (beat_go && beat_last) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
      end
    end
  end

endmodule
