+define+NB_SLICE_BACKDOOR
-f rtl/nb_llc.f
-f rtl/nb_llc_chk.f
-f dv/tb/l2_files.f
+incdir+dv/tb/tests
dv/tb/nb_axi_mem.sv
dv/tb/nb_apb_bfm.sv
dv/tb/nb_io_bfm.sv
dv/tb/nb_reset_port_chk.sv
dv/tb/nb_accept_chk.sv
dv/tb/nb_io_order_chk.sv
dv/tb/nb_head_watchdog.sv
dv/tb/nb_ref_features.sv
dv/tb/nb_cover_mon.sv
dv/tb/tb_top.sv
