# Hook before CTS and before global route (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL).
# repair_timing stops with RSZ-0060 once its buffers reach 20% of the
# instances. A unit named in HL_MAX_BUFFER_PERCENT (syn/config.mk) gets its
# own limit for both timing repairs of the flow; the margins, the constraints
# and the rest of the repair are unchanged.
if {[info exists ::env(HL_MAX_BUFFER_PERCENT)] && $::env(HL_MAX_BUFFER_PERCENT) ne ""
    && [info procs orfs_repair_timing_helper] eq ""} {
  puts "HL repair_timing -max_buffer_percent $::env(HL_MAX_BUFFER_PERCENT)"
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper -max_buffer_percent $::env(HL_MAX_BUFFER_PERCENT) {*}$args
  }
}

# LEGALIZER WINDOW
# A unit named in HL_DPL_MAX_DISPLACEMENT (syn/config.mk) lets detailed
# placement move a cell that far, in microns, in both timing steps.
if {[info exists ::env(HL_DPL_MAX_DISPLACEMENT)] && $::env(HL_DPL_MAX_DISPLACEMENT) ne ""
    && [info procs orfs_detailed_placement] eq ""} {
  puts "HL detailed_placement -max_displacement $::env(HL_DPL_MAX_DISPLACEMENT)"
  rename detailed_placement orfs_detailed_placement
  proc detailed_placement { args } {
    orfs_detailed_placement -max_displacement $::env(HL_DPL_MAX_DISPLACEMENT) {*}$args
  }
}

# CLOCK WIRES
# clock_tree_synthesis repairs long clock wires with the limit that rsz
# derives from the slow corner, which left the six register-file clock pins
# of hl_qrd_post on one unbuffered 150 um net (1.8 ns of slew, 760 ps of
# wire at BC). A unit named in HL_CLOCK_MAX_WIRE (syn/config.mk) has its
# clock nets repaired again to that length, in microns, right after the tree
# is built and before the tree is timed and legalized.
if {[info exists ::env(HL_CLOCK_MAX_WIRE)] && $::env(HL_CLOCK_MAX_WIRE) ne ""
    && [info commands orfs_clock_tree_synthesis] eq ""} {
  puts "HL repair_clock_nets -max_wire_length $::env(HL_CLOCK_MAX_WIRE)"
  rename clock_tree_synthesis orfs_clock_tree_synthesis
  proc clock_tree_synthesis { args } {
    orfs_clock_tree_synthesis {*}$args
    repair_clock_nets -max_wire_length $::env(HL_CLOCK_MAX_WIRE)
  }
}

# EARLY DELAYS OF THE BLOCK MODELS
# Both hold repairs of a unit see the early delays of its block instances
# (syn/block_early.tcl).
source [file join [file dirname [info script]] block_early.tcl]
hl_block_early
