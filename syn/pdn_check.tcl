source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

# Standard cells are not placed yet, so only the macros and tap cells are
# kept (in memory) and the grid is checked against them.
set block [ord::get_db_block]
set removed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ni {BLOCK CORE_WELLTAP}} {
    odb::dbInst_destroy $inst
    incr removed
  }
}
puts "HL pdn removed $removed cells, kept [llength [$block getInsts]]"
foreach inst [find_macros] {
  puts "HL pdn macro [$inst getName] [[$inst getMaster] getName] [$inst getOrient]"
}

set failed 0
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} msg]} {
    puts "HL pdn $net FAIL $msg"
    set failed 1
  } else {
    puts "HL pdn $net pass"
  }
}
if {$failed} {
  error "HL pdn: power grid not connected"
}
