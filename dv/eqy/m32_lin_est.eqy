# every hl_lin_est instance, once per parameter set of the builds
[gold]
read_verilog -I rtl/include build/gold/rtl/hl_lin_est.v
chparam @PARAMETERS@ hl_lin_est
prep -top hl_lin_est

[gate]
read_verilog -I rtl/include rtl/hl_lin_est.v
chparam @PARAMETERS@ hl_lin_est
prep -top hl_lin_est

# The fault sends t = X_MIN down the saturation path instead of the product
# path, so the first stage differs and is compared only through v.
[match hl_lin_est]
gold-nomatch pos_*,neg_*,pp_*,gmax_*,sum,sum_pos,sum_neg

[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
