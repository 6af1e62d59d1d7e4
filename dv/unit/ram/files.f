rtl/nb_ram_sp.sv
rtl/nb_ram_sp_staged.sv
rtl/nb_ram_1r1w.sv
dv/unit/ram/nb_ram_sp_agent.sv
dv/unit/ram/nb_ram_1r1w_agent.sv
dv/unit/ram/tb_ram.sv
