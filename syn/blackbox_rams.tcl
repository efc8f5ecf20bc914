# RAM black boxes

# The slang frontend elaborates every RAM parameter set into a module of its
# own (sqm_ram_1r1w$<first instance path>). Each becomes a black box with a
# plain name, so that the timing model can give it a Liberty cell.
set modules [tee -q -s result.string select -list-mod *]
set index 0
foreach base {sqm_ram_1r1w sqm_ram_1rw} {
  foreach module [lsearch -all -inline -glob $modules "$base\$*"] {
    set name ${base}_bb$index
    puts "Black box $name for $module"
    yosys chtype -map $module $name
    yosys rename $module $name
    yosys blackbox $name
    incr index
  }
}

# Stop when no RAM was found, because the timing model would then be empty
if {$index == 0} {
  error "no RAM wrapper found to black-box"
}

# Write the port lists for the timing model
yosys write_verilog -blackboxes $::env(OBJECTS_DIR)/ram_blackboxes.v
