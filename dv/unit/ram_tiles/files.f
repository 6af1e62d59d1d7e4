+define+SYNTHESIS
dv/unit/ram_tiles/macros/fakeram7_256x256.sv
dv/unit/ram_tiles/macros/fakeram7_256x32.sv
dv/unit/ram_tiles/macros/fakeram7_64x256.sv
dv/unit/ram_tiles/macros/fakeram7_64x28.sv
dv/unit/ram_tiles/macros/fakeram7_128x64.sv
dv/unit/ram_tiles/macros/fakeregfile_128x64.sv
dv/unit/ram_tiles/macros/fakeregfile_64x64.sv
dv/unit/ram_tiles/macros/fakeregfile_32x46.sv
rtl/nb_ram_sp.sv
rtl/nb_ram_sp_staged.sv
rtl/nb_ram_1r1w.sv
dv/unit/ram/nb_ram_sp_agent.sv
dv/unit/ram/nb_ram_1r1w_agent.sv
dv/unit/ram_tiles/tb_ram_tiles.sv
