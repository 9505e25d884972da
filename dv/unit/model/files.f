+incdir+rtl/include
+incdir+dv/model
dv/model/hl_model_pkg.sv
dv/unit/model/tb_model.sv
