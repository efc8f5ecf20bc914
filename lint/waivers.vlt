`verilator_config

// The package also holds the register map and fixed latencies that only the testbench and the register header use.
lint_off -rule UNUSEDPARAM -file "*sqm_pkg.sv"
