rtl/chk/nb_fifo_2in_chk.sv
rtl/chk/nb_data_array_chk.sv
rtl/chk/nb_line_buf_chk.sv
