rtl/nb_pkg.sv
rtl/nb_mem_fifo.sv
rtl/nb_mem_rr_pick.sv
rtl/nb_egress.sv
rtl/chk/nb_mem_fifo_chk.sv
rtl/chk/nb_egress_chk.sv
dv/unit/egress/tb_egress.sv
