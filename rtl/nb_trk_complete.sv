// Requests of the trackers toward the memory port, line buffer and egress
//
// Each consumer has one registered slot filled by a round-robin pick over the
// trackers that ask for it. Memory reads, copies and DAT come only from MSHRs,
// memory writes and RSP from any tracker. A slot reports the tracker it loads,
// so that tracker stops asking.

module nb_trk_complete
  import nb_pkg::*;
  import nb_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // What each tracker asks for
    input nb_trk_vec_t   want_rd,
    input nb_trk_vec_t   want_copy,
    input nb_trk_vec_t   want_dat,
    input nb_trk_vec_t   want_rsp,
    input nb_trk_vec_t   want_wr,
    input nb_line_addr_t line      [NB_TRACKERS],
    input nb_trk_t       copy_src  [NB_TRACKERS],
    input nb_dat_hdr_t   dat_hdr   [NB_TRACKERS],
    input nb_trk_vec_t   dat_poison,
    input nb_rsp_msg_t   rsp_msg   [NB_TRACKERS],

    // Slot loads, one tracker each at most
    output nb_trk_vec_t rd_load,
    output nb_trk_vec_t copy_load,
    output nb_trk_vec_t dat_load,
    output nb_trk_vec_t rsp_load,
    output nb_trk_vec_t wr_load,
    output nb_trk_t     rsp_id,

    // Memory port
    output logic        trk_mem_rd_valid,
    input  logic        mem_trk_rd_ready,
    output nb_mem_req_t trk_mem_rd,
    output logic        trk_mem_wr_valid,
    input  logic        mem_trk_wr_ready,
    output nb_mem_req_t trk_mem_wr,

    // Line buffer copies
    output logic    trk_lb_copy_valid,
    input  logic    lb_trk_copy_ready,
    output nb_trk_t trk_lb_copy_src,
    output nb_trk_t trk_lb_copy_dst,

    // Egress
    output logic        trk_egr_dat_valid,
    input  logic        egr_trk_dat_ready,
    output nb_dat_hdr_t trk_egr_dat_hdr,
    output logic        trk_egr_dat_poison,
    output logic        trk_egr_rsp_valid,
    input  logic        egr_trk_rsp_ready,
    output nb_rsp_msg_t trk_egr_rsp
);

  localparam int unsigned DatW = $bits(nb_dat_hdr_t) + 1;
  localparam int unsigned RspW = $bits(nb_rsp_msg_t);
  localparam int unsigned MemW = $bits(nb_mem_req_t);

  logic         [NB_TRACKERS-1:0][    MemW-1:0] mem_payload;
  logic         [NB_TRACKERS-1:0][    RspW-1:0] rsp_payload;
  logic         [   NB_MSHRS-1:0][    DatW-1:0] dat_payload;
  logic         [   NB_MSHRS-1:0][NB_TRK_W-1:0] copy_payload;
  nb_mshr_vec_t                                 rd_load_mshr;
  nb_mshr_vec_t                                 copy_load_mshr;
  nb_mshr_vec_t                                 dat_load_mshr;
  logic         [       DatW-1:0]               dat_data;
  nb_trk_t                                      rd_id;
  nb_trk_t                                      wr_id;
  nb_trk_t                                      dat_id;

  always_comb begin
    for (int t = 0; t < NB_TRACKERS; t++) begin
      mem_payload[t] = {nb_trk_t'(t), line[t]};
      rsp_payload[t] = rsp_msg[t];
    end
    for (int m = 0; m < NB_MSHRS; m++) begin
      dat_payload[m]  = {dat_hdr[m], dat_poison[m]};
      copy_payload[m] = copy_src[m];
    end
  end

  // Memory reads
  nb_trk_slot #(
      .N(NB_MSHRS),
      .W(MemW)
  ) u_rd_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (want_rd[NB_MSHRS-1:0]),
      .payload(mem_payload[NB_MSHRS-1:0]),
      .ready  (mem_trk_rd_ready),
      .valid  (trk_mem_rd_valid),
      .id     (rd_id),
      .data   (trk_mem_rd),
      .load   (rd_load_mshr)
  );

  // Memory writes
  nb_trk_slot #(
      .N(NB_TRACKERS),
      .W(MemW)
  ) u_wr_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (want_wr),
      .payload(mem_payload),
      .ready  (mem_trk_wr_ready),
      .valid  (trk_mem_wr_valid),
      .id     (wr_id),
      .data   (trk_mem_wr),
      .load   (wr_load)
  );

  // Copies from a forwarding WBB
  nb_trk_slot #(
      .N(NB_MSHRS),
      .W(NB_TRK_W)
  ) u_copy_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (want_copy[NB_MSHRS-1:0]),
      .payload(copy_payload),
      .ready  (lb_trk_copy_ready),
      .valid  (trk_lb_copy_valid),
      .id     (trk_lb_copy_dst),
      .data   (trk_lb_copy_src),
      .load   (copy_load_mshr)
  );

  // DAT from an MSHR buffer
  nb_trk_slot #(
      .N(NB_MSHRS),
      .W(DatW)
  ) u_dat_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (want_dat[NB_MSHRS-1:0]),
      .payload(dat_payload),
      .ready  (egr_trk_dat_ready),
      .valid  (trk_egr_dat_valid),
      .id     (dat_id),
      .data   (dat_data),
      .load   (dat_load_mshr)
  );

  assign {trk_egr_dat_hdr, trk_egr_dat_poison} = dat_data;

  // RSP
  nb_trk_slot #(
      .N(NB_TRACKERS),
      .W(RspW)
  ) u_rsp_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (want_rsp),
      .payload(rsp_payload),
      .ready  (egr_trk_rsp_ready),
      .valid  (trk_egr_rsp_valid),
      .id     (rsp_id),
      .data   (trk_egr_rsp),
      .load   (rsp_load)
  );

  assign rd_load   = nb_trk_vec_t'(rd_load_mshr);
  assign copy_load = nb_trk_vec_t'(copy_load_mshr);
  assign dat_load  = nb_trk_vec_t'(dat_load_mshr);

endmodule
