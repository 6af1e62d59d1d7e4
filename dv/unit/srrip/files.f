rtl/nb_pkg.sv
rtl/nb_srrip.sv
rtl/nb_sf_victim.sv
dv/unit/srrip/tb_srrip.sv
