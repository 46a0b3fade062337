# Sign-off figures of one finished layout
#
# Runs in the flow's environment (RESULTS_DIR, REPORTS_DIR, CORNERS) after
# the final stage, times the extracted wires at every corner and writes one
# line per figure to signoff.txt in the reports folder.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# Cells and area
# Fill, tap and decap cells carry no logic, so they are not counted.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type]} {
    continue
  }
  if {[string match "FILLER*" [$master getName]] || [string match "DECAP*" [$master getName]] ||
      [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}

# Nets without wires
# A signal net with two or more pins must carry routed wire.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Router violations left in the detailed route report
set violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  foreach line [split [read $handle] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr violations
    }
  }
  close $handle
} else {
  set violations unknown
}

# Constraint checks
# A register pin without a clock or an endpoint without a constraint would
# show no slack at all, so the layout passes only when there is none.
set constrained [check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock \
  -loops -generated_clocks]

# Slack at each corner, in ps
set summary [open $::env(REPORTS_DIR)/signoff.txt w]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "area_um2 [format %.1f $area]"
puts $summary "unrouted_nets $unrouted"
puts $summary "drc_violations $violations"
puts $summary "constraints [expr {$constrained ? "pass" : "fail"}]"
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set wns [worst_slack -corner $corner -$kind]
    set tns [total_negative_slack -corner $corner -$kind]
    puts $summary "${check}_wns_$corner [format %.1f $wns]"
    puts $summary "${check}_tns_$corner [format %.1f $tns]"
  }
}
close $summary

foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -format full_clock_expanded > \
    $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded > \
    $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}
