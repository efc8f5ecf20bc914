# Timing of the synthesized netlist

# Hide the Liberty warnings of the PDK cells, as the flow does
suppress_msg 1212

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

set top $::env(STA_TOP)
set report [open $::env(STA_REPORT) w]

proc ps {value} {
  return [format %.1f $value]
}

# Name the unit of a pin by its instance under the top
# Leaf cells directly in the top and the ports belong to the top itself.
proc unit_of {name} {
  global top units
  set first [lindex [split $name /] 0]
  if {[dict exists $units $first]} {
    return [dict get $units $first]
  }
  return $top
}

# Find the units kept as modules of their own
set units [dict create]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    set module [lindex [split [get_property $cell ref_name] \$] 0]
    dict set units [get_full_name $cell] $module
  }
}

# Count cells and area per unit, RAM black boxes apart
set modules [concat [lsort [dict values $units]] $top]
foreach module $modules {
  set cells($module) 0
  set area($module) 0.0
  set rams($module) 0
  set endpoints($module) {}
}
set ram_clocks {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set module [unit_of [get_full_name $cell]]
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
        lappend ram_clocks $pin
      } else {
        lappend endpoints($module) $pin
      }
    }
    continue
  }
  incr cells($module)
  set area($module) [expr {$area($module) + $area_of($ref)}]
}

# Group the endpoints by unit, and collect the start points inside the design
foreach pin [all_registers -data_pins] {
  lappend endpoints([unit_of [get_full_name $pin]]) $pin
}
set endpoints(outputs) [all_outputs]
set internal_starts [concat [all_registers -clock_pins] $ram_clocks]

# Report the whole design
# Each search frees the paths of the one before, so read them at once.
set setup_paths [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1]
if {[llength $setup_paths] == 0} {
  error "no constrained setup path in $top"
}
set worst_setup [get_property [lindex $setup_paths 0] slack]
set hold_paths [find_timing_paths -path_delay min -group_path_count 1 -endpoint_path_count 1]
if {[llength $hold_paths] == 0} {
  error "no constrained hold path in $top"
}
set worst_hold [get_property [lindex $hold_paths 0] slack]
set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 10000000 -endpoint_path_count 1]]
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

# Report each unit by the paths that end in it
puts $report "== Units"
puts $report [format "%-18s %9s %10s %5s %9s %8s %9s %9s  %s" \
  unit cells "area um2" rams endpoints failing slack internal "worst endpoint"]
set cells(outputs) 0
set area(outputs) 0.0
set rams(outputs) 0
foreach module [concat $modules outputs] {
  set slack -
  set internal -
  set endpoint -
  set unit_failing 0
  if {[llength $endpoints($module)] > 0} {
    set path [find_timing_paths -path_delay max -from $internal_starts -to $endpoints($module) \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $path] > 0} {
      set internal [ps [get_property [lindex $path 0] slack]]
    }
    set path [find_timing_paths -path_delay max -to $endpoints($module) -group_path_count 1 \
      -endpoint_path_count 1]
    if {[llength $path] > 0} {
      set slack [ps [get_property [lindex $path 0] slack]]
      set endpoint [get_full_name [get_property [lindex $path 0] endpoint]]
    }
    set unit_failing [llength [find_timing_paths -path_delay max -to $endpoints($module) -slack_max 0 \
      -group_path_count 10000000 -endpoint_path_count 1]]
  }
  puts $report [format "%-18s %9d %10.1f %5d %9d %8d %9s %9s  %s" $module $cells($module) \
    $area($module) $rams($module) [llength $endpoints($module)] $unit_failing $slack $internal \
    $endpoint]
}
puts $report ""

# Report the ten worst paths with the units they cross
puts $report "== Worst setup paths"
set rank 0
foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack] {
  set crossed {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[lindex $crossed end] ne $unit} {
      lappend crossed $unit
    }
  }
  incr rank
  puts $report [format "%2d  slack %s ps  units %s" $rank [ps [get_property $path slack]] \
    [join $crossed " > "]]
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
