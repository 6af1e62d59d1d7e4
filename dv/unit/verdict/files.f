rtl/nb_pkg.sv
rtl/nb_tag_pkg.sv
rtl/nb_learn.sv
rtl/chk/nb_learn_chk.sv
dv/unit/verdict/tb_verdict.sv
