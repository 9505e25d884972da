+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/common
dv/model/hl_model_pkg.sv
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
rtl/hl_lin_rdelay.v
rtl/hl_llr_axis.v
rtl/hl_llr_pack.v
rtl/hl_llr_bias.v
rtl/hl_llr_tree.v
rtl/hl_llr.v
dv/checkers/hl_llr_checker.sv
dv/unit/llr/tb_llr_lane.sv
dv/unit/llr/tb_llr.sv
