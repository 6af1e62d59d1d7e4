// Assertions for nb_regs

module nb_regs_chk
  import nb_pkg::*;
  import nb_ecc_pkg::*;
  import nb_tag_pkg::*;
#(
    parameter int unsigned Sources = NB_BANKS + 1 + NB_MEM_ERR_SOURCES + NB_TRK_ERR_SOURCES +
                                     NB_ING_ERR_SOURCES + NB_IO_ERR_SOURCES,
    parameter int unsigned ErrKinds = 10,
    parameter int unsigned IrqBits = 11
) (
  input logic        clk,
  input logic        rst_n,
  input logic        source_valid[Sources],
  input nb_err_evt_t source_event[Sources],
  input logic             pipe_reg_err_valid_p4,
  input nb_tag_err_cnt_t  pipe_reg_err_cnt_p4,
  input logic             dat_reg_err_valid   [NB_BANKS],
  input nb_ecc_word_cnt_t dat_reg_err_ce_words[NB_BANKS],
  input nb_ecc_word_cnt_t dat_reg_err_ue_words[NB_BANKS],
  input logic        any_event,
  input nb_err_evt_t first_event,
  input logic [31:0] err_count_q[ErrKinds],
  input logic        err_clear_counts,
  input logic               reg_maint_damage_clear,
  input logic               llc_mark_set,
  input logic               sf_mark_set,
  input logic               llc_marked_q,
  input logic               sf_marked_q,
  input logic [15:0]        llc_mark_count_q,
  input logic [15:0]        sf_mark_count_q,
  input logic [IrqBits-1:0] irq_set,
  input logic               reclaim_done_q,
  input logic               maint_reg_reclaim_busy
);

  localparam int unsigned IrqReclaimDone = 10;

  // The first-error record takes the lowest kind code of its cycle
  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit seen = 1'b0;
      for (int source = 0; source < Sources; source++) begin
        if (source_valid[source]) begin
          seen = 1'b1;
          assert (any_event && first_event.kind <= source_event[source].kind)
          else $error("%m: first error of kind %0d recorded beside kind %0d from source %0d",
                      first_event.kind, source_event[source].kind, source);
        end
      end
      assert (seen == any_event)
      else $error("%m: first-error choice without an event, or an event without one");
    end
  end

  // Every counter rises by exactly the reports of its kind in the cycle and
  // stops at all ones. Each AXI, protocol and I/O event adds one, also when
  // several lines fire in one cycle. The banks report word counts and the
  // pipe way counts, so those kinds take the units' counts instead.
  logic [Sources-1:0] kind_hit[ErrKinds];
  logic [31:0]        step    [ErrKinds];

  for (genvar kind = 0; kind < ErrKinds; kind++) begin : g_hit
    for (genvar source = 0; source < Sources; source++) begin : g_source
      assign kind_hit[kind][source] = (source > NB_BANKS) && source_valid[source] &&
                                      (source_event[source].kind == nb_err_kind_e'(kind));
    end
  end

  always_comb begin
    for (int kind = 0; kind < ErrKinds; kind++) begin
      step[kind] = 32'($countones(kind_hit[kind]));
    end
    for (int bank = 0; bank < NB_BANKS; bank++) begin
      if (dat_reg_err_valid[bank]) begin
        step[NB_ERR_DATA_CE] += 32'(dat_reg_err_ce_words[bank]);
        step[NB_ERR_DATA_UE] += 32'(dat_reg_err_ue_words[bank]);
      end
    end
    if (pipe_reg_err_valid_p4) begin
      step[NB_ERR_TAG_CE] += 32'(pipe_reg_err_cnt_p4.tag_ce);
      step[NB_ERR_TAG_UE] += 32'(pipe_reg_err_cnt_p4.tag_ue);
      step[NB_ERR_SF_CE]  += 32'(pipe_reg_err_cnt_p4.sf_ce);
      step[NB_ERR_SF_UE]  += 32'(pipe_reg_err_cnt_p4.sf_ue);
    end
  end

  for (genvar kind = 0; kind < ErrKinds; kind++) begin : g_count
    logic [32:0] sum;
    logic [31:0] expected_q;

    assign sum = 33'(err_count_q[kind]) + 33'(step[kind]);

    always_ff @(posedge clk) begin
      expected_q <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      !err_clear_counts |=> err_count_q[kind] == expected_q)
    else $error("%m: error counter %0d is 0x%08h, expected 0x%08h", kind, err_count_q[kind],
                expected_q);
  end

  // Two events of one kind meet in a cycle
  cp_protocol_errors_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(kind_hit[NB_ERR_PROTOCOL]) > 1);
  cp_io_errors_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(kind_hit[NB_ERR_IO]) > 1);

  // Damaged-mark status: every mark event is reported, and only a clear
  // write zeroes it
  assert property (@(posedge clk) disable iff (!rst_n)
                   llc_mark_set |=> llc_marked_q && (llc_mark_count_q != '0))
  else $error("%m: an LLC mark event was not reported");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sf_mark_set |=> sf_marked_q && (sf_mark_count_q != '0))
  else $error("%m: an SF mark event was not reported");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !reg_maint_damage_clear |=>
                   (llc_marked_q >= $past(llc_marked_q)) && (sf_marked_q >= $past(sf_marked_q)) &&
                   (llc_mark_count_q >= $past(llc_mark_count_q)) &&
                   (sf_mark_count_q >= $past(sf_mark_count_q)))
  else $error("%m: damaged-mark status fell without a clear write");

  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_maint_damage_clear && !llc_mark_set && !sf_mark_set |=>
                   !llc_marked_q && !sf_marked_q && (llc_mark_count_q == '0) &&
                   (sf_mark_count_q == '0))
  else $error("%m: a clear write left damaged-mark status");

  // The reclaim interrupt rises only with RECLAIM_DONE and no walk pending
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_set[IrqReclaimDone] |=> reclaim_done_q && !maint_reg_reclaim_busy)
  else $error("%m: reclaim interrupt without RECLAIM_DONE, or with a walk pending");

  assert property (@(posedge clk) disable iff (!rst_n) !(reclaim_done_q && maint_reg_reclaim_busy))
  else $error("%m: RECLAIM_DONE reads 1 beside RECLAIM_BUSY");

endmodule

bind nb_regs nb_regs_chk #(
    .Sources (Sources),
    .ErrKinds(ErrKinds),
    .IrqBits (IrqBits)
) u_chk (.*);
