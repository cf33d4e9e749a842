# Synthesis and timing summary of one build, for gatesyn

set top ""
set rtl_list ""
set sdc ""
set groups ""
set out ""
set threads 1
set path_count 20
set libs {}
set params {}
set defines {}
set stages ""
set dont_use {}

foreach {option value} $argv {
  switch -- $option {
    -top      { set top $value }
    -rtl      { set rtl_list $value }
    -sdc      { set sdc $value }
    -groups   { set groups $value }
    -out      { set out $value }
    -threads  { set threads $value }
    -paths    { set path_count $value }
    -lib      { lappend libs $value }
    -param    { lappend params $value }
    -define   { lappend defines $value }
    -stages   { set stages $value }
    -dont_use { lappend dont_use $value }
    default   { error "unknown option $option" }
  }
}
foreach {name value} [list -top $top -rtl $rtl_list -sdc $sdc -groups $groups -out $out -lib $libs] {
  if {$value eq ""} { error "missing $name" }
}

# File lists, with nested -f and comments
proc read_file_list {list_file} {
  set files {}
  set channel [open $list_file r]
  set lines [split [read $channel] "\n"]
  close $channel
  set nested ""
  foreach line $lines {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {$nested ne ""} {
        set base [expr {$nested eq "-F" ? [file dirname $list_file] : "."}]
        set files [concat $files [read_file_list [file join $base $word]]]
        set nested ""
      } elseif {$word eq "-f" || $word eq "-F"} {
        set nested $word
      } elseif {[string match {[-+]*} $word]} {
        error "$list_file: option $word is not handled"
      } else {
        lappend files $word
      }
    }
  }
  return $files
}

# Design and constraints
set_thread_count $threads

foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

set read_options [list -top $top]
foreach param $params {
  lappend read_options -parameter $param
}
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options [read_file_list $rtl_list]

# No reset tree exists before placement, so the constraints cut the reset
# here. They also add the build's setup margin, which the reports leave out.
set untimed_reset 1
set build_margin 1
read_sdc $sdc

# The stages guide the equivalence proof and leave the netlist as it is
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}
write_netlist $out/$top.v
unset_clock_uncertainty [get_clocks clk]

# Full reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_checks -path_count $path_count > $out/paths.txt
report_checks -path_count $path_count -format end > $out/endpoints.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/failing.txt

# Summary. Every report line that it reads must parse, and every group must
# find its registers and a timed path, or the run fails.
proc read_lines {file_name} {
  set channel [open $file_name r]
  set lines [split [string trimright [read $channel] "\n"] "\n"]
  close $channel
  return $lines
}

proc parse_endpoint {line} {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end slack start]} {
    error "unparsed report line: $line"
  }
  return [list $slack $start $end]
}

proc path_line {slack start end} {
  return [format "%10.1f  %s -> %s" $slack $start $end]
}

set cells_line ""
foreach line [read_lines $out/results.txt] {
  if {[regexp {^(cells|registers|area) (\S+)$} $line -> name value]} {
    set result($name) $value
  }
}
foreach name {cells registers area} {
  if {![info exists result($name)]} { error "report_results gave no $name line" }
}

# With nothing failing the report holds only its "No path is found" line
set failing_lines {}
foreach line [read_lines $out/failing.txt] {
  if {$line eq "" || [string match -nocase "no path*" $line]} { continue }
  parse_endpoint $line
  lappend failing_lines $line
}
set failing [llength $failing_lines]

set summary {}
lappend summary "top $top"
lappend summary "parameters $params"
if {[llength $defines] > 0} { lappend summary "defines $defines" }
lappend summary "cells $result(cells)"
lappend summary "registers $result(registers)"
lappend summary "area_um2 $result(area)"
lappend summary [format "worst_setup_slack_ideal_ps %.1f" [worst_slack -max]]
lappend summary [format "total_negative_slack_ideal_ps %.1f" [total_negative_slack -max]]
lappend summary "failing_endpoints_ideal $failing"
lappend summary ""
lappend summary "Worst endpoints (slack ps, start -> end)"
set listed 0
foreach line [read_lines $out/endpoints.txt] {
  lappend summary [path_line {*}[parse_endpoint $line]]
  incr listed
}
if {$listed == 0} { error "report_checks listed no endpoint" }

# One line for each start register or port, so that a wide word does not
# fill the list
lappend summary ""
lappend summary "Worst failing endpoint of each start (slack ps, start -> end)"
set listed 0
foreach line $failing_lines {
  if {$listed >= $path_count} { continue }
  lassign [parse_endpoint $line] slack start end
  regsub {(\[[0-9]+\])?(\$[^/]*)?(/[A-Za-z0-9_]+)?$} $start {} start_name
  if {[info exists seen($start_name)]} { continue }
  set seen($start_name) 1
  lappend summary [path_line $slack $start $end]
  incr listed
}

source $groups
lappend summary ""
lappend summary "Register groups (slack ps, start -> end)"
set group_file $out/group.txt
file delete $out/group_paths.txt
foreach group $report_paths {
  lassign $group name starts ends
  set options {}
  foreach {option patterns} [list -from $starts -to $ends] {
    if {[llength $patterns] == 0} { continue }
    set cells [get_cells -quiet $patterns]
    if {[llength $cells] == 0} { error "group '$name' finds no cell for $patterns" }
    lappend options $option $cells
  }
  report_checks {*}$options -path_count 1 -format end > $group_file
  report_checks {*}$options -path_count 1 >> $out/group_paths.txt
  set lines [read_lines $group_file]
  if {[llength $lines] != 1} { error "group '$name' has no timed path" }
  lassign [parse_endpoint [lindex $lines 0]] slack start end
  lappend summary "$name"
  lappend summary [path_line $slack $start $end]
}
file delete $group_file

set channel [open $out/summary.txt w]
puts $channel [join $summary "\n"]
close $channel
