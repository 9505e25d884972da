+incdir+rtl/include
-y rtl
-y rtl/mem
-y rtl/sim
+libext+.v
dv/unit/qrd/tb_qrd.sv
