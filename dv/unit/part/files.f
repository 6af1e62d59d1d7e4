rtl/nb_pkg.sv
rtl/nb_tag_pkg.sv
rtl/nb_maint_pkg.sv
rtl/nb_part.sv
dv/unit/part/tb_part.sv
