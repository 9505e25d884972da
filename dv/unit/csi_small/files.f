+incdir+rtl/include
rtl/hl_isqrt.v
rtl/hl_csi.v
dv/unit/csi/tb_csi_lane.sv
dv/unit/csi_small/tb_csi_small.sv
