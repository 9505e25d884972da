[tasks]
member
order
kept
cover

[options]
member: mode bmc
member: depth 24
order: mode bmc
order: depth 24
kept: mode bmc
kept: depth 24
cover: mode cover
cover: depth 26

[engines]
member: abc bmc3
order: abc bmc3
kept: abc bmc3
cover: smtbmc yices

[script]
# Bounded at 24 cycles: level b lists the vectors that enter level a in
# cycles 0 and 2. The three families are split because one proof over all
# of them stalls the solver.
read_slang --top hl_kbest_merge_props -G K_MAX=4 -G LATENCY=10 -G SPAN=4 -G SHIFT=0 hl_defs.vh hl_lin_delay.v hl_kbest_mlevel.v hl_kbest_merge.v hl_kbest_merge_props.sv
prep -top hl_kbest_merge_props
member: chformal -remove c:*ap_order c:*ap_kept
order: chformal -remove c:*ap_member c:*ap_kept
kept: chformal -remove c:*ap_member c:*ap_order
cover: chformal -assert -remove

[files]
../../rtl/include/hl_defs.vh
../../rtl/hl_lin_delay.v
../../rtl/hl_kbest_mlevel.v
../../rtl/hl_kbest_merge.v
hl_kbest_merge_props.sv
