// Modify step of atomics and I/O writes on an MSHR line buffer
//
// Once an MSHR has gathered its old line, it asks for this step. We read the
// beat that holds an atomic's word, or both beats of an I/O write or of an
// atomic whose data must be poisoned, run them through the ALU pipeline and
// write them back, then report the MSHR done. An
// atomic's old value goes to a small RAM by MSHR number, and the egress read
// of that MSHR's one-beat DAT is served from there instead of the line.

module nb_amo_modify
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trackers
    input  nb_io_mshr_vec_t trk_mod_want,
    input  nb_mod_ctl_t     trk_mod_payload   [NB_MSHRS],
    output nb_io_mshr_vec_t mod_trk_load,
    output logic            mod_trk_done_valid,
    output nb_trk_t         mod_trk_done_id,

    // Operand rows of the MSHRs the arbiter takes
    input logic                 arb_mod_alloc_p0,
    input logic [NB_MSHR_W-1:0] arb_mod_alloc_id_p0,
    input nb_amo_args_t         arb_mod_args_p0,

    // Line buffer
    output logic         alu_lb_rd_valid,
    input  logic         lb_alu_rd_ready,
    output nb_lb_rd_t    alu_lb_rd,
    input  logic         lb_alu_rdata_valid,
    input  nb_lb_rdata_t lb_alu_rdata,
    output logic         alu_lb_wr_valid,
    input  logic         lb_alu_wr_ready,
    output nb_lb_wr_t    alu_lb_wr,

    // Written bytes of I/O writes, one cycle after the read
    output logic         mod_io_rd_valid,
    output nb_io_slot_t  mod_io_rd_slot,
    input  nb_io_wline_t io_mod_rd_line,

    // Egress reads of MSHR lines pass through here
    input  logic         egr_lb_rd_valid,
    output logic         lb_egr_rd_ready,
    input  nb_lb_rd_t    egr_lb_rd,
    input  logic         egr_lb_rd_atomic,
    output logic         lb_egr_rdata_valid,
    output nb_lb_rdata_t lb_egr_rdata,
    output logic         amo_lb_rd_valid,
    input  logic         lb_amo_rd_ready,
    output nb_lb_rd_t    amo_lb_rd,
    input  logic         lb_amo_rdata_valid,
    input  nb_lb_rdata_t lb_amo_rdata
);

  localparam int unsigned ReqW = $bits(nb_mod_ctl_t);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned OldW = 64 + 1;

  typedef struct packed {
    nb_trk_t trk;
    logic    beat;
    logic    last;
    logic    atomic;
  } nb_mod_tag_t;

  typedef struct packed {
    nb_lb_wr_t wr;
    logic      last;
  } nb_mod_out_t;

  localparam int unsigned OutW = $bits(nb_mod_out_t);

  // ---------------------------------------------------------------------------
  // Request slot
  // ---------------------------------------------------------------------------

  logic        [NB_MSHRS-1:0][ReqW-1:0] payload;
  logic                                 slot_valid;
  nb_trk_t                              slot_id;
  logic        [    ReqW-1:0]           slot_bits;
  nb_mod_ctl_t                          slot_req;
  logic                                 slot_ready;

  always_comb begin
    for (int m = 0; m < NB_MSHRS; m++) payload[m] = trk_mod_payload[m];
  end

  nb_trk_slot #(
      .N(NB_MSHRS),
      .W(ReqW)
  ) u_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (trk_mod_want),
      .payload(payload),
      .ready  (slot_ready),
      .valid  (slot_valid),
      .id     (slot_id),
      .data   (slot_bits),
      .load   (mod_trk_load)
  );

  assign slot_req = nb_mod_ctl_t'(slot_bits);

  // The load also reads the MSHR's operands, which are ready for ALU stage 1
  nb_amo_args_t operands;

  nb_amo_operands u_operand_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .arb_mod_alloc_p0   (arb_mod_alloc_p0),
      .arb_mod_alloc_id_p0(arb_mod_alloc_id_p0),
      .arb_mod_args_p0    (arb_mod_args_p0),
      .load               (mod_trk_load),
      .operands           (operands)
  );

  // ---------------------------------------------------------------------------
  // Beat reads. A read is issued only with room held for its result, so the
  // pipeline never stalls.
  // ---------------------------------------------------------------------------

  logic              merge_beat_q;
  logic              issue_beat;
  logic              issue_last;
  logic              issue_grant;
  logic [CountW-1:0] held_q;
  logic              out_pop;

  // A write of the whole line gathered nothing, so its buffer is not read
  logic slot_full;

  // An atomic under a damaged mark (force_poison) must leave poison on both
  // beats of the line, so it reads both: the other beat first, passed through
  // as a merge with no written bytes, then the word's beat. merge_beat_q
  // counts the beats of every two-beat request.
  logic slot_two_beat;
  logic issue_atomic;

  assign slot_full     = (slot_req.kind == NB_MOD_MERGE) && slot_req.full;
  assign slot_two_beat = (slot_req.kind == NB_MOD_MERGE) || slot_req.force_poison;
  assign issue_beat    = (slot_req.kind == NB_MOD_MERGE) ? merge_beat_q :
                         (slot_req.beat ^ (slot_req.force_poison && !merge_beat_q));
  assign issue_last    = !slot_two_beat || merge_beat_q;
  assign issue_atomic  = (slot_req.kind == NB_MOD_ATOMIC) && issue_last;

  assign alu_lb_rd_valid = slot_valid && !slot_full && (held_q != CountW'(FifoDepth));
  assign alu_lb_rd = '{trk: slot_id, beat: issue_beat};
  assign issue_grant = slot_valid && (held_q != CountW'(FifoDepth)) &&
                       (slot_full || lb_alu_rd_ready);
  assign slot_ready = issue_grant && issue_last;

  assign mod_io_rd_valid = issue_grant && (slot_req.kind == NB_MOD_MERGE);
  assign mod_io_rd_slot = slot_req.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_beat_q <= 1'b0;
      held_q       <= '0;
    end else begin
      if (issue_grant && slot_two_beat) begin
        merge_beat_q <= !merge_beat_q;
      end
      if (issue_grant != out_pop) begin
        held_q <= issue_grant ? held_q + 1'b1 : held_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: merge written bytes, or hand the beat to the ALU
  // ---------------------------------------------------------------------------

  logic        read_valid_q;
  nb_mod_tag_t read_tag_q;
  nb_mod_ctl_t read_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_grant) begin
      read_tag_q <= '{
          trk: slot_id,
          beat: issue_beat,
          last: issue_last,
          atomic: issue_atomic
      };
      read_req_q <= slot_req;
    end
  end

  nb_data_t                     written_data;
  logic         [NB_STRB_W-1:0] written_strb;
  nb_data_t                     merged_data;
  logic                         merged_poison;
  logic                         old_poison;
  nb_data_t                     old_data;
  nb_amo_args_t                 alu_args;

  assign written_data = io_mod_rd_line.data[read_tag_q.beat];
  assign written_strb = io_mod_rd_line.strb[read_tag_q.beat];
  assign old_data     = read_req_q.full ? '0 : lb_alu_rdata.data;
  assign old_poison   = !read_req_q.full && (lb_alu_rdata.poison || read_req_q.force_poison);

  // A beat written in full drops any poison; a partly written one keeps it
  always_comb begin
    for (int byte_index = 0; byte_index < NB_STRB_W; byte_index++) begin
      merged_data[8*byte_index+:8] = written_strb[byte_index] ?
          written_data[8*byte_index+:8] : old_data[8*byte_index+:8];
    end
    merged_poison = (written_strb != '1) && old_poison;
  end

  // Merged beats ride through the ALU with the reserved operation, which puts
  // the old word back, so both kinds share one latency and one order. The
  // other beat of an atomic under a damaged mark takes the same way, with its
  // data as read and the forced poison.
  logic read_atomic_kind;

  assign read_atomic_kind = read_req_q.kind == NB_MOD_ATOMIC;

  always_comb begin
    alu_args    = operands;
    alu_args.op = read_tag_q.atomic ? operands.op : nb_amo_op_e'(3'd7);
  end

  logic            alu_out_valid;
  nb_data_t        alu_out_beat;
  logic            alu_out_poison;
  logic     [63:0] alu_out_old;

  nb_amo_alu u_alu (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_valid_q),
      .in_beat   (read_atomic_kind ? lb_alu_rdata.data : merged_data),
      .in_poison (read_atomic_kind ? old_poison : merged_poison),
      .in_args   (alu_args),
      .out_valid (alu_out_valid),
      .out_beat  (alu_out_beat),
      .out_poison(alu_out_poison),
      .out_old   (alu_out_old)
  );

  nb_mod_tag_t tag_pipe_q[NB_AMO_ALU_STAGES];

  always_ff @(posedge clk) begin
    tag_pipe_q[0] <= read_tag_q;
    for (int stage = 1; stage < NB_AMO_ALU_STAGES; stage++) begin
      tag_pipe_q[stage] <= tag_pipe_q[stage-1];
    end
  end

  nb_mod_tag_t out_tag;

  assign out_tag = tag_pipe_q[NB_AMO_ALU_STAGES-1];

  // ---------------------------------------------------------------------------
  // Write-back FIFO toward the line buffer
  // ---------------------------------------------------------------------------

  nb_mod_out_t            out_push_data;
  logic        [OutW-1:0] out_head_bits;
  nb_mod_out_t            out_head;
  logic                   out_empty;

  assign out_push_data = '{
          wr: '{
              trk: out_tag.trk,
              beat: out_tag.beat,
              data: alu_out_beat,
              poison: alu_out_poison
          },
          last: out_tag.last
      };

  nb_mem_fifo #(
      .WIDTH(OutW),
      .DEPTH(FifoDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (alu_out_valid),
      .push_data(out_push_data),
      .pop      (out_pop),
      .head     (out_head_bits),
      .empty    (out_empty),
      .full     (),
      .count    ()
  );

  assign out_head        = nb_mod_out_t'(out_head_bits);
  assign alu_lb_wr_valid = !out_empty;
  assign alu_lb_wr       = out_head.wr;
  assign out_pop         = alu_lb_wr_valid && lb_alu_wr_ready;

  // The report goes a cycle after the last write, so a reader that the
  // tracker starts on it sees the new line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_trk_done_valid <= 1'b0;
      mod_trk_done_id    <= '0;
    end else begin
      mod_trk_done_valid <= out_pop && out_head.last;
      if (out_pop && out_head.last) begin
        mod_trk_done_id <= out_head.wr.trk;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Old values and the atomic DAT read
  // ---------------------------------------------------------------------------

  // Only the atomic's own DAT read is redirected, and it is known by its
  // header, not by any state kept here. The tracker queues that DAT after
  // mod_trk_done, so the row always holds the value of the MSHR's present
  // owner, and a later owner's reads go to the line.
  logic            old_write;
  logic            redirect;
  logic            redirect_q;
  logic [OldW-1:0] old_rdata;

  assign old_write = alu_out_valid && out_tag.atomic;
  assign redirect = egr_lb_rd_valid && egr_lb_rd_atomic && !egr_lb_rd.beat && nb_is_mshr(
      egr_lb_rd.trk
  );

  nb_ram_1r1w #(
      .DEPTH(NB_MSHRS),
      .WIDTH(OldW)
  ) u_old_ram (
      .clk  (clk),
      .re   (redirect),
      .raddr(egr_lb_rd.trk[NB_MSHR_W-1:0]),
      .rdata(old_rdata),
      .we   (old_write),
      .waddr(out_tag.trk[NB_MSHR_W-1:0]),
      .wdata({alu_out_old, alu_out_poison})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_q <= 1'b0;
    end else begin
      redirect_q <= redirect;
    end
  end

  assign amo_lb_rd_valid = egr_lb_rd_valid && !redirect;
  assign amo_lb_rd       = egr_lb_rd;
  assign lb_egr_rd_ready = redirect || lb_amo_rd_ready;

  always_comb begin
    lb_egr_rdata_valid = lb_amo_rdata_valid || redirect_q;
    lb_egr_rdata       = lb_amo_rdata;
    if (redirect_q) begin
      lb_egr_rdata.data   = nb_data_t'(old_rdata[OldW-1:1]);
      lb_egr_rdata.poison = old_rdata[0];
    end
  end

endmodule
