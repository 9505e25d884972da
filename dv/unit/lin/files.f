+incdir+rtl/include
rtl/hl_lin_delay.v
rtl/hl_lin_rdelay.v
rtl/hl_lin_const.v
rtl/hl_lin_yt.v
rtl/hl_lin_gain.v
rtl/hl_lin_gl.v
rtl/hl_lin_est.v
rtl/hl_lin_pair.v
rtl/hl_lin_bsub.v
rtl/hl_lin.v
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
dv/unit/lin/tb_lin.sv
