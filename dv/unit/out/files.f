+incdir+rtl/include
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
rtl/hl_out.v
dv/checkers/hl_out_checker.sv
dv/unit/common/tb_unit_end.sv
dv/unit/out/tb_out.sv
