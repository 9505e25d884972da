# CLOCK
set clk_period 3125.0
create_clock -name clk -period $clk_period [get_ports clk]

# INTERFACE BUDGET
# A neighbouring unit or the modem spends at most 30% of the cycle on its side
# of a port; the shortest path on its side is one clock-to-q.
set io_max [expr {0.30 * $clk_period}]
set in_min 50.0
set out_min 0.0

# NEIGHBOUR CLOCK TREE
# The flop that drives an input port sits behind the clock tree of its own
# unit, so every input launch is moved by that unit's insertion delay: for
# hold the smallest measured (45 ps, the register-file clock pins of
# hl_out at BC after CTS), for setup the largest (280 ps, the flops of hl_rot
# at WC after routing). Hold across a boundary is checked here, at the
# receiving unit; the output side keeps an ideal capture edge.
set launch_early 45.0
set launch_late 280.0

set data_in [all_inputs -no_clocks]

set_input_delay  -clock clk -max [expr {$io_max + $launch_late}] $data_in
set_input_delay  -clock clk -min [expr {$in_min + $launch_early}] $data_in
set_output_delay -clock clk -max $io_max  [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2.0 [all_outputs]
