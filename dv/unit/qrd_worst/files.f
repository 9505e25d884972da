+incdir+rtl/include
+incdir+dv/model
-y rtl
-y rtl/mem
-y rtl/sim
+libext+.v
dv/model/hl_model_pkg.sv
dv/unit/qrd/tb_qrd.sv
dv/unit/qrd_worst/tb_qrd_worst.sv
