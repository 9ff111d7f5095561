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
# Check that every path between the clocks is bounded as a crossing
foreach corner $::env(CORNERS) {
  set report [open $report_file a]
  puts $report "section crossings $corner"
  foreach {launch capture} {clk line_clk line_clk clk} {
    set paths 0
    set endpoints {}
    set unbounded {}
    set worst_slack ""
    set worst_arrival ""
    foreach path_end [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] \
                        -scenes $corner -group_path_count 1000000 -endpoint_path_count 4 \
                        -unique_paths_to_endpoint] {
      incr paths
      set pin [get_full_name [$path_end pin]]
      if { [lsearch -exact $endpoints $pin] < 0 } {
        lappend endpoints $pin
      }
      if { ![$path_end is_path_delay] } {
        lappend unbounded $pin
      }
      set slack [$path_end slack]
      if { $worst_slack eq "" || $slack < $worst_slack } {
        set worst_slack $slack
        set worst_arrival [$path_end data_arrival_time]
      }
    }
    set bound [format %.1f [get_property [get_clocks $capture] period]]
    if { $worst_slack eq "" } {
      puts $report "$launch $capture paths 0 endpoints 0 unbounded 0 bound $bound"
    } else {
      puts $report [format "%s %s paths %d endpoints %d unbounded %d bound %s worst_slack %s worst_arrival %s" \
        $launch $capture $paths [llength $endpoints] [llength $unbounded] $bound \
        [sta::format_time $worst_slack 1] [sta::format_time $worst_arrival 1]]
    }
    foreach pin [lsort -unique $unbounded] {
      puts $report "unbounded $pin"
    }
  }
  close $report
}

# List the endpoints that no constraint reaches
set report [open $report_file a]
puts $report "section unconstrained"
close $report
check_setup -unconstrained_endpoints -verbose >> $report_file
set report [open $report_file a]
puts $report "checked"
puts $report "section end"
close $report
