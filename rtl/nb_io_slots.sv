// I/O slots: one per line operation in flight, at most IO_CAP of them
//
// The write side takes the lowest free slot and the read side the highest, so
// both can take one in the same cycle. Once a line operation passes P1 its
// slot is bound to its MSHR, and the slot comes free when that MSHR retires.
// A write slot's release also tells the write side which burst it belonged to.

module nb_io_slots
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [5:0] reg_io_cap,

    // Takes
    output logic                            slot_wr_avail,
    output nb_io_slot_t                     slot_wr_id,
    input  logic                            wr_slot_take,
    input  logic        [NB_IO_BURST_W-1:0] wr_slot_burst,
    output logic                            slot_rd_avail,
    output nb_io_slot_t                     slot_rd_id,
    input  logic                            rd_slot_take,

    // Binding and retirement
    input logic            issue_bind_valid,
    input nb_io_slot_t     issue_bind_slot,
    input nb_trk_t         issue_bind_mshr,
    input nb_io_mshr_vec_t trk_io_retire,

    // Released write slots
    output logic                     slot_wr_release_valid,
    output logic [NB_IO_BURST_W-1:0] slot_wr_release_burst
);

  localparam int unsigned CountW = NB_IO_SLOT_W + 1;

  nb_io_slot_vec_t                     free_q;
  logic            [       CountW-1:0] used_q;
  logic            [  NB_IO_SLOTS-1:0] slot_write_q;
  logic            [NB_IO_BURST_W-1:0] slot_burst_q [NB_IO_SLOTS];
  nb_io_mshr_vec_t                     mshr_bound_q;
  nb_io_slot_t                         mshr_slot_q  [   NB_MSHRS];

  // Picks
  logic                                wr_any;
  logic                                rd_any;

  always_comb begin
    wr_any     = 1'b0;
    slot_wr_id = '0;
    for (int slot = NB_IO_SLOTS - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        wr_any     = 1'b1;
        slot_wr_id = nb_io_slot_t'(slot);
      end
    end
    rd_any     = 1'b0;
    slot_rd_id = '0;
    for (int slot = 0; slot < NB_IO_SLOTS; slot++) begin
      if (free_q[slot]) begin
        rd_any     = 1'b1;
        slot_rd_id = nb_io_slot_t'(slot);
      end
    end
  end

  assign slot_wr_avail = wr_any && (used_q < CountW'(reg_io_cap));
  assign slot_rd_avail = rd_any && ((used_q + CountW'(wr_slot_take)) < CountW'(reg_io_cap)) &&
                         !(wr_slot_take && (slot_rd_id == slot_wr_id));

  // Retirement of a bound MSHR; at most one retires per cycle
  nb_io_mshr_vec_t retire_mine;
  logic            release_valid;
  nb_io_slot_t     release_slot;

  assign retire_mine = trk_io_retire & mshr_bound_q;

  always_comb begin
    release_valid = 1'b0;
    release_slot  = '0;
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (retire_mine[m]) begin
        release_valid = 1'b1;
        release_slot  = mshr_slot_q[m];
      end
    end
  end

  assign slot_wr_release_valid = release_valid && slot_write_q[release_slot];
  assign slot_wr_release_burst = slot_burst_q[release_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      used_q       <= '0;
      slot_write_q <= '0;
      mshr_bound_q <= '0;
      for (int slot = 0; slot < NB_IO_SLOTS; slot++) slot_burst_q[slot] <= '0;
      for (int m = 0; m < NB_MSHRS; m++) mshr_slot_q[m] <= '0;
    end else begin
      used_q <= used_q + CountW'(wr_slot_take) + CountW'(rd_slot_take) - CountW'(release_valid);
      if (release_valid) begin
        free_q[release_slot] <= 1'b1;
      end
      if (wr_slot_take) begin
        free_q[slot_wr_id]       <= 1'b0;
        slot_write_q[slot_wr_id] <= 1'b1;
        slot_burst_q[slot_wr_id] <= wr_slot_burst;
      end
      if (rd_slot_take) begin
        free_q[slot_rd_id]       <= 1'b0;
        slot_write_q[slot_rd_id] <= 1'b0;
      end
      for (int m = 0; m < NB_MSHRS; m++) begin
        if (issue_bind_valid && (issue_bind_mshr == nb_trk_t'(m))) begin
          mshr_bound_q[m] <= 1'b1;
          mshr_slot_q[m]  <= issue_bind_slot;
        end else if (retire_mine[m]) begin
          mshr_bound_q[m] <= 1'b0;
        end
      end
    end
  end

endmodule
