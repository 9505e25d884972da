[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 26

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# prove: k-induction over full 22-bit metrics. A list of level b depends on
# the inputs of the last eleven cycles, so depth 12 closes the induction.
# The step lemmas of each merge (children sorted, half lists, cross merge)
# let the solver take one network stage at a time.
read_slang --top hl_kbest_merge_props -G K_MAX=4 -G LATENCY=10 hl_defs.vh hl_lin_delay.v hl_kbest_mlevel.v hl_kbest_merge.v hl_kbest_merge_props.sv
prep -top hl_kbest_merge_props
cover: chformal -assert -remove

[files]
../../rtl/include/hl_defs.vh
../../rtl/hl_lin_delay.v
../../rtl/hl_kbest_mlevel.v
../../rtl/hl_kbest_merge.v
hl_kbest_merge_props.sv
