+incdir+rtl/include
+incdir+dv/unit/common
rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x34.v
rtl/sim/hl_sim_ram.v
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_sp.v
rtl/hl_tbuf.v
dv/checkers/hl_tbuf_checker.sv
dv/unit/common/tb_unit_end.sv
dv/unit/tbuf/tb_tbuf_lane.sv
dv/unit/tbuf/tb_tbuf.sv
