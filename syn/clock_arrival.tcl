source $::env(SCRIPTS_DIR)/load.tcl

# HL_CLOCK_STAGE=cts reads the tree after clock tree synthesis on the
# placement estimate, HL_CLOCK_STAGE=final the routed layout
set stage [expr {[info exists ::env(HL_CLOCK_STAGE)] ? $::env(HL_CLOCK_STAGE) : "cts"}]
set corners $::env(CORNERS)
if {[llength $corners] != 1} {
  error "HL clock: load exactly one corner, not '$corners'"
}
set corner [lindex $corners 0]

# DESIGN
if {$stage eq "cts"} {
  load_design 4_1_cts.odb 4_cts.sdc
  estimate_parasitics -placement
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "HL clock: unknown stage '$stage'"
}
set_propagated_clock [all_clocks]

# CLOCK PINS
# Register clock pins, and the clock pins of macros, which all_registers
# leaves out when their model has no sequential group.
set pins {}
foreach pin [all_registers -clock_pins] {
  lappend pins [get_full_name $pin]
}
foreach inst [find_macros] {
  foreach pin [get_pins -quiet -of_objects [get_cells [$inst getName]] -filter "is_register_clock"] {
    lappend pins [get_full_name $pin]
  }
}
set pins [lsort -unique $pins]
if {[llength $pins] == 0} {
  error "HL clock: no register or macro clock pin in [current_design]"
}

# ARRIVALS
set out_file $::env(RESULTS_DIR)/clock_${stage}_$corner.txt
set out [open $out_file w]
set early {}
set late {}
foreach name $pins {
  set pin [get_pins $name]
  set min [get_property $pin arrival_min_rise]
  set max [get_property $pin arrival_max_rise]
  if {![string is double -strict $min] || ![string is double -strict $max]
      || abs($min) > 1e20 || abs($max) > 1e20} {
    close $out
    file delete $out_file
    error "HL clock: no clock arrival at $name ($min, $max)"
  }
  puts $out "$name $min $max"
  if {$early eq "" || $min < [lindex $early 0]} {
    set early [list $min $name]
  }
  if {$late eq "" || $max > [lindex $late 0]} {
    set late [list $max $name]
  }
}
close $out

puts "HL clock $corner $stage pins [llength $pins] early [lindex $early 0] [lindex $early 1]\
  late [lindex $late 0] [lindex $late 1]"
puts "HL clock file $out_file"
