# RAM black boxes and unit hierarchy

set top $::env(DESIGN_NAME)
set modules [tee -q -s result.string select -list-mod *]

# Turn every RAM parameter set into a black box with a plain name
# The slang frontend elaborates each parameter set into a module of its own
# (sqm_ram_1r1w$<first instance path>). The plain name lets the timing model
# give each one a Liberty cell.
set boxes {}
foreach base {sqm_ram_1r1w sqm_ram_1rw} {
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
if {[llength $boxes] == 0 && $top eq "sqm_top"} {
  error "no RAM wrapper found to black-box"
}

# Keep each unit instantiated by sqm_top as a module, so that the netlist
# and the timing report can be split by unit. Their submodules are flattened.
foreach module [lsearch -all -inline -glob $modules "*\$sqm_top.*"] {
  set path [lindex [split $module \$] end]
  if {[llength [split $path .]] == 2} {
    puts "Keep hierarchy of $module"
    yosys setattr -mod -set keep_hierarchy 1 $module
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
