# CLOCK PORT
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set clk_y [expr {([$die yMin] + [$die yMax]) / 2.0 / $dbu}]
place_pin -pin_name clk -layer M4 -location [list [expr {[$die xMin] / double($dbu)}] $clk_y] \
  -force_to_die_boundary
