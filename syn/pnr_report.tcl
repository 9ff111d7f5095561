# Sign-off figures of the final layout

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]

# Count the signal nets that have wires
set block [ord::get_db_block]
set connected 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  incr connected
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $report "section routed_nets"
puts $report "nets_with_pins $connected"
puts $report "nets_routed $routed"
puts $report "wiring_faults [check_wiring]"
close $report

# Add the worst slack of each clock at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set report [open $report_file a]
    puts $report "section $check $corner"
    close $report
    report_checks -path_delay $delay -scenes $corner -format slack_only -digits 1 >> $report_file
  }
}
set report [open $report_file a]
puts $report "section end"
close $report
