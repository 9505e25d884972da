+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/common
dv/model/hl_model_pkg.sv
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
rtl/hl_lin_delay.v
rtl/hl_lin_rdelay.v
rtl/hl_lin_const.v
-f dv/unit/enum/enum_rtl.f
rtl/hl_kbest_const.v
rtl/hl_kbest_resid.v
rtl/hl_kbest_mlevel.v
rtl/hl_kbest_merge.v
rtl/hl_enum_child.v
rtl/hl_kbest_level.v
rtl/hl_kbest.v
dv/checkers/hl_kbest_checker.sv
dv/formal/hl_kbest_merge_sva.sv
dv/unit/common/tb_unit_end.sv
dv/unit/kbest/tb_kbest_lane.sv
dv/unit/kbest/tb_kbest.sv
