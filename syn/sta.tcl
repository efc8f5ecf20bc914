# Timing of the synthesized netlist

# Hide the Liberty warnings of the PDK cells, as the flow does
suppress_msg 1212

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Put the paths from input ports in a group of their own, so that every
# endpoint has one slack from registers and one from inputs
group_path -name inputs -from [all_inputs -no_clocks]

set top $::env(STA_TOP)
set clock [get_name [lindex [get_clocks *] 0]]
set report [open $::env(STA_REPORT) w]

proc ps {value} {
  if {$value >= 1e29} {
    return -
  }
  return [format %.1f $value]
}

proc family {ref} {
  return [lindex [split $ref \$] 0]
}

# Read the cells, area and RAMs of each unit
set units {}
set file [open $::env(STA_UNITS)]
while {[gets $file line] >= 0} {
  lassign $line unit unit_cells unit_area unit_rams
  lappend units $unit
  set cells($unit) $unit_cells
  set area($unit) $unit_area
  set rams($unit) $unit_rams
}
close $file
lappend units outputs
set cells(outputs) 0
set area(outputs) 0.0
set rams(outputs) 0

# Name the unit of each instance under the top and under the containers
# Only these few levels are read, because a walk over every leaf cell of the
# full-size netlist takes hours and gigabytes.
set containers {sqm_departure sqm_departure_heads}
set unit_of_path [dict create]
proc map_units {pattern} {
  global containers unit_of_path
  foreach cell [get_cells -quiet $pattern] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    set path [get_full_name $cell]
    set module [family [get_property $cell ref_name]]
    dict set unit_of_path $path $module
    if {[lsearch -exact $containers $module] >= 0} {
      map_units $path/*
    }
  }
}
map_units *

# Name the unit of a pin, an input port or an output port
proc unit_of {name} {
  global containers top unit_of_path
  set parts [split $name /]
  if {[llength $parts] == 1} {
    return $top
  }
  set unit $top
  set path ""
  foreach part [lrange $parts 0 end-2] {
    set path [expr {$path eq "" ? $part : "$path/$part"}]
    if {![dict exists $unit_of_path $path]} {
      break
    }
    set unit [dict get $unit_of_path $path]
    if {[lsearch -exact $containers $unit] < 0} {
      break
    }
  }
  return $unit
}

# Read the slack of every endpoint from registers and from inputs
foreach unit $units {
  set endpoints($unit) 0
  set failing($unit) 0
  set into($unit) 1e30
  set internal($unit) 1e30
  set outputs($unit) 1e30
  set worst($unit) {}
}
set output_names [dict create]
foreach port [all_outputs] {
  dict set output_names [get_full_name $port] 1
}
set total_endpoints 0
set total_failing 0
foreach pin [sta::endpoints] {
  set name [get_full_name $pin]
  if {[dict exists $output_names $name]} {
    set unit outputs
  } else {
    set unit [unit_of $name]
  }
  set from_registers [sta::endpoint_slack $pin $clock max]
  set from_inputs [sta::endpoint_slack $pin inputs max]
  set slack [expr {min($from_registers, $from_inputs)}]

  # Skip the outputs of unloaded gates, which are endpoints without a path
  if {$slack >= 1e29} {
    continue
  }

  incr endpoints($unit)
  incr total_endpoints
  if {$slack < 0} {
    incr failing($unit)
    incr total_failing
  }
  set into($unit) [expr {min($into($unit), $slack)}]
  set internal($unit) [expr {min($internal($unit), $from_registers)}]
  lappend worst($unit) [list $slack $pin]
}

# Give each unit the worst path from its registers to an output port
# The worst path to each output port is taken, so a unit whose paths are
# never the worst at any port shows no figure.
foreach path [find_timing_paths -path_delay max -to [all_outputs] \
  -group_path_count [llength [all_outputs]] -endpoint_path_count 1 -sort_by_slack] {
  set start [get_full_name [get_property $path startpoint]]
  set unit [unit_of $start]
  if {[dict exists $output_names $start] || [llength [split $start /]] == 1} {
    set unit outputs
  }
  set outputs($unit) [expr {min($outputs($unit), [get_property $path slack])}]
}

# Name the units that a path crosses, in order
proc crossed_units {path} {
  set crossed {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[lindex $crossed end] ne $unit} {
      lappend crossed $unit
    }
  }
  return [join $crossed " > "]
}

# Give the worst path into one endpoint, over both groups
proc worst_path_to {pin} {
  set paths [find_timing_paths -path_delay max -to $pin -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack]
  return [lindex $paths 0]
}

# Report the whole design
set worst_setup [worst_slack -max]
set worst_hold [worst_slack -min]
set total_cells 0
set total_area 0.0
set total_rams 0
foreach unit $units {
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
  incr total_rams $rams($unit)
}
set period [get_property [get_clocks $clock] period]

puts $report "== Summary"
puts $report [format "%-28s %s" "top" $top]
puts $report [format "%-28s %s ps" "clock period" [ps $period]]
puts $report [format "%-28s %s ps" "worst setup slack" [ps $worst_setup]]
puts $report [format "%-28s %d of %d" "failing setup endpoints" $total_failing $total_endpoints]
puts $report [format "%-28s %s ps" "worst hold slack" [ps $worst_hold]]
puts $report [format "%-28s %d" "cells" $total_cells]
puts $report [format "%-28s %.1f um2" "cell area" $total_area]
puts $report [format "%-28s %d" "RAM black boxes" $total_rams]
puts $report ""

# Report each unit by the paths that end in it, and by those that leave it
# for the outputs
puts $report "== Units"
puts $report [format "%-22s %9s %10s %5s %9s %8s %10s %10s %10s" \
  unit cells "area um2" rams endpoints failing "into regs" "reg to reg" "to outputs"]
foreach unit $units {
  puts $report [format "%-22s %9d %10.1f %5d %9d %8d %10s %10s %10s" $unit $cells($unit) \
    $area($unit) $rams($unit) $endpoints($unit) $failing($unit) [ps $into($unit)] \
    [ps $internal($unit)] [ps $outputs($unit)]]
}
puts $report ""

# Report the three worst endpoints of each unit
puts $report "== Worst paths per unit"
foreach unit $units {
  if {[llength $worst($unit)] == 0} {
    continue
  }
  puts $report $unit
  foreach entry [lrange [lsort -real -index 0 $worst($unit)] 0 2] {
    set path [worst_path_to [lindex $entry 1]]
    puts $report [format "  slack %s ps  units %s" [ps [get_property $path slack]] \
      [crossed_units $path]]
    puts $report "    from [get_full_name [get_property $path startpoint]]"
    puts $report "    to   [get_full_name [get_property $path endpoint]]"
  }
}
puts $report ""

# Report the ten worst paths with the units they cross
puts $report "== Worst setup paths"
set rank 0
foreach path [lrange [find_timing_paths -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack] 0 9] {
  incr rank
  puts $report [format "%2d  slack %s ps  units %s" $rank [ps [get_property $path slack]] \
    [crossed_units $path]]
  puts $report "    from [get_full_name [get_property $path startpoint]]"
  puts $report "    to   [get_full_name [get_property $path endpoint]]"
}
puts $report ""

# Record unclocked registers, unconstrained endpoints and loops
puts $report "== Constraint checks"
sta::with_output_to_variable problems {
  check_setup -verbose
}
if {[string trim $problems] eq ""} {
  puts $report "none"
} else {
  puts $report [string trim $problems]
}
puts $report ""

# Give the worst path in full
puts $report "== Worst path in full"
sta::with_output_to_variable path_text {
  report_checks -path_delay max -fields {fanout cap slew} -digits 1
}
puts $report [string trim $path_text]
close $report
