+incdir+dv/unit/learn
rtl/nb_pkg.sv
rtl/nb_tag_pkg.sv
rtl/nb_learn.sv
rtl/chk/nb_learn_chk.sv
dv/unit/learn/tb_learn.sv
