rtl/nb_mem_fifo.sv
rtl/nb_mem_rr_pick.sv
rtl/nb_mem_rd.sv
rtl/nb_mem_wr.sv
rtl/nb_mem_port.sv
rtl/nb_egress.sv
