[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top hl_ctl_props -G K_MAX=8 -G BANK_TONES=256 hl_defs.vh hl_ctl.v hl_ctl_props.sv
prep -top hl_ctl_props

[files]
../../rtl/include/hl_defs.vh
../../rtl/hl_ctl.v
hl_ctl_props.sv
