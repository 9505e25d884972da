# Parent grid of a unit laid out in blocks. The core grid is that of the
# platform (M1 and M2 rails, M5 and M6 straps). A hardened block brings its own
# rails and M5 straps as power pins (BLOCK_grid_strategy.tcl) and routes no
# higher than M5, so the parent M6 straps run over it and drop vias onto its
# M5 pins. Register files and RAMs keep their M4 pins under the M5 straps.
source $::env(SCRIPTS_DIR)/util.tcl

# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# MACRO GRIDS
set blocks {}
set memories {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if {$master in $::env(BLOCKS)} {
    lappend blocks $master
  } else {
    lappend memories $master
  }
}
set blocks [lsort -unique $blocks]
set memories [lsort -unique $memories]

if {[llength $blocks]} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $blocks \
    -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
  add_pdn_connect -grid {blocks} -layers {M5 M6}
}

if {[llength $memories]} {
  define_pdn_grid -name {memories} -voltage_domains {CORE} -macro -cells $memories \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {memories} -layers {M4 M5}
  define_pdn_grid -name {memories_turned} -voltage_domains {CORE} -macro -cells $memories \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {memories_turned} -layers {M4 M5}
}
