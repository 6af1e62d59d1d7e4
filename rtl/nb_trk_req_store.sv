// Request store of the MSHRs and the record the pipe reads at P1
//
// The part of an MSHR's request that only the pipe reads (partition, stash,
// maintenance kind and the two atomic error flags) is written into a small
// 1R1W array when the arbiter takes the MSHR, and read back in the P0 cycle
// that grants the MSHR a pass. A first pass issues in the very cycle of its
// allocation, before the array holds the row, so it takes a copy of the row
// registered at P0 instead. At P1 we put the pipe's record together from that
// row, the WBB fields and the fields every tracker keeps in flops.

module nb_trk_req_store
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P0
    input logic        arb_trk_alloc_p0,
    input nb_trk_t     arb_trk_alloc_id_p0,
    input nb_trk_rec_t arb_trk_alloc_rec_p0,
    input logic        arb_trk_pass_grant_p0,
    input nb_trk_t     arb_trk_pass_id_p0,

    // P1 operation and the table's record fields
    input  logic             p1_alloc_q,
    input  logic             p1_grant_q,
    input  nb_trk_t          p1_id_q,
    input  nb_pipe_opcode_e  rec_op         [NB_TRACKERS],
    input  nb_core_t         rec_core       [NB_TRACKERS],
    input  nb_txn_t          rec_txn        [NB_TRACKERS],
    input  nb_core_t         cleanup_core   [   NB_MSHRS],
    input  nb_trk_wbb_view_t wbb_rec        [    NB_WBBS],
    output nb_pipe_rec_t     trk_pipe_rec_p1
);

  localparam int unsigned ReqW = $bits(nb_trk_req_t);
  localparam int unsigned MshrIndexW = $clog2(NB_MSHRS);
  localparam int unsigned WbbIndexW = $clog2(NB_WBBS);

  // ---------------------------------------------------------------------
  // Array

  logic                         store_re;
  logic        [MshrIndexW-1:0] store_raddr;
  logic        [      ReqW-1:0] store_rdata;
  logic                         store_we;
  logic        [MshrIndexW-1:0] store_waddr;
  nb_trk_req_t                  store_wdata;

  assign store_we = arb_trk_alloc_p0;
  assign store_waddr = MshrIndexW'(arb_trk_alloc_id_p0);
  assign store_wdata = '{
          part: arb_trk_alloc_rec_p0.part,
          stash: arb_trk_alloc_rec_p0.stash,
          maint_inval: arb_trk_alloc_rec_p0.maint_inval,
          amo_reserved: arb_trk_alloc_rec_p0.amo_reserved,
          amo_misaligned: arb_trk_alloc_rec_p0.amo_misaligned
      };

  assign store_re = arb_trk_pass_grant_p0 && nb_is_mshr(arb_trk_pass_id_p0);
  assign store_raddr = MshrIndexW'(arb_trk_pass_id_p0);

  nb_ram_1r1w #(
      .DEPTH(NB_MSHRS),
      .WIDTH(ReqW)
  ) u_ram (
      .clk  (clk),
      .re   (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata),
      .we   (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata)
  );

  // Row of an MSHR taken at P0, for its first pass
  nb_trk_req_t p1_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_req_q <= '0;
    end else if (arb_trk_alloc_p0) begin
      p1_req_q <= store_wdata;
    end
  end

  // ---------------------------------------------------------------------
  // P1 record. Set/way and scrub passes hold no tracker and read zeros.

  logic                              p1_own;
  logic                              p1_mshr;
  logic             [MshrIndexW-1:0] p1_mshr_index;
  logic             [ WbbIndexW-1:0] p1_wbb_index;
  nb_trk_req_t                       p1_req;
  nb_trk_wbb_view_t                  p1_wbb_rec;

  assign p1_own        = (p1_alloc_q || p1_grant_q) && p1_id_q < nb_trk_t'(NB_TRACKERS);
  assign p1_mshr       = nb_is_mshr(p1_id_q);
  assign p1_mshr_index = MshrIndexW'(p1_id_q);
  assign p1_wbb_index  = WbbIndexW'(p1_id_q - nb_trk_t'(NB_MSHRS));
  assign p1_req        = p1_alloc_q ? p1_req_q : nb_trk_req_t'(store_rdata);
  assign p1_wbb_rec    = wbb_rec[p1_wbb_index];

  always_comb begin
    trk_pipe_rec_p1 = '0;
    if (p1_own) begin
      trk_pipe_rec_p1.op   = rec_op[p1_id_q];
      trk_pipe_rec_p1.core = rec_core[p1_id_q];
      trk_pipe_rec_p1.txn  = rec_txn[p1_id_q];
      if (p1_mshr) begin
        trk_pipe_rec_p1.part           = p1_req.part;
        trk_pipe_rec_p1.stash          = p1_req.stash;
        trk_pipe_rec_p1.maint          = rec_op[p1_id_q] == NB_OP_MAINT_LINE;
        trk_pipe_rec_p1.maint_inval    = p1_req.maint_inval;
        trk_pipe_rec_p1.amo_reserved   = p1_req.amo_reserved;
        trk_pipe_rec_p1.amo_misaligned = p1_req.amo_misaligned;
        trk_pipe_rec_p1.cleanup_core   = cleanup_core[p1_mshr_index];
      end else begin
        trk_pipe_rec_p1.part  = p1_wbb_rec.part;
        trk_pipe_rec_p1.cls   = p1_wbb_rec.cls;
        trk_pipe_rec_p1.dead  = p1_wbb_rec.dead;
        trk_pipe_rec_p1.dirty = p1_wbb_rec.dirty;
        trk_pipe_rec_p1.maint = p1_wbb_rec.maint;
      end
    end
  end

endmodule
