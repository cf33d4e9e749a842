# Setup and hold slack of each corner after route, for the layout summary

set corner_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set channel [open $corner_file w]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $channel [format "corner %s %s wns %.2f tns %.2f" $corner $check \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}
close $channel
