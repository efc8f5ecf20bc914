# Timing of the synthesized netlist

# Hide the Liberty warnings of the PDK cells, as the flow does
suppress_msg 1212

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Put the paths from input ports in a group of their own, so that one search
# gives the worst path from a register and from an input to each endpoint
group_path -name inputs -from [all_inputs -no_clocks]

set top $::env(STA_TOP)
set report [open $::env(STA_REPORT) w]

proc ps {value} {
  return [format %.1f $value]
}

# Units are the instances under the top, and under the containers below
set containers {sqm_departure sqm_departure_heads}

proc family {ref} {
  return [lindex [split $ref \$] 0]
}

# Give every hierarchical instance the unit that it belongs to
# A submodule of a unit, such as a calendar plane, belongs to that unit.
set unit_of_instance [dict create]
set instances {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    lappend instances [list [get_full_name $cell] [family [get_property $cell ref_name]]]
  }
}
foreach instance [lsort -command {apply {{a b} {
  expr {[llength [split [lindex $a 0] /]] - [llength [split [lindex $b 0] /]]}
}}} $instances] {
  lassign $instance path module
  set parent [join [lrange [split $path /] 0 end-1] /]
  if {$parent eq ""} {
    dict set unit_of_instance $path $module
  } elseif {[lsearch -exact $containers [dict get $unit_of_instance $parent]] >= 0} {
    dict set unit_of_instance $path $module
  } else {
    dict set unit_of_instance $path [dict get $unit_of_instance $parent]
  }
}

# Name the unit of a leaf cell or of a leaf pin
proc unit_of_cell {name} {
  global top unit_of_instance
  set parent [join [lrange [split $name /] 0 end-1] /]
  if {$parent ne "" && [dict exists $unit_of_instance $parent]} {
    return [dict get $unit_of_instance $parent]
  }
  return $top
}

proc unit_of {pin} {
  return [unit_of_cell [join [lrange [split $pin /] 0 end-1] /]]
}

# Count cells and area per unit, RAM black boxes apart
set modules [concat [lsort -unique [dict values $unit_of_instance]] $top]
foreach module $modules {
  set cells($module) 0
  set area($module) 0.0
  set rams($module) 0
  set endpoints($module) {}
  set starts($module) {}
}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set module [unit_of_cell [get_full_name $cell]]
  set ref [get_property $cell ref_name]
  if {![info exists area_of($ref)]} {
    set lib_cell [get_lib_cells -quiet -of_objects $cell]
    if {$lib_cell eq ""} {
      error "[get_full_name $cell] is a $ref, which no Liberty file describes"
    }
    set area_of($ref) [get_property $lib_cell area]
  }
  if {[string match sqm_ram_* $ref]} {
    incr rams($module)
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {[string match */i_clk [get_full_name $pin]]} {
        lappend starts($module) $pin
      } else {
        lappend endpoints($module) $pin
      }
    }
    continue
  }
  incr cells($module)
  set area($module) [expr {$area($module) + $area_of($ref)}]
}

# Group the endpoints and start points by unit
foreach pin [all_registers -data_pins] {
  lappend endpoints([unit_of [get_full_name $pin]]) $pin
}
foreach pin [all_registers -clock_pins] {
  lappend starts([unit_of [get_full_name $pin]]) $pin
}
set endpoints(outputs) [all_outputs]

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

# Give the worst slack of the paths that the options select, over both groups
proc worst_slack {args} {
  set path [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
    -sort_by_slack {*}$args]
  if {[llength $path] == 0} {
    return -
  }
  return [ps [get_property [lindex $path 0] slack]]
}

# Give the worst slack of the paths that start at a register or RAM
proc worst_internal_slack {endpoints} {
  foreach path [find_timing_paths -path_delay max -to $endpoints -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack] {
    if {[string first / [get_full_name [get_property $path startpoint]]] >= 0} {
      return [ps [get_property $path slack]]
    }
  }
  return -
}

# Count the endpoints with negative setup slack in either group
proc count_failing {args} {
  set names [dict create]
  foreach path [find_timing_paths -path_delay max -slack_max 0 -group_path_count 10000000 \
    -endpoint_path_count 1 {*}$args] {
    dict set names [get_full_name [get_property $path endpoint]] 1
  }
  return [dict size $names]
}

# Report the whole design
# Each search frees the paths of the one before, so read them at once.
set setup_paths [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -sort_by_slack]
if {[llength $setup_paths] == 0} {
  error "no constrained setup path in $top"
}
set worst_setup [get_property [lindex $setup_paths 0] slack]
set hold_paths [find_timing_paths -path_delay min -group_path_count 1 -endpoint_path_count 1 \
  -sort_by_slack]
if {[llength $hold_paths] == 0} {
  error "no constrained hold path in $top"
}
set worst_hold [get_property [lindex $hold_paths 0] slack]
set failing [count_failing]
set total_cells 0
set total_area 0.0
set total_rams 0
set total_endpoints 0
foreach module $modules {
  incr total_cells $cells($module)
  set total_area [expr {$total_area + $area($module)}]
  incr total_rams $rams($module)
  incr total_endpoints [llength $endpoints($module)]
}
incr total_endpoints [llength $endpoints(outputs)]
set period [get_property [get_clocks *] period]

puts $report "== Summary"
puts $report [format "%-28s %s" "top" $top]
puts $report [format "%-28s %s ps" "clock period" [ps $period]]
puts $report [format "%-28s %s ps" "worst setup slack" [ps $worst_setup]]
puts $report [format "%-28s %d of %d" "failing setup endpoints" $failing $total_endpoints]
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
set cells(outputs) 0
set area(outputs) 0.0
set rams(outputs) 0
set starts(outputs) {}
foreach module [concat $modules outputs] {
  set into -
  set internal -
  set outputs -
  set unit_failing 0
  if {[llength $endpoints($module)] > 0} {
    set into [worst_slack -to $endpoints($module)]
    set internal [worst_internal_slack $endpoints($module)]
    set unit_failing [count_failing -to $endpoints($module)]
  }
  if {[llength $starts($module)] > 0} {
    set outputs [worst_slack -from $starts($module) -to [all_outputs]]
  }
  puts $report [format "%-22s %9d %10.1f %5d %9d %8d %10s %10s %10s" $module $cells($module) \
    $area($module) $rams($module) [llength $endpoints($module)] $unit_failing $into $internal \
    $outputs]
}
puts $report ""

# Report the three worst endpoints of each unit
puts $report "== Worst paths per unit"
foreach module [concat $modules outputs] {
  if {[llength $endpoints($module)] == 0} {
    continue
  }
  puts $report $module
  foreach path [lrange [find_timing_paths -path_delay max -to $endpoints($module) \
    -group_path_count 3 -endpoint_path_count 1 -sort_by_slack] 0 2] {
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
