rtl/nb_pkg.sv
rtl/nb_ecc_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_ram_sp_staged.sv
rtl/nb_fifo_2in.sv
rtl/nb_data_bank.sv
rtl/nb_data_array.sv
rtl/chk/nb_fifo_2in_chk.sv
rtl/chk/nb_data_array_chk.sv
dv/unit/data_array/nb_ecc_ref_pkg.sv
dv/unit/data_array/nb_data_array_env.sv
dv/unit/data_array/tb_data_array.sv
