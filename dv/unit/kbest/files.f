+incdir+rtl/include
+incdir+dv/model
dv/model/hl_model_pkg.sv
rtl/sim/fakeregfile_64x64.v
rtl/mem/hl_ram_1r1w.v
rtl/hl_lin_delay.v
rtl/hl_lin_rdelay.v
rtl/hl_lin_const.v
rtl/hl_enum_level.v
rtl/hl_enum_slice.v
rtl/hl_enum_window.v
rtl/hl_enum_axis_sel.v
rtl/hl_enum_axis.v
rtl/hl_enum_sort.v
rtl/hl_enum_merge.v
rtl/hl_enum.v
rtl/hl_kbest_const.v
rtl/hl_kbest_resid.v
rtl/hl_kbest_mlevel.v
rtl/hl_kbest_merge.v
rtl/hl_kbest_level.v
rtl/hl_kbest.v
dv/checkers/hl_kbest_checker.sv
dv/unit/kbest/tb_kbest_lane.sv
dv/unit/kbest/tb_kbest.sv
