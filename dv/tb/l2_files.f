dv/tb/nb_coh_scoreboard.sv
dv/tb/nb_ref_model.sv
dv/tb/nb_l2_bfm.sv
dv/tb/nb_l2_cluster.sv
