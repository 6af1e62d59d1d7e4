rtl/nb_pkg.sv
rtl/nb_io_pkg.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/nb_ecc_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_ram_sp_staged.sv
rtl/nb_ram_1r1w.sv
rtl/nb_rst_stage.sv
rtl/nb_rst_sync.sv
rtl/nb_fifo_2in.sv
rtl/nb_rr_arb.sv
rtl/nb_data_bank.sv
rtl/nb_data_array.sv
rtl/nb_lb_fill_fifo.sv
rtl/nb_lb_copy.sv
rtl/nb_line_buf.sv
rtl/nb_tag_pkg.sv
rtl/nb_maint_pkg.sv
rtl/nb_entry_ecc.sv
rtl/nb_srrip.sv
rtl/nb_sf_victim.sv
rtl/nb_tag_lookup.sv
rtl/nb_part.sv
rtl/nb_decide_special.sv
rtl/nb_decide.sv
rtl/nb_tag_pipe.sv
rtl/nb_trk_pkg.sv
rtl/nb_trk_prefix_or.sv
rtl/nb_trk_find_first.sv
rtl/nb_trk_rr_pick.sv
rtl/nb_trk_rr_first.sv
rtl/nb_trk_rr_pick_late.sv
rtl/nb_trk_slot.sv
rtl/nb_trk_cam.sv
rtl/nb_trk_alloc.sv
rtl/nb_trk_table.sv
rtl/nb_trk_complete.sv
rtl/nb_trk_errors.sv
rtl/nb_trk_req_store.sv
rtl/nb_snoop_engine.sv
rtl/nb_trackers.sv
rtl/nb_mem_fifo.sv
rtl/nb_mem_rr_pick.sv
rtl/nb_mem_rd.sv
rtl/nb_mem_wr.sv
rtl/nb_mem_port.sv
rtl/nb_egress.sv
rtl/nb_ingress.sv
rtl/nb_amo_alu.sv
rtl/nb_amo_operands.sv
rtl/nb_amo_modify.sv
rtl/nb_io_wr.sv
rtl/nb_io_rd.sv
rtl/nb_io_issue.sv
rtl/nb_io_slots.sv
rtl/nb_io_err.sv
rtl/nb_io_port.sv
rtl/nb_issue_arb.sv
rtl/nb_learn.sv
rtl/nb_learn_regs.sv
rtl/nb_regs.sv
rtl/nb_maint.sv
rtl/nb_scrub.sv
rtl/nb_llc_slice.sv
