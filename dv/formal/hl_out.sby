[tasks]
order
late
data
cover

[options]
order: mode bmc
order: depth 53
late: mode bmc
late: depth 50
data: mode bmc
data: depth 46
cover: mode cover
cover: depth 50

[engines]
order: smtbmc bitwuzla
late: abc bmc3
data: abc bmc3
cover: smtbmc yices

[script]
# order: lanes tied to zero, vectors told apart by tone, flags and tlast.
# Bounded at depth 53, which does not wrap the 64-entry buffer: the 65th
# vector leaves at step 173 at the earliest. Writes come at most 38 cycles
# after the admission. With the three output slots abc bmc3 needed 713 s to
# reach step 52, and bitwuzla 2.5 minutes for step 53 and more than 5 for
# step 54, so the bound went down from 56.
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
