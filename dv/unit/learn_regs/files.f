rtl/nb_pkg.sv
rtl/nb_tag_pkg.sv
rtl/nb_learn.sv
rtl/nb_learn_regs.sv
rtl/chk/nb_learn_chk.sv
dv/unit/learn_regs/tb_learn_regs.sv
