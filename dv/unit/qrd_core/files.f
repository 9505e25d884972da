+incdir+rtl/include
rtl/mem/hl_ram_pad.v
rtl/mem/hl_ram_1r1w.v
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
rtl/hl_cordic_iter.v
rtl/hl_cordic_gain.v
rtl/hl_cordic_vec.v
rtl/hl_cordic_rot.v
rtl/hl_qrd_fdelay.v
rtl/hl_qrd_phase.v
rtl/hl_qrd_step.v
rtl/hl_qrd_step0.v
rtl/hl_qrd_step1.v
rtl/hl_qrd_step2.v
rtl/hl_qrd_step3.v
rtl/hl_qrd_core.v
dv/unit/qrd_core/tb_qrd_core.sv
