// Assertions for nb_egress

module nb_egress_chk
  import nb_pkg::*;
#(
    parameter int unsigned HIT_LINES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic        dat_egr_valid         [NB_BANKS],
    input nb_dat_msg_t dat_egr_msg           [NB_BANKS],
    input logic        egr_arb_hit_credit_ret[NB_BANKS],

    input logic        trk_egr_dat_valid,
    input logic        egr_trk_dat_ready,
    input nb_dat_hdr_t trk_egr_dat_hdr,
    input logic        trk_egr_dat_poison,
    input logic        egr_trk_dat_done_valid,
    input nb_trk_t     egr_trk_dat_done_id,
    input logic        trk_egr_rsp_valid,
    input logic        egr_trk_rsp_ready,
    input nb_rsp_msg_t trk_egr_rsp,

    input logic      egr_lb_rd_valid,
    input logic      lb_egr_rd_ready,
    input nb_lb_rd_t egr_lb_rd,
    input logic      lb_egr_rdata_valid,

    input logic        slice_l2_dat_valid,
    input logic        l2_slice_dat_ready,
    input nb_dat_msg_t slice_l2_dat_msg,
    input logic        slice_l2_rsp_valid,
    input logic        l2_slice_rsp_ready,
    input nb_rsp_msg_t slice_l2_rsp_msg,

    // Internal
    input logic              bank_empty    [NB_BANKS],
    input logic              bank_push     [NB_BANKS],
    input logic              lock_q,
    input logic              out_free,
    input logic              out_from_trk_q,
    input logic [NB_BANKS:0] line_request
);

  logic dat_take;

  assign dat_take = slice_l2_dat_valid && l2_slice_dat_ready;

  // ---------------------------------------------------------------------------
  // Handshakes

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_l2_dat_valid && !l2_slice_dat_ready |=> slice_l2_dat_valid && $stable(
      slice_l2_dat_msg
  ))
  else $error("%m: DAT dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    slice_l2_rsp_valid && !l2_slice_rsp_ready |=> slice_l2_rsp_valid && $stable(
      slice_l2_rsp_msg
  ))
  else $error("%m: RSP dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    egr_lb_rd_valid && !lb_egr_rd_ready |=> egr_lb_rd_valid && $stable(
      egr_lb_rd
  ))
  else $error("%m: line-buffer read dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) lb_egr_rdata_valid == $past(
      egr_lb_rd_valid && lb_egr_rd_ready
  ))
  else $error("%m: line-buffer read data not one cycle after the grant");

  // Trackers hold their requests too
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_egr_dat_valid && !egr_trk_dat_ready |=> trk_egr_dat_valid &&
      $stable(
      {trk_egr_dat_poison, trk_egr_dat_hdr}
  ))
  else $error("%m: tracker DAT request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    trk_egr_rsp_valid && !egr_trk_rsp_ready |=> trk_egr_rsp_valid && $stable(
      trk_egr_rsp
  ))
  else $error("%m: tracker RSP request dropped or changed before ready");

  // ---------------------------------------------------------------------------
  // DAT framing: a read is two contiguous flits, an atomic result one

  logic        mid_line_q;
  nb_dat_hdr_t first_flit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_line_q <= 1'b0;
    end else if (dat_take) begin
      mid_line_q <= !slice_l2_dat_msg.last;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_take && !mid_line_q) begin
      first_flit_q <= '{
          core: slice_l2_dat_msg.core,
          txn: slice_l2_dat_msg.txn,
          trk: slice_l2_dat_msg.trk,
          op: slice_l2_dat_msg.op,
          state: slice_l2_dat_msg.state,
          c4: slice_l2_dat_msg.c4
      };
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    dat_take && mid_line_q |-> slice_l2_dat_msg.last &&
      slice_l2_dat_msg.core == first_flit_q.core && slice_l2_dat_msg.txn == first_flit_q.txn &&
      slice_l2_dat_msg.trk == first_flit_q.trk && slice_l2_dat_msg.op == first_flit_q.op &&
      slice_l2_dat_msg.state == first_flit_q.state && slice_l2_dat_msg.c4 == first_flit_q.c4)
  else $error("%m: DAT flit of another line inside a line");

  assert property (@(posedge clk) disable iff (!rst_n)
    dat_take && !mid_line_q |-> slice_l2_dat_msg.last == (slice_l2_dat_msg.op == NB_DAT_ATOMIC))
  else $error("%m: DAT message of the wrong length");

  // The tracker path sends only whole buffered messages, so no gap inside one
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_take && out_from_trk_q && !slice_l2_dat_msg.last |=> slice_l2_dat_valid)
  else $error("%m: gap inside a tracker DAT message");

  // Tracker completion follows the last tracker flit by one cycle
  assert property (@(posedge clk) disable iff (!rst_n) egr_trk_dat_done_valid == $past(
      dat_take && out_from_trk_q && slice_l2_dat_msg.last
  ))
  else $error("%m: tracker DAT done without its last flit");

  assert property (@(posedge clk) disable iff (!rst_n)
    egr_trk_dat_done_valid |-> egr_trk_dat_done_id == $past(
      slice_l2_dat_msg.trk
  ))
  else $error("%m: tracker DAT done for the wrong tracker");

  // ---------------------------------------------------------------------------
  // Bank FIFOs: room for every line the arbiter granted, one register on the
  // unloaded hit path

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank
    int          lines_q;
    logic        beat_q;
    nb_dat_msg_t beat_msg_q;

    always_ff @(posedge clk) begin
      beat_msg_q <= dat_egr_msg[bank];
    end

    // Lines are counted from their first beat to their credit return
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lines_q <= 0;
        beat_q  <= 1'b0;
      end else begin
        lines_q <= lines_q + ((dat_egr_valid[bank] && !beat_q) ? 1 : 0) -
                   (egr_arb_hit_credit_ret[bank] ? 1 : 0);
        if (dat_egr_valid[bank]) begin
          beat_q <= !dat_egr_msg[bank].last;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) lines_q <= int'(HIT_LINES) && lines_q >= 0)
    else $error("%m: bank %0d egress lines %0d beyond the %0d credited", bank, lines_q, HIT_LINES);

    assert property (@(posedge clk) disable iff (!rst_n)
      dat_egr_valid[bank] && bank_empty[bank] && !lock_q && out_free &&
      (line_request == (NB_BANKS + 1)'(1 << bank)) |=>
      slice_l2_dat_valid && slice_l2_dat_msg == beat_msg_q)
    else $error("%m: unloaded hit beat of bank %0d not on DAT the next cycle", bank);

    assert property (@(posedge clk) disable iff (!rst_n) bank_push[bank] |-> dat_egr_valid[bank])
    else $error("%m: bank %0d FIFO pushed without a beat", bank);
  end

endmodule

bind nb_egress nb_egress_chk #(.HIT_LINES(HIT_LINES)) u_chk (.*);
