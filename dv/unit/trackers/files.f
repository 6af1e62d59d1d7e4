rtl/nb_pkg.sv
rtl/nb_io_pkg.sv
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
rtl/nb_ram_1r1w.sv
rtl/nb_trk_req_store.sv
rtl/nb_snoop_engine.sv
rtl/nb_trackers.sv
rtl/chk/nb_trackers_chk.sv
rtl/chk/nb_trk_rec_chk.sv
rtl/chk/nb_ram_1r1w_chk.sv
dv/unit/trackers/tb_trackers.sv
