+incdir+rtl/include
+incdir+dv/model
rtl/hl_lin_delay.v
rtl/hl_enum_level.v
rtl/hl_enum_slice.v
rtl/hl_enum_window.v
rtl/hl_enum_axis_sel.v
rtl/hl_enum_axis.v
rtl/hl_enum_sort.v
rtl/hl_enum_merge.v
rtl/hl_enum.v
dv/model/hl_model_pkg.sv
dv/checkers/hl_enum_checker.sv
dv/unit/enum/tb_enum.sv
