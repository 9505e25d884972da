source $::env(SCRIPTS_DIR)/load.tcl

# HL_STAGE=synth times the synthesized netlist, HL_STAGE=final the routed one
set stage [expr {[info exists ::env(HL_STAGE)] ? $::env(HL_STAGE) : "synth"}]

# DESIGN
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  # Synthesis leaves high-fanout nets on a single driver (a bank enable drives
  # 46 macro pins through one INVx1). Buffer them as the floorplan step will,
  # so that the figure shows logic depth and not a missing buffer tree.
  repair_design
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  source [file join [file dirname [info script]] block_early.tcl]
  hl_block_early
}

# ROUTING
if {$stage ne "synth"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set terms [expr {[$net getITermCount] + [$net getBTermCount]}]
    if {$terms >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts "HL unrouted $unrouted"
}

# SIZE
puts "HL cells [llength [[ord::get_db_block] getInsts]]"
report_design_area

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set tns [sta::total_negative_slack -max -corner $corner]
  set hold_tns [sta::total_negative_slack -min -corner $corner]
  # Full precision: a slack of -0.04 ps printed as -0.0 would read as met.
  puts "HL slack $corner setup $setup hold $hold tns $tns hold_tns $hold_tns"
}

# RESET
# rst_n is timed like every other input. Its worst paths are printed apart,
# because they run through the buffer tree of the reset net.
set rst [get_ports -quiet rst_n]
if {[llength $rst]} {
  foreach corner $::env(CORNERS) {
    set figures {}
    foreach delay {max min} {
      set paths [find_timing_paths -from $rst -path_delay $delay -corner $corner \
                   -group_path_count 1 -endpoint_path_count 1]
      lappend figures [expr {[llength $paths] ? [get_property [lindex $paths 0] slack] : "none"}]
    }
    puts "HL reset $corner setup [lindex $figures 0] hold [lindex $figures 1]"
  }
  report_checks -from $rst -path_delay max -corner WC -digits 1 -fields {fanout}
} else {
  puts "HL reset none"
}

# WORST PATHS
report_checks -path_delay max -corner WC -group_path_count 8 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1
if {$stage ne "synth"} {
  report_checks -path_delay min -corner BC -group_path_count 3 -digits 1

  # INTERFACE PATHS
  # The launch and capture clock of the SDC at the ports, with the clock tree
  set data_in [all_inputs -no_clocks]
  foreach corner $::env(CORNERS) {
    report_checks -from $data_in -path_delay min -corner $corner -format full_clock_expanded \
      -digits 1
    report_checks -from $data_in -path_delay max -corner $corner -format full_clock_expanded \
      -digits 1
    report_checks -to [all_outputs] -path_delay max -corner $corner -format full_clock_expanded \
      -digits 1
  }
}

# EARLY ARRIVALS OF A BLOCK
if {$stage ne "synth" && [info exists ::env(HL_BLOCK)] && $::env(HL_BLOCK)} {
  hl_write_early
}

# TIMING MODELS AND BUFFERED NETLIST
# make synth times the joined design against a model of each unit, written
# here after the buffering above so that the model sees the buffered nets. The
# buffered netlist is kept for a join without a buffering run of its own. A
# failed model is reported and left missing, so the top-level run stops on it.
if {$stage eq "synth" && [info exists ::env(HL_TIMING_MODEL)] && $::env(HL_TIMING_MODEL)} {
  # A model carries the late delay of each arc at every corner, so a hold
  # check behind it would see the slow launch. Write the earliest BC arrival
  # at each output (rise and fall) for the top-level run to set as the
  # early delay of the arcs to that output.
  set early $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_BC_early.txt
  set out [open $early w]
  foreach port [get_ports -quiet * -filter "direction == output"] {
    foreach rf {rise fall} {
      set paths [find_timing_paths -path_delay min -corner BC -${rf}_to $port]
      if {[llength $paths]} {
        set point [lindex [get_property [lindex $paths 0] points] end]
        puts $out "[get_full_name $port] $rf [get_property $point arrival]"
      }
    }
  }
  close $out
  puts "HL early arrivals $early"

  foreach corner $::env(CORNERS) {
    set model $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
    if {[catch {write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
                  $model} error]} {
      puts "HL model $corner failed: $error"
      file delete -force $model
    } else {
      puts "HL model $corner $model"
    }
  }
  set netlist $::env(RESULTS_DIR)/1_synth_buffered.v
  if {[catch {write_verilog $netlist} error]} {
    puts "HL buffered netlist failed: $error"
    file delete -force $netlist
  } else {
    puts "HL buffered netlist $netlist"
  }
}

# The report reads a log without this line as a stopped run
puts "HL done"
