rtl/nb_pkg.sv
rtl/nb_io_pkg.sv
rtl/nb_ram_sp.sv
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
rtl/chk/nb_tag_pipe_chk.sv
dv/unit/tag_pipe/tb_tag_pipe.sv
