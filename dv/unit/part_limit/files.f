rtl/nb_pkg.sv
rtl/nb_tag_pkg.sv
rtl/nb_maint_pkg.sv
rtl/nb_part.sv
dv/unit/part_limit/tb_part_limit.sv
