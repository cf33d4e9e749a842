# Setup and hold slack and electrical violations of each corner after route,
# for the layout summary

set corner_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set channel [open $corner_file w]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $channel [format "corner %s %s wns %.2f tns %.2f" $corner $check \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

# Electrical violations. The counting commands take no corner, so each
# corner's violators are counted from its report, and the count over all
# corners is written beside them as a check on that reading.
set violator_file [file join $::env(REPORTS_DIR) 6_violators.rpt]
foreach corner $::env(CORNERS) {
  report_check_types -max_slew -max_capacitance -max_fanout -violators -corner $corner \
    > $violator_file
  set counts [dict create max_slew 0 max_capacitance 0 max_fanout 0]
  set section ""
  set violator_channel [open $violator_file r]
  while {[gets $violator_channel line] >= 0} {
    if {[regexp {^max (slew|capacitance|fanout)$} $line -> kind]} {
      set section max_$kind
    } elseif {[string match "*(VIOLATED)" $line]} {
      if {$section eq ""} {
        close $violator_channel
        error "violator outside a section in $violator_file: $line"
      }
      dict incr counts $section
    }
  }
  close $violator_channel
  puts $channel [format "corner %s max_slew %d max_capacitance %d max_fanout %d" $corner \
    [dict get $counts max_slew] [dict get $counts max_capacitance] [dict get $counts max_fanout]]
}
file delete $violator_file
puts $channel [format "design max_slew %d max_capacitance %d max_fanout %d" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
  [sta::max_fanout_violation_count]]
close $channel

source [file join [file dirname [info script]] layout_checks.tcl]
