# Further detailed routing passes on a routed design

# Violations at register file pins stop falling within one call of the router,
# but later calls on the finished wires still clear some of them. We call it
# again while the count falls, at most eight times.
proc route_violations {report} {
  if {![file exists $report]} {
    error "no router DRC report $report"
  }
  set handle [open $report]
  set count [regexp -all -line {violation type} [read $handle]]
  close $handle
  return $count
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set previous ""

for {set pass 1} {$pass <= 8} {incr pass} {
  set count [route_violations $drc_report]
  puts "route again: $count violations before pass $pass"
  if {$count == 0 || ($previous ne "" && $count >= $previous)} {
    break
  }
  set previous $count
  detailed_route -output_drc $drc_report -verbose 1
}
puts "route again: [route_violations $drc_report] violations left"
