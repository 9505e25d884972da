# CLOCK
set clk_period 3125.0
create_clock -name clk -period $clk_period [get_ports clk]

# INTERFACE BUDGET
# A neighbouring unit or the modem spends at most 30% of the cycle on its side
# of a port; the shortest path on its side is one clock-to-q.
set io_max [expr {0.30 * $clk_period}]
set in_min 50.0
set out_min 0.0

set data_in [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max  $data_in
set_input_delay  -clock clk -min $in_min  $data_in
set_output_delay -clock clk -max $io_max  [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2.0 [all_outputs]
