[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D NB_FORMAL_TRACKERS nb_pkg.sv nb_trk_flow_pkg.sv nb_trk_sum_formal.sv --top nb_trk_sum_formal
prep -top nb_trk_sum_formal

[files]
../rtl/nb_pkg.sv
../rtl/chk/nb_trk_flow_pkg.sv
nb_trk_sum_formal.sv
