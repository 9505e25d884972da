+incdir+rtl/include
+incdir+dv/model
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
rtl/hl_recip_seed.v
rtl/hl_recip.v
rtl/hl_strobe.v
rtl/hl_qrd_post_solve.v
rtl/hl_qrd_post_smat.v
rtl/hl_qrd_post_snr.v
rtl/hl_qrd_post.v
dv/model/hl_model_pkg.sv
dv/unit/qrd_post/tb_qrd_post.sv
