# RAM black boxes and module hierarchy

set top $::env(DESIGN_NAME)

# Small helpers that are flattened into the module that uses them
set flattened {sqm_first_set sqm_fifo sqm_multiplier sqm_queue_mem_table}

proc family {module} {
  return [lindex [split $module \$] 0]
}

proc depth {module} {
  return [llength [split [lindex [split $module \$] end] .]]
}

# Number the internal names of each module from zero, so that two instances
# elaborated from one parameter set dump to the same text
yosys rename -enumerate

# Merge the modules that the slang frontend elaborated once per instance
# The frontend gives every instance a module of its own, even for one
# parameter set. Merging them, deepest first, lets ABC map each body once,
# which keeps the calendar planes and the head windows within memory and time.
set modules [tee -q -s result.string select -list-mod *]
set ordered [lsort -command {apply {{a b} {expr {[depth $b] - [depth $a]}}}} $modules]
set merged 0
foreach module $ordered {
  if {$module eq $top || [string match sqm_ram_* $module]} {
    continue
  }
  set text [tee -q -s result.string dump =$module]
  set body [string range $text [string first "\n" $text [string first "module " $text]] end]
  set key "[family $module]:$body"
  if {[info exists body_of($key)]} {
    yosys chtype -map $module $body_of($key)
    yosys delete =$module
    incr merged
  } else {
    set body_of($key) $module
  }
}
array unset body_of
puts "Merged $merged module instances into their first copy"

# Turn every RAM parameter set into a black box with a plain name, unless
# the RAM wrappers map onto macros. The plain name lets the timing model give
# each one a Liberty cell.
set blackbox [string match *SQM_RAM_BLACKBOX* $::env(VERILOG_DEFINES)]
set modules [tee -q -s result.string select -list-mod *]
set boxes {}
foreach base [expr {$blackbox ? {sqm_ram_1r1w} : {}}] {
  foreach module [lsearch -all -inline -glob $modules "$base\$*"] {
    set name ${base}_bb[llength $boxes]
    puts "Black box $name for $module"
    yosys chtype -map $module $name
    yosys rename $module $name
    yosys blackbox $name
    lappend boxes $name
  }
}

# Stop when the full design has no RAM, because the timing model would be empty
if {$blackbox && [llength $boxes] == 0 && $top eq "sqm_top"} {
  error "no RAM wrapper found to black-box"
}

# Keep every other module, so that ABC maps each one on its own
foreach module [tee -q -s result.string select -list-mod *] {
  if {$module ne $top && [lsearch -exact $boxes $module] < 0 &&
      [lsearch -exact $flattened [family $module]] < 0} {
    yosys setattr -mod -set keep_hierarchy 1 =$module
  }
}

# Write the port lists for the timing model
set ports_file $::env(OBJECTS_DIR)/ram_blackboxes.v
if {[llength $boxes] > 0} {
  yosys select {*}[lmap box $boxes {string cat = $box}]
  yosys write_verilog -blackboxes -selected $ports_file
  yosys select -clear
} else {
  close [open $ports_file w]
}
