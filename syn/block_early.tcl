# EARLY DELAYS OF THE BLOCK MODELS
# A block model carries only the late delay of each arc at each corner, so a
# hold check behind a block instance would see the slow launch. Every block
# layout writes the earliest arrival at each of its outputs per corner
# (<block>_<corner>_early.txt, syn/sta.tcl), and the arcs of every instance to
# that output get it as their early delay. An arc from an input gets that
# arrival less the earliest input arrival of the block run. Those arrivals
# are at the output load of the block's own SDC, and some came out a few ps
# above the model's late delay at its lightest load, so each early delay is
# also held to that least table value of its arc. hl_block_early stops the
# run on a missing or unreadable file, so no unit is timed with the late
# delay alone.

# Least cell_rise and cell_fall value of every arc of a model, keyed by
# output, related pin and edge
proc hl_model_least {path} {
  set in [open $path]
  set least [dict create]
  set pin ""
  set related ""
  set edge ""
  while {[gets $in line] >= 0} {
    if {[regexp {^\s*pin\("([^"]+)"\)} $line -> name]} {
      set pin $name
    } elseif {[regexp {^\s*related_pin\s*:\s*"([^"]+)"} $line -> name]} {
      set related $name
    } elseif {[regexp {^\s*cell_(rise|fall)\(} $line -> rf]} {
      set edge $rf
    } elseif {$edge ne "" && [regexp {^\s*values\("([^"]+)"\)} $line -> values]} {
      set value [tcl::mathfunc::min {*}[split [string map {" " ""} $values] ","]]
      set key [list $pin $related $edge]
      if {![dict exists $least $key] || $value < [dict get $least $key]} {
        dict set least $key $value
      }
      set edge ""
    }
  }
  close $in
  if {[dict size $least] == 0} {
    error "HL early: no delay table in $path"
  }
  return $least
}

proc hl_block_early {} {
  if {![info exists ::env(BLOCKS)] || $::env(BLOCKS) eq ""} {
    return 0
  }
  set results [file dirname [file dirname $::env(RESULTS_DIR)]]
  set variant [file tail $::env(RESULTS_DIR)]
  set assigned 0
  foreach block $::env(BLOCKS) {
    set insts [get_cells -quiet -filter "ref_name == $block" *]
    if {[llength $insts] == 0} {
      error "HL early: no instance of $block"
    }
    foreach corner $::env(CORNERS) {
      set dir [file join $results $::env(DESIGN_NICKNAME)_$block $variant]
      set least [hl_model_least [file join $dir ${block}_${corner}.lib]]
      set path [file join $dir ${block}_${corner}_early.txt]
      if {![file readable $path]} {
        error "HL early: missing $path"
      }
      set in [open $path]
      set lines [split [string trim [read $in]] "\n"]
      close $in
      lassign [lindex $lines 0] label input_early
      if {$label ne "input" || ![string is double -strict $input_early]} {
        error "HL early: no input arrival in $path"
      }
      foreach inst $insts {
        set prefix "[get_full_name $inst]/"
        set pins [dict create]
        foreach pin [get_pins -of_objects $inst -filter "direction == output"] {
          dict set pins [string range [get_full_name $pin] [string length $prefix] end] $pin
        }
        foreach line [lrange $lines 1 end] {
          lassign $line port rf arrival
          if {$rf ni {rise fall} || ![string is double -strict $arrival]} {
            error "HL early: unparsed line '$line' in $path"
          }
          if {![dict exists $pins $port]} {
            error "HL early: $block has no output $port"
          }
          set pin [dict get $pins $port]
          foreach edge [get_timing_edges -to $pin] {
            set from [get_property $edge from_pin]
            set related [get_property $from lib_pin_name]
            set delay $arrival
            if {$related ne "clk"} {
              set delay [expr {max(0.0, $arrival - $input_early)}]
            }
            set key [list $port $related $rf]
            if {![dict exists $least $key]} {
              error "HL early: no $rf table from $related to $port in the $corner model of $block"
            }
            set delay [expr {min($delay, [dict get $least $key])}]
            set_assigned_delay -cell -scene $corner -min -$rf -from $from -to $pin $delay
            incr assigned
          }
        }
      }
    }
  }
  if {$assigned == 0} {
    error "HL early: no block arc found"
  }
  puts "HL early delays $assigned"
  return $assigned
}

# Earliest arrival at the inputs and at every output of a block, one file per
# corner, for the units that place it
proc hl_write_early {} {
  foreach corner $::env(CORNERS) {
    set input_early ""
    foreach port [all_inputs -no_clocks] {
      set paths [find_timing_paths -path_delay min -corner $corner -from $port]
      if {[llength $paths]} {
        set input_early [get_property [lindex [get_property [lindex $paths 0] points] 0] arrival]
        break
      }
    }
    if {$input_early eq ""} {
      error "HL early: no input arrival at $corner"
    }
    set path $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_${corner}_early.txt
    set out [open $path.tmp w]
    puts $out "input $input_early"
    set count 0
    foreach port [get_ports -quiet * -filter "direction == output"] {
      foreach rf {rise fall} {
        set paths [find_timing_paths -path_delay min -corner $corner -${rf}_to $port]
        if {[llength $paths]} {
          set point [lindex [get_property [lindex $paths 0] points] end]
          puts $out "[get_full_name $port] $rf [get_property $point arrival]"
          incr count
        }
      }
    }
    close $out
    if {$count == 0} {
      error "HL early: no output arrival at $corner"
    }
    file rename -force $path.tmp $path
    puts "HL early $corner $count $path"
  }
}
