`verilator_config

// The package declares constants for every unit, so most are unused here.
lint_off -rule UNUSEDPARAM -file "*sqm_pkg.sv"

// Testbench enums and random picks are wider than the fields they feed.
lint_off -rule UNUSEDSIGNAL -file "*tb_calendar.sv"

// The model bitmaps hold every half of both zones, 16,384 bits at 4,096
// buckets per zone, so their zero fills pass the replication limit.
lint_off -rule WIDTHCONCAT -file "*tb_calendar.sv"
