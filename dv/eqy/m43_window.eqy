# every hl_enum_window instance, once per parameter set of the builds
[gold]
read_verilog -I rtl/include build/gold/rtl/hl_enum_window.v
chparam @PARAMETERS@ hl_enum_window
prep -top hl_enum_window

[gate]
read_verilog -I rtl/include rtl/hl_enum_window.v
chparam @PARAMETERS@ hl_enum_window
prep -top hl_enum_window

# Whole nets per partition keep the count of Yosys runs low
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
