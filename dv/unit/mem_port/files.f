rtl/nb_pkg.sv
rtl/nb_mem_fifo.sv
rtl/nb_mem_rr_pick.sv
rtl/nb_mem_rd.sv
rtl/nb_mem_wr.sv
rtl/nb_mem_port.sv
rtl/chk/nb_mem_fifo_chk.sv
rtl/chk/nb_mem_port_chk.sv
dv/unit/mem_port/tb_mem_port.sv
