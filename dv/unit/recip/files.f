+incdir+rtl/include
rtl/hl_recip_seed.v
rtl/hl_recip.v
dv/unit/recip/tb_recip_lane.sv
dv/unit/recip/tb_recip.sv
