+incdir+rtl/include
rtl/hl_rot_cmul.v
rtl/hl_rot_admit.v
rtl/hl_rot.v
dv/unit/rot/tb_rot.sv
dv/unit/rot_small/tb_rot_small.sv
