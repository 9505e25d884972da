[tasks]
prove
count
cover

[options]
prove: mode prove
count: mode bmc
count: depth 60
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
count: smtbmc yices
cover: smtbmc yices

[script]
# prove and cover: SEND_DELAY 8 lets vectors leave sooner than hl_out can (44
# cycles), which only adds behaviours. count: the drain-count properties are
# bounded at depth 60 and use the hl_out latency itself. Both banks drain
# twice by step 34 of the cover task (cp_two_drains), but not within the
# depth of count.
prove: read_slang --top hl_tbuf_props -G BANK_TONES=256 -G SEND_DELAY=8 -G GROUP=1 hl_defs.vh hl_ram_sp_free.sv hl_rot_admit.v hl_rot_cmul.v hl_rot.v hl_tbuf.v hl_tbuf_props.sv
count: read_slang --top hl_tbuf_props -G BANK_TONES=256 -G GROUP=2 hl_defs.vh hl_ram_sp_free.sv hl_rot_admit.v hl_rot_cmul.v hl_rot.v hl_tbuf.v hl_tbuf_props.sv
cover: read_slang --top hl_tbuf_props -G BANK_TONES=256 -G SEND_DELAY=8 hl_defs.vh hl_ram_sp_free.sv hl_rot_admit.v hl_rot_cmul.v hl_rot.v hl_tbuf.v hl_tbuf_props.sv
prep -top hl_tbuf_props

[files]
../../rtl/include/hl_defs.vh
../../rtl/hl_rot_admit.v
../../rtl/hl_rot_cmul.v
../../rtl/hl_rot.v
../../rtl/hl_tbuf.v
hl_ram_sp_free.sv
hl_tbuf_props.sv
dv/formal/hl_rot_map.svh hl_rot_map.svh
