rtl/nb_pkg.sv
rtl/nb_ram_1r1w.sv
rtl/nb_rr_arb.sv
rtl/nb_lb_fill_fifo.sv
rtl/nb_lb_copy.sv
rtl/nb_line_buf.sv
rtl/chk/nb_line_buf_chk.sv
rtl/chk/nb_ram_1r1w_chk.sv
dv/unit/line_buf/tb_line_buf.sv
