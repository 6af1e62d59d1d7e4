# Nessebar-LLC slice timing constraints (units: ps)

# No current_design here, because out-of-context unit runs read this file too.
# The flow reads the period from the clk_period line below.
set clk_name      core_clock
set clk_port_name clk
set clk_period    3000

# A unit without a clock port (a combinational part of the tag pipeline or
# the tracker file laid out alone) is timed against a virtual clock of the
# same period, and its port delays count from that clock's edge.
set clk_ports [get_ports -quiet $clk_port_name]
if {[llength $clk_ports] > 0} {
  create_clock -name $clk_name -period $clk_period $clk_ports
} else {
  create_clock -name $clk_name -period $clk_period
}

# Setup keeps a margin for jitter and skew before the clock tree exists. Hold
# keeps a smaller one, because after CTS the skew is propagated.
set_clock_uncertainty -setup 60 [get_clocks $clk_name]
set_clock_uncertainty -hold  20 [get_clocks $clk_name]

# Far side of every port
# The block on the far side of a port sits on the same balanced clock tree,
# so its flops see the clock when ours do. Port delays are therefore counted
# from the clock at one of our own flops (-reference_pin), which follows the
# propagated tree after CTS. Against the clock at the port, every input would
# fail hold after CTS by the whole insertion delay of our tree, and every
# output would fail hold by the far side's (a unit's tree is far shorter than
# the slice's, so no single fixed latency fits both).
set reference_pin [lindex [all_registers -clock_pins] 0]

# Port delays
# The far side takes 30% of the cycle on each path. Its flop launches no
# earlier than 20 ps after its clock and needs data held 20 ps after it.
set io_max [expr {$clk_period * 0.3}]
set io_min 20

set data_inputs [all_inputs -no_clocks]
set reference [list -clock $clk_name]
if {$reference_pin ne ""} {
  lappend reference -reference_pin $reference_pin
}
set_input_delay  -max $io_max {*}$reference $data_inputs
set_input_delay  -min $io_min {*}$reference $data_inputs
set_output_delay -max $io_max {*}$reference [all_outputs]
set_output_delay -min [expr {-$io_min}] {*}$reference [all_outputs]

# Parts of nb_tag_pipe and nb_trackers
# make pnr lays these two units out part by part. A port between two parts,
# or between a part and a stage register of its parent, gets a crossing time
# instead of the 900 ps above: the input that receives the signal is delayed
# by that time and the output that drives it by the rest of the cycle, so the
# two parts' shares add up to one cycle. Where glue of the parent lies between
# them, the input's time is later by what the glue takes. The times come from
# the parts synthesized alone (doc/physical.rst). A stage register of the
# parent is taken at 150 ps on its output and 100 ps before its clock on its
# input. A register of a part gets 400 ps (350 in nb_part) to reach the edge
# of its die, whose pins are far from its logic. An unregistered port between
# a part and another unit of the slice gets a crossing on both sides as well
# (slice_crossings below). The other ports of the slice keep 900 ps.
#
# The P0 arbiter is laid out whole, yet its inputs are flops of their
# source units (the ingress picks one of two entry flops), apart from the P1
# outcome, the P4 credit return and the pipe's port flags. The first two
# cross at 1,600 and 2,000 ps, the port flags keep 900 ps and the others get
# the 400 ps of a part's register. The pipe operation crosses to the tag
# pipeline at 2,000 ps, which leaves the pipeline the 909 ps it needs from
# arb_pipe_op_p0 to its RAM pins.
#
# The arbiter's outputs to the trackers (arb_trk_*) cross at 2,000 ps as
# well, and the events that nb_trackers decodes from them (arb_alloc,
# spare_take and grant of the table, the take inputs of nb_trk_alloc) at
# 2,300 ps. In the synthesized 256 KiB slice the decode takes up to 282 ps,
# and after it the table can take them up to 2,560 ps, nb_trk_alloc up to
# 2,507 ps and nb_trk_req_store up to 2,537 ps (from arb_trk_pass_id_p0),
# before wires. The placed and clocked arbiter delivers them 126 ps before
# its 2,000 ps.
#
# The P1 lookup of the CAM starts at the stage register p1_op_q, so its line,
# valid and ID cross at 150 ps. The P1 outcome built from its hit then
# reaches the table's P1 events through 500 to 840 ps of glue and its
# retirement and chain inputs through up to 1,270 ps, which is why those
# inputs sit at 2,200 to 2,550 ps.
#
# The P4 outputs of nb_decide leave the tag pipeline without a register.
# Synthesized alone with look at 850 ps, nb_decide delivers alloc_rec and
# alloc_plan at about 1,230 ps, alloc_valid at 1,620 ps, upd_plan at
# 1,730 ps and the bank and credit outputs by 1,700 ps. look arrives from
# part_at_limit_p4 (650 ps) through a 188 ps select, and flush_active is a few
# gates after flops of nb_maint (330 ps).
#
# Two P4 paths do not fit the cycle as the parts and the glue are now, and
# their crossings give each part its own need so that the shortfall is left
# to the glue. alloc_valid qualifies the CAM's P4 match (p4_valid), and the
# glue then needs up to 780 ps from p4_match to the table's chain inputs
# (succ_p4 and the rest, 2,550 ps). upd_plan and alloc_valid reach
# fwd_release in the table, whose glue to unpin takes 570 ps. Only make synth
# times these paths whole. p4_match crosses at 2,350 ps because the routed
# CAM needs about 2,290 ps from p4_valid, and fwd_ok at 900 ps because the
# routed CAM missed 1,450 ps at p1_fwd from fwd_ok at 1,000 ps, while the
# table delivers fwd_ok by about 650 ps before placement. alloc_valid
# crosses from nb_decide to the CAM at 1,800 ps, because the routed nb_decide
# kept 438 ps there while the routed CAM missed p4_match by 10.5 ps from
# p4_valid at 1,850 ps.
#
# unit, direction, crossing time (ps), ports
set crossings {
  nb_tag_lookup  in   150 {*}
  nb_tag_lookup  in   350 {alloc_mask*}
  nb_tag_lookup  out 2900 {look*}

  nb_part        in   150 {p2_valid p2_part* p3_valid p3_part* p4_valid p4_part* p4_walk_way* p4_set* p4_llc_old*}
  nb_part        in   250 {p4_walk}
  nb_part        in   400 {p3_walk_part*}
  nb_part        in  1900 {p4_llc_new* p4_walk_busy}
  nb_part        out  350 {part_mask_p3*}
  nb_part        out  650 {part_at_limit_p4 part_walk_full_p4}
  nb_part        in   400 {reg_part_limit reg_part_mask}
  nb_part        in  1600 {recount_commit}
  nb_part        in  1850 {recount_start}
  nb_part        out  400 {part_reg_occ}

  nb_decide      in   150 {valid op* rec* fwd fwd_wbb* llc_row* sf_row* llc_ce* llc_ue* sf_ce* sf_ue*
                           llc_mark sf_mark llc_busy* sf_busy*}
  nb_decide      in   600 {flush_active}
  nb_decide      in   750 {reclaim_evict}
  nb_decide      in   850 {look*}
  nb_decide      out  900 {upd_valid}
  nb_decide      out 1100 {err err_cnt* err_valid}
  nb_decide      out 1450 {alloc_rec* alloc_plan*}
  nb_decide      out 1800 {alloc_valid}
  nb_decide      out 1900 {llc_next* maint_result* spare_free}
  nb_decide      out 1950 {upd_plan*}
  nb_decide      out 2000 {bank_valid* bank_req* credit_valid credit_egress credit_bankq*}
  nb_decide      out 2900 {sf_next* llc_mark_next sf_mark_next pointer_move pointer_next* maint_valid
                           lrn_valid lrn*}

  nb_trk_table   in   400 {snp_busy* succ_p1_id* answer_msg* io_done*}
  nb_trk_table   in  1100 {ing_ready* rd_done* wr_done* dat_done* bank_rd_done* copy_done* bank_wr_done*
                           mod_done*}
  nb_trk_table   in  1200 {upd}
  nb_trk_table   in  1300 {ing_alloc*}
  nb_trk_table   in  1450 {p4_rec* p4_plan*}
  nb_trk_table   in  1600 {ack answer}
  nb_trk_table   in  1750 {ing_rec*}
  nb_trk_table   in  1950 {upd_plan*}
  nb_trk_table   in  2000 {arb_rec* p1_fwd_wbb*}
  nb_trk_table   in  2050 {mod_load*}
  nb_trk_table   in  2150 {p4_alloc*}
  nb_trk_table   in  2200 {p1_rearm* p1_link* p1_enter* p1_fwd succ_p1 pin rd_load* copy_load* dat_load*
                           rsp_load* wr_load* rsp_fire* snp_sent snp_sent_core*}
  nb_trk_table   in  2300 {arb_alloc* spare_take* grant* release_now* retire_any retire_recent}
  nb_trk_table   in  2550 {succ_p4 succ_p4_id* displace* p4_block* succ_ins unblock* trail_set* trail_clr*}
  nb_trk_table   in  2700 {unpin*}
  nb_trk_table   out  400 {*}
  nb_trk_table   out  900 {fwd_ok*}
  nb_trk_table   out 1000 {retire_ok* snoops_done* data_ready* want_* io_ready* ack_expect* dat_hdr*
                           rsp_msg*}
  nb_trk_table   out 2550 {fwd_release*}

  nb_trk_cam     in   150 {p1_valid p1_line* p1_id* p4_id*}
  nb_trk_cam     in   400 {in_cam* succ_valid* line*}
  nb_trk_cam     in   900 {fwd_ok*}
  nb_trk_cam     in  1450 {p4_line*}
  nb_trk_cam     in  1800 {p4_valid}
  nb_trk_cam     out 1100 {p1_match* p1_hit p1_tail*}
  nb_trk_cam     out 1450 {p1_fwd}
  nb_trk_cam     out 2350 {p4_match*}

  nb_trk_complete in  400 {line* copy_src* dat_poison*}
  nb_trk_complete in 1000 {want_* dat_hdr* rsp_msg*}
  nb_trk_complete out 1800 {rsp_id*}
  nb_trk_complete out 2200 {rd_load* copy_load* dat_load* rsp_load* wr_load*}
  nb_trk_complete in   400 {mem_trk_rd_ready}
  nb_trk_complete out  400 {trk_egr_dat_valid trk_egr_rsp_valid trk_lb_copy_valid
                           trk_mem_rd_valid trk_mem_wr_valid}

  nb_snoop_engine in  400 {trk_snp_line*}
  nb_snoop_engine in 1850 {trk_snp_load_valid*}
  nb_snoop_engine in 1950 {trk_snp_load_targets* trk_snp_load_op*}
  nb_snoop_engine out 400 {snp_trk_busy*}
  nb_snoop_engine out 1900 {snp_trk_sent*}

  nb_trk_alloc   in   400 {mshr_busy* wbb_busy* mshr_of_core* mshr_core*}
  nb_trk_alloc   in  2300 {mshr_free mshr_free_count* wbb_free wbb_free_count* mshr_take* take_core*
                           wbb_take*}
  nb_trk_alloc   out  400 {core_busy ing_avail ing_id mshr_free_cnt spare_avail spare_id}

  nb_trk_req_store in 400 {p1_alloc_q p1_grant_q p1_id_q* rec_op* rec_core* rec_txn* cleanup_core* wbb_rec*}
  nb_trk_req_store in 2000 {arb_trk_*}

  nb_trk_errors  in  1600 {ack_err answer_err}
  nb_trk_errors  out  400 {trk_reg_err_valid}

  nb_issue_arb   in   400 {ing_arb* io_arb* trk_arb* maint_arb* scrub_arb* egr_arb* dat_arb*
                           pipe_all_init_done}
  nb_issue_arb   out 2000 {arb_pipe_valid_p0 arb_pipe_op_p0* arb_trk_*}
  nb_issue_arb   in  1600 {pipe_all_p1_result}
  nb_issue_arb   in  2000 {pipe_arb_credit_bankq_p4 pipe_arb_credit_egress_p4
                           pipe_arb_credit_valid_p4}
}

set slice_crossings {
  nb_data_bank   in  2000 {pipe_dat_req_p4* pipe_dat_req_valid_p4*}
  nb_regs        in  1100 {pipe_reg_err_cnt_p4* pipe_reg_err_p4* pipe_reg_err_valid_p4}
  nb_maint       in  1450 {pipe_trk_alloc_rec_p4*}
  nb_maint       in  1600 {pipe_all_p1_result*}
  nb_maint       in  1850 {pipe_trk_alloc_valid_p4}
  nb_maint       out  600 {maint_pipe_flush_active}
  nb_io_port     in  1600 {pipe_all_p1_result*}
  nb_io_port     in  1900 {trk_io_retire*}
  nb_io_port     in  1950 {pipe_trk_upd_plan_p4*}
  nb_ingress     in  1600 {pipe_all_p1_result*}
  nb_scrub       in  1600 {pipe_all_p1_result*}
}

foreach {unit direction time patterns} [concat $crossings $slice_crossings] {
  if {$::env(DESIGN_NAME) ne $unit} {
    continue
  }
  foreach pattern $patterns {
    if {$direction eq "in"} {
      set ports [get_ports -quiet -filter "direction == input" $pattern]
      if {[llength $ports] > 0} {
        set_input_delay -max $time {*}$reference $ports
      }
    } else {
      set ports [get_ports -quiet -filter "direction == output" $pattern]
      if {[llength $ports] > 0} {
        set_output_delay -max [expr {$clk_period - $time}] {*}$reference $ports
      }
    }
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# In the slice, rst_n reaches only the asynchronous clear of nb_rst_sync,
# which asserts at once and releases two edges later, so the port has no
# timing path. The synchronized reset that every other flop uses is still
# timed for recovery and removal. In a unit run rst_n is that synchronized
# reset, so it keeps the port delays above and is timed like any input.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0 && $::env(DESIGN_NAME) eq "nb_llc_slice"} {
  set_false_path -from $reset_ports
}
