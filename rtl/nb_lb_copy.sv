// Copy engine: moves both beats of a WBB line into an MSHR line

module nb_lb_copy
  import nb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Copy requests
    input  logic    trk_lb_copy_valid,
    output logic    lb_trk_copy_ready,
    input  nb_trk_t trk_lb_copy_src,
    input  nb_trk_t trk_lb_copy_dst,

    // Read of the source line
    output logic         copy_rd_valid,
    input  logic         copy_rd_grant,
    output nb_lb_rd_t    copy_rd,
    input  logic         copy_rdata_valid,
    input  nb_lb_rdata_t copy_rdata,

    // Write of the destination line
    output logic      copy_wr_valid,
    input  logic      copy_wr_grant,
    output nb_lb_wr_t copy_wr,

    // Both beats written
    output logic copy_done,
    output logic copy_done_poison
);

  logic               busy_q;
  nb_trk_t            src_q;
  nb_trk_t            dst_q;
  logic         [1:0] rd_count_q;
  logic               rd_beat_q;
  logic               wr_beat_q;
  logic               slot_full_q[2];
  nb_lb_rdata_t       slot_q     [2];
  logic               accept;

  assign lb_trk_copy_ready = !busy_q;
  assign accept = trk_lb_copy_valid && !busy_q;

  // Reads, one beat at a time in order
  assign copy_rd_valid = busy_q && rd_count_q != 2'd2;
  assign copy_rd.trk = src_q;
  assign copy_rd.beat = rd_count_q[0];

  // Writes, as each beat arrives
  assign copy_wr_valid = busy_q && slot_full_q[wr_beat_q];
  assign copy_wr.trk = dst_q;
  assign copy_wr.beat = wr_beat_q;
  assign copy_wr.data = slot_q[wr_beat_q].data;
  assign copy_wr.poison = slot_q[wr_beat_q].poison;

  assign copy_done = copy_wr_valid && copy_wr_grant && wr_beat_q;
  assign copy_done_poison = slot_q[0].poison || slot_q[1].poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      rd_count_q <= '0;
      wr_beat_q <= 1'b0;
      slot_full_q <= '{1'b0, 1'b0};
    end else begin
      if (accept) begin
        busy_q <= 1'b1;
        rd_count_q <= '0;
        wr_beat_q <= 1'b0;
        slot_full_q <= '{1'b0, 1'b0};
      end else begin
        if (copy_rd_valid && copy_rd_grant) begin
          rd_count_q <= rd_count_q + 2'd1;
        end
        if (copy_rdata_valid) begin
          slot_full_q[rd_beat_q] <= 1'b1;
        end
        if (copy_wr_valid && copy_wr_grant) begin
          wr_beat_q <= 1'b1;
          if (wr_beat_q) begin
            busy_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      src_q <= trk_lb_copy_src;
      dst_q <= trk_lb_copy_dst;
    end
    if (copy_rd_valid && copy_rd_grant) begin
      rd_beat_q <= rd_count_q[0];
    end
    if (copy_rdata_valid) begin
      slot_q[rd_beat_q] <= copy_rdata;
    end
  end

endmodule
