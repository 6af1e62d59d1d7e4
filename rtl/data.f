rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/nb_ecc_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_ram_sp_staged.sv
rtl/nb_ram_1r1w.sv
rtl/nb_rst_stage.sv
rtl/nb_rst_sync.sv
rtl/nb_fifo_2in.sv
rtl/nb_rr_arb.sv
rtl/nb_data_bank.sv
rtl/nb_data_array.sv
rtl/nb_lb_fill_fifo.sv
rtl/nb_lb_copy.sv
rtl/nb_line_buf.sv
