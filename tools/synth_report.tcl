# Timing reports of the synthesized netlist

lassign $argv netlist top sdc out
set libs [lrange $argv 4 end]

# Read the netlist as written
read_liberty $libs
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc

# Write the reports
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/setup.rpt
report_tns -max >> $out/setup.rpt
report_checks -path_count 20 > $out/timing.rpt

# Write the worst path of each clock
set clocks [open $out/clocks.rpt w]
foreach clock [all_clocks] {
  puts $clocks "clock [get_name $clock]"
}
close $clocks
foreach clock [all_clocks] {
  report_checks -to [get_clocks [get_name $clock]] -format end >> $out/clocks.rpt
}
