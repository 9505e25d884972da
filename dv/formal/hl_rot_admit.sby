[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top hl_rot_admit_props -G BANK_TONES=256 hl_defs.vh hl_rot_admit.v hl_rot_admit_props.sv
prep -top hl_rot_admit_props

[files]
../../rtl/include/hl_defs.vh
../../rtl/hl_rot_admit.v
hl_rot_admit_props.sv
