[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D NB_FORMAL_TRACKERS nb_pkg.sv nb_trk_pkg.sv nb_trk_prefix_or.sv nb_trk_find_first.sv nb_trk_rr_pick.sv nb_trk_slot.sv nb_snoop_engine.sv nb_trk_stage_formal.sv --top nb_trk_stage_formal
prep -top nb_trk_stage_formal

[files]
../rtl/nb_pkg.sv
../rtl/nb_trk_pkg.sv
../rtl/nb_trk_prefix_or.sv
../rtl/nb_trk_find_first.sv
../rtl/nb_trk_rr_pick.sv
../rtl/nb_trk_slot.sv
../rtl/nb_snoop_engine.sv
nb_trk_stage_formal.sv
