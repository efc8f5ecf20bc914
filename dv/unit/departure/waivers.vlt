`verilator_config

// The packages declare constants and types for every unit, so most are unused here.
lint_off -rule UNUSEDPARAM -file "*sqm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*sqm_departure_pkg.sv"

// The testbench connects every unit port and reads only those that it checks.
lint_off -rule UNUSEDSIGNAL -file "*tb_departure.sv"
lint_off -rule UNUSEDSIGNAL -file "*departure_model_pkg.sv"

// The model counts in 32- and 64-bit integers and takes the unit's narrower fields as they are.
lint_off -rule WIDTHEXPAND -file "*tb_departure.sv"
lint_off -rule WIDTHEXPAND -file "*departure_model_pkg.sv"
lint_off -rule WIDTHTRUNC -file "*tb_departure.sv"
lint_off -rule WIDTHTRUNC -file "*departure_model_pkg.sv"

// The model steps inside the clocked checker, which keeps its own state in blocking assignments.
lint_off -rule BLKSEQ -file "*tb_departure.sv"

// The model package holds one class named after the model.
lint_off -rule DECLFILENAME -file "*departure_model_pkg.sv"
