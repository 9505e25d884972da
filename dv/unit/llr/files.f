+incdir+rtl/include
rtl/hl_llr_axis.v
rtl/hl_llr_pack.v
rtl/hl_llr.v
dv/unit/llr/tb_llr.sv
