// Assertions for nb_amo_modify

module nb_amo_modify_chk
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            alu_lb_rd_valid,
    input logic                            lb_alu_rd_ready,
    input nb_lb_rd_t                       alu_lb_rd,
    input logic                            alu_lb_wr_valid,
    input logic                            lb_alu_wr_ready,
    input nb_lb_wr_t                       alu_lb_wr,
    input logic                            egr_lb_rd_valid,
    input logic                            lb_egr_rd_ready,
    input nb_lb_rd_t                       egr_lb_rd,
    input logic                            egr_lb_rd_atomic,
    input logic                            redirect,
    input logic                            old_write,
    // nb_mod_tag_t at the ALU output
    input logic            [ NB_TRK_W+2:0] out_tag,
    input nb_io_mshr_vec_t                 mod_trk_load,
    input logic                            mod_trk_done_valid,
    input nb_trk_t                         mod_trk_done_id,
    input logic                            arb_mod_alloc_p0,
    input logic            [NB_MSHR_W-1:0] arb_mod_alloc_id_p0,
    input nb_amo_args_t                    arb_mod_args_p0,
    input logic                            read_valid_q,
    // nb_mod_tag_t of the modify step, {trk, beat, last, atomic}
    input logic            [ NB_TRK_W+2:0] read_tag_q,
    input nb_amo_args_t                    alu_args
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

  // One slot load at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mod_trk_load));

  // Old values. old_live_q is set for an MSHR once its present owner has
  // written its old value, until that value is read or the MSHR is taken
  // again at P0, which is the only way a tracker gets a new owner.
  logic    [NB_MSHRS-1:0] old_live_q;
  nb_trk_t                old_trk;
  logic                   atomic_read;

  assign old_trk     = out_tag[NB_TRK_W+2:3];
  assign atomic_read = egr_lb_rd_valid && egr_lb_rd_atomic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_live_q <= '0;
    end else begin
      for (int m = 0; m < NB_MSHRS; m++) begin
        if (arb_mod_alloc_p0 && (arb_mod_alloc_id_p0 == NB_MSHR_W'(m))) begin
          old_live_q[m] <= 1'b0;
        end else if (old_write && (old_trk == nb_trk_t'(m))) begin
          old_live_q[m] <= 1'b1;
        end else if (redirect && (egr_lb_rd.trk == nb_trk_t'(m))) begin
          old_live_q[m] <= 1'b0;
        end
      end
    end
  end

  // A redirected read is exactly the one-beat DAT of an atomic, every such
  // read is redirected, and it finds the old value of the MSHR's present
  // atomic, read once
  a_redirect_atomic_dat :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect |-> egr_lb_rd_valid && egr_lb_rd_atomic && !egr_lb_rd.beat);
  a_atomic_dat_redirected :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_read |-> redirect);
  a_atomic_dat_old_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    atomic_read |-> nb_is_mshr(egr_lb_rd.trk) && old_live_q[egr_lb_rd.trk[NB_MSHR_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
    (egr_lb_rd_valid && redirect) |-> lb_egr_rd_ready);

  // Operands: our own copy of each MSHR's row, against what ALU stage 1
  // sees. A merged I/O beat runs with the reserved operation.
  logic    read_atomic;
  nb_trk_t read_trk;

  assign read_atomic = read_tag_q[0];
  assign read_trk    = read_tag_q[NB_TRK_W+2:3];

  nb_amo_args_t                copy_q    [NB_MSHRS];
  logic         [NB_MSHRS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      for (int m = 0; m < NB_MSHRS; m++) copy_q[m] <= '0;
    end else if (arb_mod_alloc_p0) begin
      written_q[arb_mod_alloc_id_p0] <= 1'b1;
      copy_q[arb_mod_alloc_id_p0]    <= arb_mod_args_p0;
    end
  end

  a_alu_operands :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_q && read_atomic |-> alu_args == copy_q[read_trk[NB_MSHR_W-1:0]]);
  a_alu_merge_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_q && !read_atomic |-> alu_args.op == nb_amo_op_e'(3'd7));

  // The operand store is read on a slot load alone, only for an MSHR whose
  // row was written since reset, and never on the row being written
  a_operand_read_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) u_operand_ram.read_en |-> $onehot(
      mod_trk_load
  ) && written_q[u_operand_ram.read_id]);
  a_operand_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_operand_ram.read_en && u_operand_ram.write_q |->
      u_operand_ram.read_id != u_operand_ram.write_id_q);

endmodule

bind nb_amo_modify nb_amo_modify_chk u_chk (.*);
