-f rtl/hl_mimo.f
rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x34.v
rtl/sim/fakeregfile_64x64.v
rtl/sim/hl_sim_ram.v
