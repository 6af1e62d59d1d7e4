// Write side of the I/O slave: AW, W and B
//
// Every accepted AW takes an entry of a small burst table, in AW order. W
// beats of the oldest burst still taking data are gathered one line at a
// time, and each finished line is written to the write staging RAM under an
// I/O slot and offered as a line operation. A burst answers B once all its
// line operations have retired, in AW order. A line operation may issue only
// once the line before it in its burst, and every line of an older burst of
// its AWID, has taken effect, so writes take effect in AW order per ID and in
// beat order within a burst. A line takes effect at its first plan, or at its
// data pass when that plan snoops or merges with memory.

module nb_io_wr
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pipe_all_init_done,

    // AW
    input  logic                          io_slice_awvalid,
    output logic                          slice_io_awready,
    input  logic     [    NB_IO_ID_W-1:0] io_slice_awid,
    input  nb_addr_t                      io_slice_awaddr,
    input  logic     [               7:0] io_slice_awlen,
    input  logic     [               2:0] io_slice_awsize,
    input  logic     [               1:0] io_slice_awburst,
    input  logic     [NB_IO_AWUSER_W-1:0] io_slice_awuser,

    // W
    input  logic                     io_slice_wvalid,
    output logic                     slice_io_wready,
    input  nb_data_t                 io_slice_wdata,
    input  logic     [NB_STRB_W-1:0] io_slice_wstrb,

    // B
    output logic                  slice_io_bvalid,
    input  logic                  io_slice_bready,
    output logic [NB_IO_ID_W-1:0] slice_io_bid,
    output logic [           1:0] slice_io_bresp,

    // Slots and staging
    input  logic                             slot_wr_avail,
    input  nb_io_slot_t                      slot_wr_id,
    output logic                             wr_slot_take,
    output logic         [NB_IO_BURST_W-1:0] wr_slot_burst,
    input  logic                             slot_wr_release_valid,
    input  logic         [NB_IO_BURST_W-1:0] slot_wr_release_burst,
    output logic                             wr_stage_valid,
    output nb_io_slot_t                      wr_stage_slot,
    output nb_io_wline_t                     wr_stage_line,

    // Line operations toward the issue unit
    output logic      wr_issue_valid,
    output nb_io_op_t wr_issue_op,
    input  logic      issue_wr_take,
    input  logic      wr_effect_valid,
    input  logic      wr_effect_wait,
    input  nb_trk_t   wr_effect_mshr,

    // Passes and retirement of the MSHRs that hold a burst back
    input logic            pipe_trk_upd_valid_p4,
    input nb_trk_t         pipe_trk_upd_id_p4,
    input logic            pipe_trk_upd_repass_p4,
    input nb_io_mshr_vec_t trk_io_retire,

    // Burst errors
    output logic          wr_err_valid,
    output nb_line_addr_t wr_err_line
);

  localparam int unsigned OpsW = 8;

  typedef struct packed {
    logic [NB_IO_ID_W-1:0] id;
    nb_addr_t              addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic                  error;
    logic                  stash;
    nb_part_t              part;
  } nb_io_wburst_t;

  typedef logic [NB_IO_BURST_W-1:0] nb_burst_idx_t;

  // ---------------------------------------------------------------------------
  // Burst table: head answers B, data takes W, tail takes AW
  // ---------------------------------------------------------------------------

  logic          [NB_IO_BURSTS-1:0] entry_valid_q;
  logic          [NB_IO_BURSTS-1:0] entry_assembled_q;
  logic          [        OpsW-1:0] entry_ops_q       [NB_IO_BURSTS];
  nb_io_wburst_t                    entry_q           [NB_IO_BURSTS];
  nb_burst_idx_t                    head_q;
  nb_burst_idx_t                    data_q;
  nb_burst_idx_t                    tail_q;
  logic                             full;
  logic                             data_pending;
  logic                             aw_take;
  logic                             aw_error;
  nb_io_wburst_t                    aw_entry;

  assign full             = entry_valid_q[tail_q];
  assign data_pending     = entry_valid_q[data_q] && !entry_assembled_q[data_q];

  assign slice_io_awready = pipe_all_init_done && !full;
  assign aw_take          = io_slice_awvalid && slice_io_awready;
  assign aw_error         = (io_slice_awburst != NB_AXI_BURST_INCR) || (io_slice_awsize > 3'd5);

  always_comb begin
    aw_entry       = '0;
    aw_entry.id    = io_slice_awid;
    aw_entry.addr  = io_slice_awaddr;
    aw_entry.len   = io_slice_awlen;
    aw_entry.size  = io_slice_awsize;
    aw_entry.error = aw_error;
    aw_entry.stash = io_slice_awuser[0];
    aw_entry.part  = io_slice_awuser[NB_IO_AWUSER_W-1:1];
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      entry_q[tail_q] <= aw_entry;
    end
  end

  assign wr_err_valid = aw_take && aw_error;
  assign wr_err_line  = io_slice_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W];

  // ---------------------------------------------------------------------------
  // W beats, gathered a line at a time
  // ---------------------------------------------------------------------------

  nb_io_wburst_t                      cur;
  logic                               started_q;
  nb_addr_t                           addr_q;
  logic          [               8:0] left_q;
  nb_addr_t                           beat_addr;
  logic          [               8:0] beats_left;
  logic          [NB_LINE_OFFSET_W:0] next_low;
  logic                               beat_last;
  logic                               line_ends;
  logic                               window;
  logic                               beat_take;
  logic                               op_room;
  nb_io_wline_t                       acc_q;
  nb_io_wline_t                       acc_next;
  logic                               op_valid_q;
  nb_io_op_t                          op_q;
  nb_burst_idx_t                      op_burst_q;

  assign cur        = entry_q[data_q];
  assign beat_addr  = started_q ? addr_q : cur.addr;
  assign beats_left = started_q ? left_q : 9'(cur.len) + 9'd1;
  assign beat_last  = (beats_left == 9'd1);
  assign window     = beat_addr[NB_LINE_OFFSET_W-1];

  // The next beat starts a new line when the aligned address plus one beat
  // carries out of the line offset
  always_comb begin
    logic [NB_LINE_OFFSET_W-1:0] aligned;
    aligned  = beat_addr[NB_LINE_OFFSET_W-1:0] & ~((NB_LINE_OFFSET_W'(1) << cur.size) - 1'b1);
    next_low = {1'b0, aligned} + ((NB_LINE_OFFSET_W + 1)'(1) << cur.size);
  end

  assign line_ends = beat_last || next_low[NB_LINE_OFFSET_W];
  assign op_room = !op_valid_q || issue_wr_take;

  assign slice_io_wready = pipe_all_init_done && data_pending &&
                           (cur.error || !line_ends || (slot_wr_avail && op_room));
  assign beat_take = io_slice_wvalid && slice_io_wready;

  // This beat's strobed bytes go over what the line already has
  always_comb begin
    acc_next = acc_q;
    for (int byte_index = 0; byte_index < NB_STRB_W; byte_index++) begin
      if (io_slice_wstrb[byte_index]) begin
        acc_next.data[window][8*byte_index+:8] = io_slice_wdata[8*byte_index+:8];
      end
    end
    acc_next.strb[window] = acc_q.strb[window] | io_slice_wstrb;
  end

  logic line_done;

  assign line_done      = beat_take && !cur.error && line_ends;
  assign wr_slot_take   = line_done;
  assign wr_slot_burst  = data_q;
  assign wr_stage_valid = line_done;
  assign wr_stage_slot  = slot_wr_id;
  assign wr_stage_line  = acc_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      addr_q    <= '0;
      left_q    <= '0;
      acc_q     <= '0;
    end else if (beat_take) begin
      started_q <= !beat_last;
      addr_q    <= {beat_addr[NB_ADDR_W-1:NB_LINE_OFFSET_W], NB_LINE_OFFSET_W'(0)} +
                   NB_ADDR_W'(next_low);
      left_q <= beats_left - 9'd1;
      if (line_ends) begin
        acc_q <= '0;
      end else begin
        acc_q <= acc_next;
      end
    end
  end

  // Line operation register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_q       <= '0;
      op_burst_q <= '0;
    end else begin
      if (line_done) begin
        op_valid_q <= 1'b1;
        op_q <= '{
            op: NB_OP_IO_WRITE,
            line: beat_addr[NB_ADDR_W-1:NB_LINE_OFFSET_W],
            part: cur.part,
            stash: cur.stash,
            full: (acc_next.strb[0] == '1) && (acc_next.strb[1] == '1),
            slot: slot_wr_id
        };
        op_burst_q <= data_q;
      end else if (issue_wr_take) begin
        op_valid_q <= 1'b0;
      end
    end
  end

  // Lines that have not taken effect. Lines of a burst issue one at a time,
  // so each burst has at most one such line. It opens when the issue unit
  // takes it and closes at its first plan, or, when that plan snoops or merges
  // with memory, at the MSHR's next plan (its data pass). Retirement closes it
  // too.
  logic          [NB_IO_BURSTS-1:0] open_q;
  logic          [NB_IO_BURSTS-1:0] defer_q;
  nb_trk_t                          defer_mshr_q [NB_IO_BURSTS];
  nb_burst_idx_t                    taken_burst_q;

  always_ff @(posedge clk) begin
    if (issue_wr_take) taken_burst_q <= op_burst_q;
    if (wr_effect_valid) defer_mshr_q[taken_burst_q] <= wr_effect_mshr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      defer_q <= '0;
    end else begin
      for (int entry = 0; entry < NB_IO_BURSTS; entry++) begin
        logic passed;
        logic retired;
        passed  = pipe_trk_upd_valid_p4 && !pipe_trk_upd_repass_p4 &&
                  (pipe_trk_upd_id_p4 == defer_mshr_q[entry]);
        retired = trk_io_retire[defer_mshr_q[entry][NB_MSHR_W-1:0]];
        if (issue_wr_take && (op_burst_q == nb_burst_idx_t'(entry))) begin
          open_q[entry] <= 1'b1;
        end else if (wr_effect_valid && (taken_burst_q == nb_burst_idx_t'(entry))) begin
          open_q[entry]  <= wr_effect_wait;
          defer_q[entry] <= wr_effect_wait;
        end else if (defer_q[entry] && (passed || retired)) begin
          open_q[entry]  <= 1'b0;
          defer_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Same-AWID order: every line of an older burst of the ID has taken effect
  logic older_busy;

  always_comb begin
    nb_burst_idx_t age_op;
    older_busy = 1'b0;
    age_op     = op_burst_q - head_q;
    for (int entry = 0; entry < NB_IO_BURSTS; entry++) begin
      nb_burst_idx_t age;
      age = nb_burst_idx_t'(entry) - head_q;
      if (entry_valid_q[entry] && (age < age_op) &&
          (entry_q[entry].id == entry_q[op_burst_q].id) &&
          (!entry_assembled_q[entry] || open_q[entry])) begin
        older_busy = 1'b1;
      end
    end
  end

  // Beat order: the line before this one in its burst has taken effect
  logic earlier_busy;

  assign earlier_busy   = open_q[op_burst_q];
  assign wr_issue_valid = op_valid_q && !older_busy && !earlier_busy;
  assign wr_issue_op    = op_q;

  // ---------------------------------------------------------------------------
  // Entry state and B
  // ---------------------------------------------------------------------------

  logic b_load;
  logic head_done;

  assign head_done = entry_valid_q[head_q] && entry_assembled_q[head_q] &&
                     (entry_ops_q[head_q] == '0);
  assign b_load = head_done && (!slice_io_bvalid || io_slice_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q     <= '0;
      entry_assembled_q <= '0;
      head_q            <= '0;
      data_q            <= '0;
      tail_q            <= '0;
      for (int entry = 0; entry < NB_IO_BURSTS; entry++) entry_ops_q[entry] <= '0;
    end else begin
      if (aw_take) begin
        entry_valid_q[tail_q]     <= 1'b1;
        entry_assembled_q[tail_q] <= 1'b0;
        tail_q                    <= tail_q + 1'b1;
      end
      if (beat_take && beat_last) begin
        entry_assembled_q[data_q] <= 1'b1;
        data_q                    <= data_q + 1'b1;
      end
      if (b_load) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
      end
      for (int entry = 0; entry < NB_IO_BURSTS; entry++) begin
        logic up;
        logic down;
        up   = line_done && (data_q == nb_burst_idx_t'(entry));
        down = slot_wr_release_valid && (slot_wr_release_burst == nb_burst_idx_t'(entry));
        if (up != down) begin
          entry_ops_q[entry] <= up ? entry_ops_q[entry] + 1'b1 : entry_ops_q[entry] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_io_bvalid <= 1'b0;
      slice_io_bid    <= '0;
      slice_io_bresp  <= NB_AXI_RESP_OKAY;
    end else if (!slice_io_bvalid || io_slice_bready) begin
      slice_io_bvalid <= head_done;
      if (head_done) begin
        slice_io_bid   <= entry_q[head_q].id;
        slice_io_bresp <= entry_q[head_q].error ? NB_AXI_RESP_SLVERR : NB_AXI_RESP_OKAY;
      end
    end
  end

endmodule
