# Routing, port delays, endpoints, clocks and units of the final layout, for
# the layout summary

set check_file [file join $::env(REPORTS_DIR) 6_checks.rpt]
set channel [open $check_file w]
set block [ord::get_db_block]

# Routed nets
set net_count 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr net_count
  set wire [$net getWire]
  if {$wire eq "NULL" || [$wire count] == 0} {
    lappend unrouted [$net getName]
  }
}
puts $channel "nets examined $net_count unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $channel "unrouted net $name"
}

# Port delays. check_setup -no_input_delay passes a port that has only a max
# or only a min delay, so we write the constraints that the timing holds and
# read back which of rise, fall, min and max each port delay covers.
set sdc_copy [file join $::env(REPORTS_DIR) 6_checks.sdc]
write_sdc $sdc_copy
set covered [dict create]
set sdc_channel [open $sdc_copy r]
while {[gets $sdc_channel line] >= 0} {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay -?[0-9.]+ (.*)\[get_ports \{([^{}]+)\}\]$} $line \
          -> direction options port]} {
    close $sdc_channel
    error "unparsed port delay in $sdc_copy: $line"
  }
  set words [split $options]
  set edges [lsearch -all -inline -regexp $words {^-(rise|fall)$}]
  set sides [lsearch -all -inline -regexp $words {^-(min|max)$}]
  if {$edges eq ""} {
    set edges {-rise -fall}
  }
  if {$sides eq ""} {
    set sides {-min -max}
  }
  foreach edge $edges {
    foreach side $sides {
      dict set covered "$direction $port" "$edge $side" 1
    }
  }
}
close $sdc_channel
file delete $sdc_copy

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts $channel "ports inputs [llength $inputs] outputs [llength $outputs]"
foreach {direction ports} [list input $inputs output $outputs] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach side {min max} {
      foreach edge {rise fall} {
        if {![dict exists $covered "$direction $name" "-$edge -$side"]} {
          puts $channel "port $name lacks $direction $side"
          break
        }
      }
    }
  }
}

# Unconstrained endpoints, late and early. check_setup counts an endpoint as
# constrained once any clocked path reaches it, so we ask for the unconstrained
# paths themselves. Their slack is infinite, which -slack_min 1e29 keeps
# apart from every timed path.
set endpoint_count [sta::endpoint_count]
set unconstrained {}
if {$endpoint_count > 0} {
  foreach end [find_timing_paths -unconstrained -path_delay min_max \
                 -group_path_count $endpoint_count -endpoint_path_count 1 -slack_min 1e29] {
    if {[$end is_unconstrained]} {
      lappend unconstrained [get_full_name [$end pin]]
    }
  }
}
set unconstrained [lsort -unique $unconstrained]
puts $channel "endpoints examined $endpoint_count unconstrained [llength $unconstrained]"
foreach name $unconstrained {
  puts $channel "unconstrained endpoint $name"
}

# Clocks
foreach clock [all_clocks] {
  puts $channel [format "clock %s period %.4f" [get_property $clock name] \
                   [get_property $clock period]]
}

# Cells by unit. The netlist is flat, and only registers and macros keep the
# hierarchy in their names, with escaped brackets (g_tree\[0\].u_bkt.best_r).
# Combinational cells and the router's buffers have generated names and count
# as other.
set cells [dict create other 0]
set macros [dict create other 0]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}
      || [string match ENDCAP* [$master getType]]} {
    continue
  }
  set unit other
  set parts [split [string map {\\ ""} [$inst getName]] ./]
  for {set index 0} {$index < [llength $parts]} {incr index} {
    if {[string match u_* [lindex $parts $index]]} {
      set unit [join [lrange $parts 0 $index] .]
      break
    }
  }
  if {![dict exists $cells $unit]} {
    dict set cells $unit 0
    dict set macros $unit 0
  }
  dict incr [expr {[$master isBlock] ? "macros" : "cells"}] $unit
}
foreach unit [lsort [dict keys $cells]] {
  set line "cells [dict get $cells $unit] macros [dict get $macros $unit]"
  if {$unit eq "other"} {
    puts $channel "other $line"
  } else {
    puts $channel "unit $unit $line"
  }
}

close $channel
