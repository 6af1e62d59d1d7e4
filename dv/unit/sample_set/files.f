rtl/nb_pkg.sv
dv/unit/sample_set/tb_sample_set.sv
