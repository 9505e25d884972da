+incdir+rtl/include
+incdir+dv/unit/common
+incdir+dv/unit/csi
rtl/hl_isqrt.v
rtl/hl_csi.v
dv/unit/common/tb_unit_end.sv
dv/unit/csi/tb_csi_lane.sv
dv/unit/csi/tb_csi_noise.sv
dv/unit/csi/tb_csi.sv
