// SF holder rule at P4, as proved on the lookup and decision logic

module nb_sf_holder_chk
  import nb_pkg::*;
  import nb_tag_pkg::*;
(
  input logic         clk,
  input logic         rst_n,
  input logic         p4_valid_q,
  input nb_pipe_op_t  p4_op_q,
  input nb_pipe_rec_t p4_rec_q,
  input nb_sf_row_t   p4_sf_q,
  input nb_sf_ways_t  p4_sf_ue_q,
  input nb_sf_row_t   dec_sf_next,
  input logic         pipe_trk_upd_valid_p4,
  input nb_trk_plan_t pipe_trk_upd_plan_p4,
  input logic         pipe_trk_alloc_valid_p4,
  input nb_trk_rec_t  pipe_trk_alloc_rec_p4,
  input nb_trk_plan_t pipe_trk_alloc_plan_p4
);

  // A core leaves the presence of a line only by its own eviction, by a
  // cleanup pass for it, by a SnpInvalidate the pass sends it, or by the
  // back-invalidation that takes the line's entry. An SF double-bit error
  // loses the entry by design and is left out.
  logic holder_dropped;

  always_comb begin
    holder_dropped = 1'b0;
    for (int way = 0; way < NB_SF_WAYS; way++) begin
      nb_line_addr_t way_line;
      nb_core_mask_t kept;
      nb_core_mask_t lost;
      nb_core_mask_t excused;
      way_line = {p4_sf_q[way].tag, p4_op_q.line[NB_SF_TAG_LSB-1:0]};
      kept = (dec_sf_next[way].valid && dec_sf_next[way].tag == p4_sf_q[way].tag) ?
             dec_sf_next[way].presence : '0;
      lost = p4_sf_q[way].valid ? (p4_sf_q[way].presence & ~kept) : '0;
      excused = '0;
      if (way_line == p4_op_q.line) begin
        if (p4_op_q.op == NB_OP_WRITE_BACK || p4_op_q.op == NB_OP_EVICT_NOTICE) begin
          excused[p4_rec_q.core] = 1'b1;
        end
        if (p4_op_q.op == NB_OP_CLEANUP) excused[p4_rec_q.cleanup_core] = 1'b1;
        if (pipe_trk_upd_valid_p4 && pipe_trk_upd_plan_p4.snoop_op == NB_SNP_INVALIDATE) begin
          excused |= pipe_trk_upd_plan_p4.snoop_targets;
        end
      end else if (pipe_trk_alloc_valid_p4 && pipe_trk_alloc_rec_p4.line == way_line &&
                   pipe_trk_alloc_plan_p4.snoop_op == NB_SNP_INVALIDATE) begin
        excused = pipe_trk_alloc_plan_p4.snoop_targets;
      end
      if ((lost & ~excused) != '0) holder_dropped = 1'b1;
    end
  end

  a_sf_keeps_holders :
  assert property (@(posedge clk) disable iff (!rst_n)
    p4_valid_q && p4_sf_ue_q == '0 |-> !holder_dropped);

endmodule

bind nb_tag_pipe nb_sf_holder_chk u_sf_holder_chk (.*);
