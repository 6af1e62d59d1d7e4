[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
vcd_sim on

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -D NB_FORMAL_TRACKERS -D NB_PROVE_FLOW nb_pkg.sv nb_io_pkg.sv nb_trk_pkg.sv nb_trk_flow_pkg.sv nb_trk_prefix_or.sv nb_trk_find_first.sv nb_trk_rr_pick.sv nb_trk_rr_first.sv nb_trk_rr_pick_late.sv nb_trk_slot.sv nb_trk_cam.sv nb_trk_alloc.sv nb_trk_table.sv nb_trk_complete.sv nb_trk_errors.sv nb_ram_1r1w.sv nb_trk_req_store.sv nb_snoop_engine.sv nb_trackers.sv nb_trk_formal.sv --top nb_trk_formal
prep -top nb_trk_formal

[files]
../rtl/nb_pkg.sv
../rtl/nb_io_pkg.sv
../rtl/nb_trk_pkg.sv
../rtl/chk/nb_trk_flow_pkg.sv
../rtl/nb_trk_prefix_or.sv
../rtl/nb_trk_find_first.sv
../rtl/nb_trk_rr_pick.sv
../rtl/nb_trk_rr_first.sv
../rtl/nb_trk_rr_pick_late.sv
../rtl/nb_trk_slot.sv
../rtl/nb_trk_cam.sv
../rtl/nb_trk_alloc.sv
../rtl/nb_trk_table.sv
../rtl/nb_trk_complete.sv
../rtl/nb_trk_errors.sv
../rtl/nb_ram_1r1w.sv
../rtl/nb_trk_req_store.sv
../rtl/nb_snoop_engine.sv
../rtl/nb_trackers.sv
nb_trk_formal.sv
