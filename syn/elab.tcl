yosys -import

set files {}
set handle [open rtl/hl_mimo_sim.f r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "-f *" $line]} {
    set inner [open [lindex $line 1] r]
    foreach entry [split [read $inner] "\n"] {
      set entry [string trim $entry]
      if {$entry ne "" && ![string match "+*" $entry]} {
        lappend files $entry
      }
    }
    close $inner
    continue
  }
  lappend files $line
}
close $handle

# Every shipped build: full size, 256-tone banks and the reduced layout build.
set builds {
  {BANK_TONES 2048}
  {BANK_TONES 256}
  {MAX_STREAMS 2 MAX_RX 2 K_MAX 4 BANK_TONES 256}
}
foreach build $builds {
  set params {}
  foreach {name value} $build {
    lappend params -G $name=$value
  }
  yosys log "ELABORATION $build"
  yosys design -reset
  yosys read_slang -Irtl/include --top hl_mimo {*}$params {*}$files
  yosys hierarchy -check -top hl_mimo
  yosys proc
  yosys flatten
  yosys opt_clean

  # LATCHES
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

  # LOOPS, UNDRIVEN AND MULTIPLE DRIVERS
  yosys check -assert -noinit

  # DIVIDERS
  # A cell of these types is allowed only where both operands are constants. opt_clean
  # carries constant drivers into the cell ports, so an operand that is still a wire is not
  # constant. read_slang flattens the design, so the source file names the module.
  set dividers {}
  foreach type {$div $mod $divfloor $modfloor $pow} {
    yosys tee -q -o build/elab/dividers.txt printattrs t:$type %ci:+\[A,B\] w:* %i %co:+\[A,B\] t:$type %i
    set handle [open build/elab/dividers.txt r]
    foreach line [split [read $handle] "\n"] {
      if {[regexp {^(\S+)$} $line -> cell]} {
        lappend dividers "$type cell $cell"
      } elseif {[regexp {src="([^":|]+):([0-9]+)} $line -> file row]} {
        lset dividers end "[lindex $dividers end] in module [file rootname [file tail $file]] ($file:$row)"
      }
    }
    close $handle
  }
  if {[llength $dividers]} {
    error "divider in $build: [join $dividers {, }]"
  }
  # The list above is read from a report; the selection itself decides.
  foreach type {$div $mod $divfloor $modfloor $pow} {
    yosys select -assert-none t:$type %ci:+\[A,B\] w:* %i %co:+\[A,B\] t:$type %i
  }
}
