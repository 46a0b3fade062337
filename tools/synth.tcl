# Synthesis of one top at the slow corner
#
# Settings come from the environment (tools.mk sets them): SYNTH_TOP,
# SYNTH_SOURCES (files, -F lists, -y folders, +incdir+ folders and -G
# NAME=VALUE parameters of the top),
# SYNTH_LIBS (cells first, macros last), SYNTH_SDC, SYNTH_DONT_USE,
# SYNTH_THREADS and SYNTH_OUT, and optionally SYNTH_STAGES.

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# File list reader
# Paths in a -F list count from the list's own folder, as in the simulator.
proc expand_words {words base} {
  set files {}
  set library_dirs {}
  set include_dirs {}
  set parameters {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F" || $word eq "-f"} {
      incr index
      set list_file [file join $base [lindex $words $index]]
      set handle [open $list_file]
      set text [regsub -all -line {//.*$|#.*$} [read $handle] ""]
      close $handle
      set list_base [expr {$word eq "-F" ? [file dirname $list_file] : $base}]
      lassign [expand_words $text $list_base] more_files more_libraries more_includes more_parameters
      lappend files {*}$more_files
      lappend library_dirs {*}$more_libraries
      lappend include_dirs {*}$more_includes
      lappend parameters {*}$more_parameters
    } elseif {$word eq "-G"} {
      incr index
      lappend parameters [lindex $words $index]
    } elseif {$word eq "-y"} {
      incr index
      lappend library_dirs [file join $base [lindex $words $index]]
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend include_dirs [file join $base $dir] }
      }
    } elseif {[string match "+libext+*" $word]} {
    } else {
      lappend files [file join $base $word]
    }
  }
  return [list $files $library_dirs $include_dirs $parameters]
}

lassign [expand_words $::env(SYNTH_SOURCES) .] files library_dirs include_dirs parameters

# Libraries
# The first Liberty file sets the time unit, so the cells (ps) come before
# the macros (ns).
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

# Registers keep their polarity so that equivalence checks can pair them.
# Modules marked keep_hierarchy (the TMR copies) stay apart by attribute.
set_design_rules -same_polarity

# Design
set options [list -top $top]
foreach dir $include_dirs { lappend options -include $dir }
foreach dir $library_dirs { lappend options -library_dir $dir }
foreach parameter $parameters { lappend options -parameter $parameter }
read_rtl {*}$options {*}$files
link_design $top
read_sdc $::env(SYNTH_SDC)

# SYNTH_STAGES, when set, names a folder for the inner stages that guide
# the equivalence checker.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# Results
write_netlist $out/$top.v
report_cell_usage > $out/cells.txt
report_cell_usage -flat > $out/cells_flat.txt
report_design_area > $out/area.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 1000 -slack_max 0 -format end > $out/endpoints.txt

proc file_text {name} {
  set handle [open $name]
  set text [read $handle]
  close $handle
  return $text
}
regexp {([0-9.]+)} [file_text $out/area.txt] -> area
regexp -line {^\s*([0-9]+)\s+[0-9.]+\s+cells$} [file_text $out/cells_flat.txt] -> cells

set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "worst setup slack (ps) [format %.1f [worst_slack -max]]"
puts $summary "total negative slack (ps) [format %.1f [total_negative_slack -max]]"
puts $summary "area (um2) $area"
puts $summary "cells $cells"
close $summary

# Worst path into each clock domain
close [open $out/clocks.txt w]
foreach clock [get_clocks *] {
  set handle [open $out/clocks.txt a]
  puts $handle "clock [get_property $clock name]"
  close $handle
  report_checks -to $clock -path_count 1 -format end >> $out/clocks.txt
}
