rtl/chk/nb_trk_flow_pkg.sv
rtl/chk/nb_data_array_chk.sv
rtl/chk/nb_egress_chk.sv
rtl/chk/nb_fifo_2in_chk.sv
rtl/chk/nb_ingress_chk.sv
rtl/chk/nb_issue_arb_chk.sv
rtl/chk/nb_line_buf_chk.sv
rtl/chk/nb_mem_fifo_chk.sv
rtl/chk/nb_mem_port_chk.sv
rtl/chk/nb_tag_pipe_chk.sv
rtl/chk/nb_trackers_chk.sv
rtl/chk/nb_amo_modify_chk.sv
rtl/chk/nb_io_port_chk.sv
rtl/chk/nb_learn_chk.sv
rtl/chk/nb_trk_props_chk.sv
rtl/chk/nb_trk_life_chk.sv
rtl/chk/nb_trk_rec_chk.sv
rtl/chk/nb_sf_holder_chk.sv
rtl/chk/nb_maint_chk.sv
rtl/chk/nb_rst_sync_chk.sv
rtl/chk/nb_regs_chk.sv
rtl/chk/nb_ram_1r1w_chk.sv
