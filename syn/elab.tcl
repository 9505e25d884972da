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
}
