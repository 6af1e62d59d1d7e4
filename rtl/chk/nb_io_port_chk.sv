// Assertions for nb_io_port

module nb_io_port_chk
  import nb_pkg::*;
  import nb_io_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pipe_all_init_done,
    input logic            [              5:0] reg_io_cap,
    input logic                                io_slice_awvalid,
    input logic                                slice_io_awready,
    input logic                                io_slice_wvalid,
    input logic                                slice_io_wready,
    input logic                                io_slice_arvalid,
    input logic                                slice_io_arready,
    input logic                                slice_io_bvalid,
    input logic                                io_slice_bready,
    input logic            [   NB_IO_ID_W-1:0] slice_io_bid,
    input logic            [              1:0] slice_io_bresp,
    input logic                                slice_io_rvalid,
    input logic                                io_slice_rready,
    input logic            [   NB_IO_ID_W-1:0] slice_io_rid,
    input nb_data_t                            slice_io_rdata,
    input logic                                slice_io_rlast,
    input logic                                io_arb_valid,
    input nb_io_op_t                           io_arb_op,
    input logic                                arb_io_issue_p0,
    input nb_io_mshr_vec_t                     trk_io_retire,
    input nb_io_mshr_vec_t                     io_trk_done,
    input nb_io_mshr_vec_t                     trk_io_ready,
    input logic                                wr_stage_valid,
    input logic                                wr_slot_take,
    input logic            [NB_IO_BURST_W-1:0] wr_slot_burst,
    input nb_io_slot_t                         slot_wr_id,
    input logic                                rd_slot_take,
    input nb_io_slot_t                         slot_rd_id,
    input logic                                issue_bind_valid,
    input nb_io_slot_t                         issue_bind_slot,
    input nb_trk_t                             issue_bind_mshr,
    input logic                                issue_rd_bound,
    input logic                                pipe_trk_upd_valid_p4,
    input nb_trk_t                             pipe_trk_upd_id_p4,
    input nb_trk_plan_t                        pipe_trk_upd_plan_p4,
    input nb_addr_t                            io_slice_awaddr,
    input logic            [              2:0] io_slice_awsize,
    input logic            [              1:0] io_slice_awburst,
    input nb_addr_t                            io_slice_araddr,
    input logic            [              2:0] io_slice_arsize,
    input logic            [              1:0] io_slice_arburst,
    input logic                                amo_err_valid,
    input nb_line_addr_t                       amo_err_line,
    input logic                                io_reg_err_valid     [NB_IO_ERR_SOURCES],
    input nb_err_evt_t                         io_reg_err           [NB_IO_ERR_SOURCES]
);

  logic aw_error;
  logic ar_error;

  assign aw_error = io_slice_awvalid && slice_io_awready &&
                    ((io_slice_awburst != NB_AXI_BURST_INCR) || (io_slice_awsize > 3'd5));
  assign ar_error = io_slice_arvalid && slice_io_arready &&
                    ((io_slice_arburst != NB_AXI_BURST_INCR) || (io_slice_arsize > 3'd5));

  // Nothing is taken before the initialization walk is done
  assert property (@(posedge clk) disable iff (!rst_n)
    !pipe_all_init_done |-> !slice_io_awready && !slice_io_wready && !slice_io_arready);

  // B and R hold their valid and payload until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    (slice_io_bvalid && !io_slice_bready) |=> slice_io_bvalid && $stable(
      slice_io_bid
  ) && $stable(
      slice_io_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    (slice_io_rvalid && !io_slice_rready) |=> slice_io_rvalid && $stable(
      slice_io_rid
  ) && $stable(
      slice_io_rdata
  ) && $stable(
      slice_io_rlast
  ));

  // The arbiter issues only what is offered, and the offer holds until it does
  assert property (@(posedge clk) disable iff (!rst_n) arb_io_issue_p0 |-> io_arb_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    (io_arb_valid && !arb_io_issue_p0) |=> io_arb_valid && $stable(
      io_arb_op
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    io_arb_valid |-> (io_arb_op.op == NB_OP_IO_WRITE) || (io_arb_op.op == NB_OP_IO_READ));

  // Trackers retire one MSHR per cycle; the port lets go only ready ones
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(trk_io_retire));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(io_trk_done));
  assert property (@(posedge clk) disable iff (!rst_n) (io_trk_done != '0) |-> (($past(
      trk_io_ready
  ) & io_trk_done) == io_trk_done));

  // A slot is taken only below the cap
  assert property (@(posedge clk) disable iff (!rst_n)
    u_slots.wr_slot_take |-> u_slots.used_q < (NB_IO_SLOT_W + 1)'(reg_io_cap));
  assert property (@(posedge clk) disable iff (!rst_n)
    u_slots.rd_slot_take |-> u_slots.used_q + (NB_IO_SLOT_W + 1)'(u_slots.wr_slot_take) <
                             (NB_IO_SLOT_W + 1)'(reg_io_cap));
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      ~u_slots.free_q
  ) == 32'(u_slots.used_q));

  // A line is staged only into a free slot, and a bound slot is in use
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_stage_valid |-> u_slots.free_q[u_wr.slot_wr_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_bind_valid |-> !u_slots.free_q[u_issue.op_q.slot]);

  // Beat order within a burst and write order per AWID. Each line operation
  // takes its burst from its slot. A write stays open from its binding until
  // its first plan when that plan neither snoops nor reads memory, else until
  // its next plan (the data pass) or its retirement. A read stays open until
  // its first plan when that plan snoops nobody, else until its data is
  // ready. No line operation binds while another of its burst is open, and
  // no write binds while a write of another burst with its AWID is open.
  typedef logic [NB_IO_BURST_W-1:0] burst_idx_t;

  burst_idx_t      slot_burst         [NB_IO_SLOTS];
  burst_idx_t      mshr_burst         [   NB_MSHRS];
  nb_io_mshr_vec_t write_open;
  nb_io_mshr_vec_t write_planned;
  nb_io_mshr_vec_t read_open;
  nb_io_mshr_vec_t read_planned;
  logic            write_bind;
  logic            write_earlier_open;
  logic            write_same_id_open;
  logic            read_earlier_open;

  assign write_bind = issue_bind_valid && !issue_rd_bound;

  always_ff @(posedge clk) begin
    if (wr_slot_take) slot_burst[slot_wr_id] <= wr_slot_burst;
    if (rd_slot_take) slot_burst[slot_rd_id] <= u_rd.split_q;
    if (issue_bind_valid) mshr_burst[issue_bind_mshr[NB_MSHR_W-1:0]] <= slot_burst[issue_bind_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open    <= '0;
      write_planned <= '0;
      read_open     <= '0;
      read_planned  <= '0;
    end else begin
      for (int m = 0; m < NB_MSHRS; m++) begin
        logic bind_here;
        logic plan_here;
        bind_here = issue_bind_valid && (issue_bind_mshr == nb_trk_t'(m));
        plan_here = pipe_trk_upd_valid_p4 && (pipe_trk_upd_id_p4 == nb_trk_t'(m)) &&
            !pipe_trk_upd_plan_p4.repass;
        if (bind_here) begin
          write_open[m]    <= !issue_rd_bound;
          write_planned[m] <= 1'b0;
          read_open[m]     <= issue_rd_bound;
          read_planned[m]  <= 1'b0;
        end else begin
          if (write_open[m] && plan_here) begin
            write_planned[m] <= 1'b1;
            if (write_planned[m] || ((pipe_trk_upd_plan_p4.snoop_targets == '0) &&
                                     !pipe_trk_upd_plan_p4.mem_read)) begin
              write_open[m] <= 1'b0;
            end
          end
          if (trk_io_retire[m]) write_open[m] <= 1'b0;
          if (read_open[m] && plan_here && !read_planned[m]) begin
            read_planned[m] <= 1'b1;
            if (pipe_trk_upd_plan_p4.snoop_targets == '0) read_open[m] <= 1'b0;
          end
          if (trk_io_ready[m] || trk_io_retire[m]) read_open[m] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    write_earlier_open = 1'b0;
    write_same_id_open = 1'b0;
    read_earlier_open  = 1'b0;
    for (int m = 0; m < NB_MSHRS; m++) begin
      if (mshr_burst[m] == slot_burst[issue_bind_slot]) begin
        write_earlier_open |= write_open[m];
        read_earlier_open |= read_open[m];
      end else if (u_wr.entry_q[mshr_burst[m]].id == u_wr.entry_q[slot_burst[issue_bind_slot]].id) begin
        write_same_id_open |= write_open[m];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) write_bind |-> !write_earlier_open);
  assert property (@(posedge clk) disable iff (!rst_n) write_bind |-> !write_same_id_open);
  assert property (@(posedge clk) disable iff (!rst_n) issue_rd_bound |-> !read_earlier_open);

  // Every refused burst and every reserved atomic or WB class is reported in
  // the next cycle on its own line, so errors of one cycle, or of cycles in a
  // row, are all counted
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_error |=> io_reg_err_valid[0] && (io_reg_err[0].kind == NB_ERR_IO) &&
                 io_reg_err[0].addr_valid &&
                 (io_reg_err[0].line == $past(
      io_slice_awaddr[NB_ADDR_W-1:NB_LINE_OFFSET_W]
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_error |=> io_reg_err_valid[1] && (io_reg_err[1].kind == NB_ERR_IO) &&
                 io_reg_err[1].addr_valid &&
                 (io_reg_err[1].line == $past(
      io_slice_araddr[NB_ADDR_W-1:NB_LINE_OFFSET_W]
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
    amo_err_valid |=> io_reg_err_valid[2] && (io_reg_err[2].kind == NB_ERR_PROTOCOL) &&
                      io_reg_err[2].addr_valid && (io_reg_err[2].line == $past(
      amo_err_line
  )));

  // Nothing is reported that did not happen
  assert property (@(posedge clk) disable iff (!rst_n) io_reg_err_valid[0] |-> $past(aw_error));
  assert property (@(posedge clk) disable iff (!rst_n) io_reg_err_valid[1] |-> $past(ar_error));
  assert property (@(posedge clk) disable iff (!rst_n) io_reg_err_valid[2] |-> $past(
      amo_err_valid
  ));

endmodule

bind nb_io_port nb_io_port_chk u_chk (.*);
