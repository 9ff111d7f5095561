# Routed netlist and net counts after detailed routing

# Write the netlist here too, since the flow stops before its final step if
# nets are left open
write_verilog $::env(RESULTS_DIR)/5_route.v -remove_cells [find_physical_only_masters]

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
set report [open $::env(REPORTS_DIR)/5_route_nets.rpt w]
puts $report "nets_with_pins $connected"
puts $report "nets_routed $routed"
close $report
