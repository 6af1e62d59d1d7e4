// Assertions for nb_amo_modify

module nb_amo_modify_chk
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            alu_lb_rd_valid,
    input logic            lb_alu_rd_ready,
    input nb_lb_rd_t       alu_lb_rd,
    input logic            alu_lb_wr_valid,
    input logic            lb_alu_wr_ready,
    input nb_lb_wr_t       alu_lb_wr,
    input logic            egr_lb_rd_valid,
    input logic            lb_egr_rd_ready,
    input nb_lb_rd_t       egr_lb_rd,
    input logic            redirect,
    input nb_io_mshr_vec_t mod_trk_load,
    input logic            mod_trk_done_valid,
    input nb_trk_t         mod_trk_done_id
);

  // Reads and writes touch MSHR lines only
  assert property (@(posedge clk) disable iff (!rst_n) alu_lb_rd_valid |-> nb_is_mshr(
      alu_lb_rd.trk
  ));
  assert property (@(posedge clk) disable iff (!rst_n) alu_lb_wr_valid |-> nb_is_mshr(
      alu_lb_wr.trk
  ));
  assert property (@(posedge clk) disable iff (!rst_n) mod_trk_done_valid |-> nb_is_mshr(
      mod_trk_done_id
  ));

  // A read or write request holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    (alu_lb_rd_valid && !lb_alu_rd_ready) |=> alu_lb_rd_valid && $stable(
      alu_lb_rd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    (alu_lb_wr_valid && !lb_alu_wr_ready) |=> alu_lb_wr_valid && $stable(
      alu_lb_wr
  ));

  // The ALU has three stages and no stall, so every result follows its beat
  // by exactly three cycles
  assert property (@(posedge clk) disable iff (!rst_n) u_alu.out_valid |-> $past(
      u_alu.in_valid, 3
  ));

  // The write-back FIFO never overflows: room is held from the read on
  assert property (@(posedge clk) disable iff (!rst_n)
    !(u_out_fifo.full && u_alu.out_valid && !(alu_lb_wr_valid && lb_alu_wr_ready)));

  // One slot load at a time; the atomic DAT is read from beat 0 only
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mod_trk_load));
  assert property (@(posedge clk) disable iff (!rst_n) redirect |-> !egr_lb_rd.beat);
  assert property (@(posedge clk) disable iff (!rst_n)
    (egr_lb_rd_valid && redirect) |-> lb_egr_rd_ready);

endmodule

bind nb_amo_modify nb_amo_modify_chk u_chk (.*);
