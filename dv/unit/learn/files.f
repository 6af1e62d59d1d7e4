+incdir+dv/unit/learn
rtl/nb_pkg.sv
rtl/nb_tag_pkg.sv
rtl/nb_learn.sv
dv/unit/learn/tb_learn.sv
