+incdir+rtl/include
rtl/hl_lin_delay.v
rtl/hl_lin_const.v
rtl/hl_lin_yt.v
rtl/hl_lin_gain.v
rtl/hl_lin_pmul.v
rtl/hl_lin_smac.v
rtl/hl_lin_cmac.v
rtl/hl_lin_est.v
rtl/hl_lin_bsub.v
rtl/hl_lin.v
dv/unit/lin/tb_lin.sv
