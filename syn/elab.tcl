# Elaboration checks

set top $::env(ELAB_TOP)

# Read the design as synthesis sees it
yosys read_slang --no-proc -D SYNTHESIS --top $top {*}$::env(ELAB_SLANG_ARGS)
yosys hierarchy -check -top $top
yosys proc

# Fail on latches kept as latch cells
yosys log -header "Latch cells"
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*

# Fail on loops, undriven and multiply driven nets across the hierarchy
# The slang frontend lowers an incomplete always_comb into a mux that feeds
# itself, so an unintended latch is reported here as a logic loop.
yosys flatten
yosys opt_clean
yosys log -header "Structural check"
yosys check -assert
yosys log -header "Strongly connected components"
yosys scc -expect 0

# Keep the netlist for the check of nets tied to x
yosys write_json $::env(ELAB_JSON)
