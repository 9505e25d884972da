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

# BLOCKS OF A HIERARCHICAL UNIT
# The registers of a block sit behind the block's own clock tree, so the
# arrival at its clock pin stands for them only with the earliest and latest
# arrival inside the block added, as its routed layout gives them at this
# corner (clock_final_<corner>.txt of the block run). Such a pin is marked
# "block", followed by the two figures inside the block.
set inner [dict create]
set blocks [expr {[info exists ::env(BLOCKS)] ? $::env(BLOCKS) : ""}]
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if {$master ni $blocks} {
    continue
  }
  set file [file join [file dirname [file dirname $::env(RESULTS_DIR)]] \
    $::env(DESIGN_NICKNAME)_$master $::env(FLOW_VARIANT) clock_final_$corner.txt]
  if {![file exists $file]} {
    error "HL clock: no routed clock tree of block $master ($file)"
  }
  set first ""
  set last ""
  set f [open $file r]
  while {[gets $f line] >= 0} {
    if {[llength $line] < 3 || ![string is double -strict [lindex $line 1]]
        || ![string is double -strict [lindex $line 2]]} {
      close $f
      error "HL clock: unparsed line '$line' in $file"
    }
    if {$first eq "" || [lindex $line 1] < $first} {
      set first [lindex $line 1]
    }
    if {$last eq "" || [lindex $line 2] > $last} {
      set last [lindex $line 2]
    }
  }
  close $f
  if {$first eq ""} {
    error "HL clock: no clock pin in $file"
  }
  foreach pin [get_pins -quiet -of_objects [get_cells [$inst getName]] -filter "is_register_clock"] {
    dict set inner [get_full_name $pin] [list $first $last]
  }
  puts "HL clock block [$inst getName] $master inside $first to $last ps"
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
  if {[dict exists $inner $name]} {
    lassign [dict get $inner $name] first last
    set min [expr {$min + $first}]
    set max [expr {$max + $last}]
    puts $out "$name $min $max block $first $last"
  } else {
    puts $out "$name $min $max"
  }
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
