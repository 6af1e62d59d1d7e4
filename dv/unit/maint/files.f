rtl/nb_pkg.sv
rtl/nb_maint_pkg.sv
rtl/nb_maint.sv
rtl/chk/nb_maint_chk.sv
dv/unit/maint/tb_maint.sv
