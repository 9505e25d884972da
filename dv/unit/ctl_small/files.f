+incdir+rtl/include
rtl/hl_ctl.v
dv/checkers/hl_apb_checker.sv
dv/unit/ctl/tb_ctl.sv
dv/unit/ctl_small/tb_ctl_small.sv
