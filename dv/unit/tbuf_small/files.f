+incdir+rtl/include
rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x34.v
rtl/mem/hl_ram_sp.v
rtl/hl_tbuf.v
dv/checkers/hl_tbuf_checker.sv
dv/unit/tbuf/tb_tbuf_lane.sv
dv/unit/tbuf_small/tb_tbuf_small.sv
