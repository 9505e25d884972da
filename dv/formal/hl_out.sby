[tasks]
order
late
data
cover

[options]
order: mode bmc
order: depth 56
late: mode bmc
late: depth 50
data: mode bmc
data: depth 46
cover: mode cover
cover: depth 50

[engines]
order: abc bmc3
late: abc bmc3
data: abc bmc3
cover: smtbmc yices

[script]
# order: lanes tied to zero, vectors told apart by tone, flags and tlast.
# Bounded at depth 56, which does not wrap the 64-entry buffer: the 65th
# vector leaves at step 173 at the earliest. Writes come at most 38 cycles
# after the admission, because with the write of the receive pipe (43)
# abc bmc3 spent more than 15 minutes on step 52.
# late: the same with writes up to the cycle before the beat, shallower.
# data: full 384-bit lanes, writes up to the cycle before the beat, shallower.
data: read_slang --top hl_out_props -G DATA_CHECK=1 hl_defs.vh fakeregfile_64x64.v hl_sim_ram.v hl_ram_pad.v hl_ram_1r1w.v hl_out.v hl_out_props.sv
order: read_slang --top hl_out_props -G DATA_CHECK=0 -G DEADLINE=38 hl_defs.vh fakeregfile_64x64.v hl_sim_ram.v hl_ram_pad.v hl_ram_1r1w.v hl_out.v hl_out_props.sv
late: read_slang --top hl_out_props -G DATA_CHECK=0 hl_defs.vh fakeregfile_64x64.v hl_sim_ram.v hl_ram_pad.v hl_ram_1r1w.v hl_out.v hl_out_props.sv
cover: read_slang --top hl_out_props -G DATA_CHECK=0 hl_defs.vh fakeregfile_64x64.v hl_sim_ram.v hl_ram_pad.v hl_ram_1r1w.v hl_out.v hl_out_props.sv
prep -top hl_out_props

[files]
../../rtl/include/hl_defs.vh
../../rtl/sim/fakeregfile_64x64.v
../../rtl/sim/hl_sim_ram.v
../../rtl/mem/hl_ram_pad.v
../../rtl/mem/hl_ram_1r1w.v
../../rtl/hl_out.v
hl_out_props.sv
