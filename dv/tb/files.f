-f dv/design.f
dv/tb/hl_check_pkg.sv
dv/tb/hl_tb_if.sv
dv/model/hl_model_pkg.sv
dv/tb/hl_tb_pkg.sv
dv/tb/hl_tests.sv
dv/checkers/hl_axis_checker.sv
dv/checkers/hl_mimo_checker.sv
dv/checkers/hl_out_checker.sv
dv/checkers/hl_apb_checker.sv
dv/checkers/hl_tbuf_checker.sv
dv/checkers/hl_enum_checker.sv
dv/checkers/hl_kbest_checker.sv
dv/checkers/hl_llr_checker.sv
dv/formal/hl_rot_admit_sva.sv
dv/formal/hl_tbuf_sva.sv
dv/formal/hl_out_sva.sv
dv/formal/hl_ctl_sva.sv
dv/formal/hl_kbest_merge_sva.sv
dv/checkers/hl_bind_top.sv
dv/checkers/hl_bind.sv
dv/gls/hl_gls_recorder.sv
dv/tb/tb_hl_mimo.sv
