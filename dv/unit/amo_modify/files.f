rtl/nb_pkg.sv
rtl/nb_io_pkg.sv
rtl/nb_ram_1r1w.sv
rtl/nb_trk_prefix_or.sv
rtl/nb_trk_find_first.sv
rtl/nb_trk_rr_pick.sv
rtl/nb_trk_slot.sv
rtl/nb_mem_fifo.sv
rtl/nb_amo_alu.sv
rtl/nb_amo_operands.sv
rtl/nb_amo_modify.sv
rtl/chk/nb_mem_fifo_chk.sv
rtl/chk/nb_amo_modify_chk.sv
rtl/chk/nb_ram_1r1w_chk.sv
dv/unit/amo_modify/tb_amo_modify.sv
