rtl/nb_tag_pkg.sv
rtl/nb_entry_ecc.sv
rtl/nb_srrip.sv
rtl/nb_sf_victim.sv
rtl/nb_tag_lookup.sv
rtl/nb_decide_special.sv
rtl/nb_decide.sv
rtl/nb_tag_pipe.sv
