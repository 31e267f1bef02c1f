# Corner timing and wiring after the final extraction

# Write the worst slack of each corner and check
set corner_file [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $corner_file [format "%s %s %.2f" $corner $check [worst_slack -$delay -corner $corner]]
  }
}
close $corner_file

# Keep the worst paths of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -scenes $corner -group_path_count 5 \
    -format full_clock_expanded > $::env(REPORTS_DIR)/6_paths_$corner.rpt
}

# Count the signal nets with pins to join but no wire, and measure the die
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set die [[ord::get_db_block] getDieArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set wiring_file [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $wiring_file "signal nets $signal_nets"
puts $wiring_file "unrouted nets $unrouted_nets"
puts $wiring_file [format "die %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
close $wiring_file
