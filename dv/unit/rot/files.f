+incdir+rtl/include
+incdir+dv/model
rtl/hl_rot_cmul.v
rtl/hl_rot_admit.v
rtl/hl_rot.v
dv/model/hl_model_pkg.sv
dv/unit/rot/tb_rot.sv
