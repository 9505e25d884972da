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

# Both shipped builds: full size and the 256-tone layout build.
foreach tones {2048 256} {
  yosys log "ELABORATION BANK_TONES=$tones"
  yosys design -reset
  yosys read_slang -Irtl/include --top hl_mimo -G BANK_TONES=$tones {*}$files
  yosys hierarchy -check -top hl_mimo
  yosys proc
  yosys flatten
  yosys opt_clean

  # LATCHES
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

  # LOOPS, UNDRIVEN AND MULTIPLE DRIVERS
  yosys check -assert -noinit
}
