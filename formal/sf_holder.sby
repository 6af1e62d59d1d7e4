[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang nb_pkg.sv nb_io_pkg.sv nb_maint_pkg.sv nb_tag_pkg.sv nb_srrip.sv nb_sf_victim.sv nb_tag_lookup.sv nb_decide_special.sv nb_decide.sv nb_sf_holder_formal.sv --top nb_sf_holder_formal
prep -top nb_sf_holder_formal

[files]
../rtl/nb_pkg.sv
../rtl/nb_io_pkg.sv
../rtl/nb_maint_pkg.sv
../rtl/nb_tag_pkg.sv
../rtl/nb_srrip.sv
../rtl/nb_sf_victim.sv
../rtl/nb_tag_lookup.sv
../rtl/nb_decide_special.sv
../rtl/nb_decide.sv
nb_sf_holder_formal.sv
