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

# INTERFACE CLOCK
# A partition is one piece of a block whose clock tree is balanced as a whole,
# so the neighbour that drives an input sees the clock at about the insertion
# delay of this partition's own tree. The flow reads one SDC for both corners,
# so the launch follows the clock arrival at one register clock pin of the
# partition (HL_CLOCK_PIN, the earliest in its pnr-clock run), which OpenSTA
# takes per corner once the clock is propagated and as zero while it is ideal.
# HL_CLOCK_SPREAD moves the setup launch from that pin to the latest clock pin.
# The clock pin of a block stands for the registers behind the block's own
# tree, so with such a pin the hold launch is HL_CLOCK_OFFSET later, the
# earliest arrival inside the block at either corner.
# OpenSTA ignores a reference pin on an output, so the setup capture of an
# output is moved by a fixed HL_CLOCK_EARLY, the earliest arrival at either
# corner. Hold across a boundary is checked at the receiving unit.
# A run without figures (HL_CLOCK_IDEAL: synthesis, the pnr-clock
# measurement) launches and captures at the ideal edge, where every register
# of the partition is before clock tree synthesis.
proc hl_env {name} {
  if {![info exists ::env($name)]} {
    return ""
  }
  return $::env($name)
}

set clock_pin [hl_env HL_CLOCK_PIN]
if {$clock_pin ne ""} {
  set spread [hl_env HL_CLOCK_SPREAD]
  set early [hl_env HL_CLOCK_EARLY]
  set offset [hl_env HL_CLOCK_OFFSET]
  if {$offset eq ""} {
    set offset 0
  }
  foreach figure {spread early offset} {
    if {![string is double -strict [set $figure]]} {
      error "HL_CLOCK_[string toupper $figure] '[set $figure]' is not a figure"
    }
  }
  set reference [get_pins -quiet $clock_pin]
  if {[llength $reference] != 1} {
    error "HL_CLOCK_PIN '$clock_pin' is not a pin of [current_design]"
  }
  puts "HL interface clock pin $clock_pin spread $spread early $early offset $offset"
  set_input_delay -clock clk -max [expr {$io_max + $spread}] -reference_pin $reference $data_in
  set_input_delay -clock clk -min [expr {$in_min + $offset}] -reference_pin $reference $data_in
  set_output_delay -clock clk -max [expr {$io_max - $early}] [all_outputs]
} elseif {[hl_env HL_CLOCK_IDEAL] ne ""} {
  puts "HL interface clock ideal"
  set_input_delay -clock clk -max $io_max $data_in
  set_input_delay -clock clk -min $in_min $data_in
  set_output_delay -clock clk -max $io_max [all_outputs]
} else {
  error "no interface clock figures for [current_design], see make pnr-clock"
}
set_output_delay -clock clk -min $out_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2.0 [all_outputs]
