# Hook after macro placement (POST_MACRO_PLACE_TCL).
# The macro placer takes the fence of syn/macro_fence.tcl as a weighted goal
# and still puts some macros a few microns from the die edge. For a unit
# named in HL_MACRO_FENCE this hook makes the fence bind: every macro that
# lies outside the core inset by HL_MACRO_FENCE is shifted inside it, and
# macros that then come closer than their two halos are pushed apart, along
# the axis of the smaller overlap, until none overlap. Each shift is a
# multiple of a grid that holds every routing track and the rows, so the
# macro pins stay on the tracks where the placer put them. The hook stops
# the flow when the macros do not fit the inset core.
if {[info exists ::env(HL_MACRO_FENCE)] && $::env(HL_MACRO_FENCE) ne ""} {
  set block [ord::get_db_block]
  set tech [[ord::get_db] getTech]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set inset [expr {round($::env(HL_MACRO_FENCE) * $dbu)}]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set space_x [expr {round(2 * $halo_x * $dbu)}]
  set space_y [expr {round(2 * $halo_y * $dbu)}]

  proc hl_gcd {a b} {
    while {$b != 0} { lassign [list $b [expr {$a % $b}]] a b }
    return $a
  }
  proc hl_lcm {a b} { expr {$a / [hl_gcd $a $b] * $b} }

  # Grid: the pitch of every routing layer in its direction, the site width
  # and the row height
  set row [lindex [$block getRows] 0]
  set site [$row getSite]
  set grid_x [$site getWidth]
  set grid_y [$site getHeight]
  foreach layer [$tech getLayers] {
    if {[$layer getType] ne "ROUTING"} { continue }
    if {[$layer getDirection] eq "VERTICAL"} {
      set grid_x [hl_lcm $grid_x [$layer getPitchX]]
    } else {
      set grid_y [hl_lcm $grid_y [$layer getPitchY]]
    }
  }
  puts "HL macro inset grid [expr {$grid_x / double($dbu)}] x [expr {$grid_y / double($dbu)}] um"

  # Macro rectangles, keyed by instance name
  set names {}
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} { continue }
    set name [$inst getName]
    lappend names $name
    set box [$inst getBBox]
    set ref($name) $inst
    set lx($name) [$box xMin]
    set ly($name) [$box yMin]
    set ux($name) [$box xMax]
    set uy($name) [$box yMax]
    set dx($name) 0
    set dy($name) 0
  }
  set fence_lx [expr {[$core xMin] + $inset}]
  set fence_ly [expr {[$core yMin] + $inset}]
  set fence_ux [expr {[$core xMax] - $inset}]
  set fence_uy [expr {[$core yMax] - $inset}]

  # Shift of macro name by steps of the grid
  proc hl_shift {name axis steps} {
    upvar 1 lx lx ly ly ux ux uy uy dx dx dy dy grid_x grid_x grid_y grid_y
    if {$axis eq "x"} {
      set d [expr {$steps * $grid_x}]
      set lx($name) [expr {$lx($name) + $d}]
      set ux($name) [expr {$ux($name) + $d}]
      set dx($name) [expr {$dx($name) + $d}]
    } else {
      set d [expr {$steps * $grid_y}]
      set ly($name) [expr {$ly($name) + $d}]
      set uy($name) [expr {$uy($name) + $d}]
      set dy($name) [expr {$dy($name) + $d}]
    }
  }
  proc hl_ceil_div {a b} { expr {($a + $b - 1) / $b} }

  set settled 0
  for {set pass 0} {$pass < 1000} {incr pass} {
    set moved 0
    # Into the fence
    foreach name $names {
      if {$ux($name) - $lx($name) > $fence_ux - $fence_lx ||
          $uy($name) - $ly($name) > $fence_uy - $fence_ly} {
        error "HL macro inset: $name is larger than the inset core"
      }
      if {$lx($name) < $fence_lx} {
        hl_shift $name x [hl_ceil_div [expr {$fence_lx - $lx($name)}] $grid_x]; set moved 1
      } elseif {$ux($name) > $fence_ux} {
        hl_shift $name x [expr {-[hl_ceil_div [expr {$ux($name) - $fence_ux}] $grid_x]}]; set moved 1
      }
      if {$ly($name) < $fence_ly} {
        hl_shift $name y [hl_ceil_div [expr {$fence_ly - $ly($name)}] $grid_y]; set moved 1
      } elseif {$uy($name) > $fence_uy} {
        hl_shift $name y [expr {-[hl_ceil_div [expr {$uy($name) - $fence_uy}] $grid_y]}]; set moved 1
      }
    }
    # Apart from each other, each half the way
    set count [llength $names]
    for {set i 0} {$i < $count} {incr i} {
      set a [lindex $names $i]
      for {set j [expr {$i + 1}]} {$j < $count} {incr j} {
        set b [lindex $names $j]
        set over_x [expr {min($ux($a) + $space_x - $lx($b), $ux($b) + $space_x - $lx($a))}]
        set over_y [expr {min($uy($a) + $space_y - $ly($b), $uy($b) + $space_y - $ly($a))}]
        if {$over_x <= 0 || $over_y <= 0} { continue }
        set moved 1
        if {$over_x / double($grid_x) <= $over_y / double($grid_y)} {
          set axis x
          set steps [hl_ceil_div $over_x $grid_x]
          set a_first [expr {$lx($a) + $ux($a) <= $lx($b) + $ux($b)}]
        } else {
          set axis y
          set steps [hl_ceil_div $over_y $grid_y]
          set a_first [expr {$ly($a) + $uy($a) <= $ly($b) + $uy($b)}]
        }
        set back [expr {$steps / 2}]
        set ahead [expr {$steps - $back}]
        if {$a_first} {
          hl_shift $a $axis [expr {-$back}]
          hl_shift $b $axis $ahead
        } else {
          hl_shift $b $axis [expr {-$back}]
          hl_shift $a $axis $ahead
        }
      }
    }
    if {!$moved} { set settled 1; break }
  }
  if {!$settled} {
    error "HL macro inset: the macros do not fit the core inset by $::env(HL_MACRO_FENCE) um"
  }

  set shifted 0
  foreach name $names {
    if {$dx($name) == 0 && $dy($name) == 0} { continue }
    set inst $ref($name)
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx($name)}] [expr {$y + $dy($name)}]
    $inst setPlacementStatus $status
    incr shifted
    puts "HL macro inset $name by [expr {$dx($name) / double($dbu)}]\
      [expr {$dy($name) / double($dbu)}] um"
  }
  puts "HL macro inset [llength $names] macros, $shifted shifted, $pass passes"
}
