`verilator_config

// the read latency of the statistics unit is stated for its checker and testbench, and no shipped
// module reads it
lint_off -rule UNUSEDPARAM -file "*rtl/kntb_pkg.sv" -match "*STATS_RD_LATENCY*"

