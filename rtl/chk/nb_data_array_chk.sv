// Assertions for the data banks (nb_data_bank)

module nb_data_array_chk
  import nb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              issue_head,
    input nb_bank_op_e       head_op,
    input logic              line_blocked,
    input logic              lb_dat_fill_room,
    input logic              fill_busy_q,
    input logic        [1:0] slot0_state,
    input logic        [1:0] slot1_state,
    input logic              slot_consume_1,
    input logic              fetch_grant,
    input logic              dat_lb_rd_valid,
    input logic              lb_dat_rd_ready,
    input nb_lb_rd_t         dat_lb_rd,
    input logic              lb_dat_rdata_valid,
    input logic              rd_slot_pending,
    input logic              scrub_write,
    input logic              scrub_write_beat,
    input logic              result_scrub,
    input logic              result_beat,
    input logic              bank_ram_en,
    input logic              dat_egr_valid,
    input nb_dat_msg_t       dat_egr_msg,
    input logic              dat_lb_fill_valid,
    input nb_lb_wr_t         dat_lb_fill,
    input logic              dat_arb_credit_ret
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FULL = 2'd2;

  // A read into a buffer starts only into an empty fill FIFO
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_head && head_op == NB_BANK_READ_BUF |-> lb_dat_fill_room && !fill_busy_q);

  // A write starts only with its beats fetched
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_head && head_op == NB_BANK_WRITE_BUF |-> slot0_state == SLOT_FULL && slot1_state != SLOT_FREE);
  assert property (@(posedge clk) disable iff (!rst_n) slot_consume_1 |-> slot1_state == SLOT_FULL);

  // No operation slips in ahead of a possible repair of its line
  assert property (@(posedge clk) disable iff (!rst_n) issue_head |-> !line_blocked);

  // Buffer reads: request held until granted, data only for a grant
  logic rd_wait;

  assign rd_wait = dat_lb_rd_valid && !lb_dat_rd_ready;

  assert property (@(posedge clk) disable iff (!rst_n) rd_wait |=> dat_lb_rd_valid && $stable(dat_lb_rd));
  assert property (@(posedge clk) disable iff (!rst_n) lb_dat_rdata_valid |-> $past(fetch_grant));
  assert property (@(posedge clk) disable iff (!rst_n) lb_dat_rdata_valid |-> rd_slot_pending);

  // A scrub writes back the beat the SECDED stage holds for it
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_write |-> bank_ram_en && result_scrub && result_beat == scrub_write_beat);

  // Beats leave in pairs, beat 0 first
  logic egress_first;

  assign egress_first = dat_egr_valid && !dat_egr_msg.last;

  assert property (@(posedge clk) disable iff (!rst_n)
    dat_egr_valid && !dat_egr_msg.last |=> dat_egr_valid && dat_egr_msg.last);
  assert property (@(posedge clk) disable iff (!rst_n) dat_egr_valid && dat_egr_msg.last |-> $past(egress_first));
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_lb_fill_valid && !dat_lb_fill.beat |=> dat_lb_fill_valid && dat_lb_fill.beat);
  assert property (@(posedge clk) disable iff (!rst_n) !(dat_egr_valid && dat_lb_fill_valid));

  // One credit per issued operation, a cycle later
  assert property (@(posedge clk) disable iff (!rst_n) dat_arb_credit_ret |-> $past(issue_head));

endmodule

bind nb_data_bank nb_data_array_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .issue_head        (issue_head),
    .head_op           (head.op),
    .line_blocked      (line_blocked),
    .lb_dat_fill_room  (lb_dat_fill_room),
    .fill_busy_q       (fill_busy_q),
    .slot0_state       (slot_state_q[0]),
    .slot1_state       (slot_state_q[1]),
    .slot_consume_1    (slot_consume[1]),
    .fetch_grant       (fetch_grant),
    .dat_lb_rd_valid   (dat_lb_rd_valid),
    .lb_dat_rd_ready   (lb_dat_rd_ready),
    .dat_lb_rd         (dat_lb_rd),
    .lb_dat_rdata_valid(lb_dat_rdata_valid),
    .rd_slot_pending   (slot_state_q[rd_beat_q] == SLOT_PENDING),
    .scrub_write       (scrub_step_q == SCRUB_WRITE0 || scrub_step_q == SCRUB_WRITE1),
    .scrub_write_beat  (scrub_step_q == SCRUB_WRITE1),
    .result_scrub      (result_valid_q && result_beat_q.op == NB_BANK_SCRUB),
    .result_beat       (result_beat_q.beat),
    .bank_ram_en       (bank_ram_en),
    .dat_egr_valid     (dat_egr_valid),
    .dat_egr_msg       (dat_egr_msg),
    .dat_lb_fill_valid (dat_lb_fill_valid),
    .dat_lb_fill       (dat_lb_fill),
    .dat_arb_credit_ret(dat_arb_credit_ret)
);
