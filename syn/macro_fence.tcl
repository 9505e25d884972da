# Hook before macro placement (PRE_MACRO_PLACE_TCL).
# The macro placer pulls the macros to the core edge. A unit named in
# HL_MACRO_FENCE (syn/config.mk) keeps every macro that many microns inside
# the core, so that the nets from the pins on that edge pass beside the
# macro rather than through the narrow strip between macro and die edge.
if {[info exists ::env(HL_MACRO_FENCE)] && $::env(HL_MACRO_FENCE) ne ""} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  set inset $::env(HL_MACRO_FENCE)
  set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / double($dbu) + $inset}]
  set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / double($dbu) + $inset}]
  set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / double($dbu) - $inset}]
  set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / double($dbu) - $inset}]
  puts "HL macro fence $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY)\
    $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)"
}
