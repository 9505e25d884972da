+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/ram
rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x34.v
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
rtl/mem/hl_ram_sp.v
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
dv/unit/common/tb_unit_end.sv
dv/unit/ram/tb_ram_sp_lane.sv
dv/unit/ram/tb_ram_1r1w_lane.sv
dv/unit/ram/tb_ram.sv
