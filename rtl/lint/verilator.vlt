`verilator_config


// the read latency of the statistics unit is stated for its checker and testbench, and no shipped
// module reads it
lint_off -rule UNUSEDPARAM -file "*rtl/kntb_pkg.sv" -match "*STATS_RD_LATENCY*"

// the egress testbench still draws its number of held tails from the old slot count, and no shipped
// module reads it since the tail store is indexed by tracker entry
lint_off -rule UNUSEDPARAM -file "*rtl/kntb_sched_pkg.sv" -match "*TAIL_SLOT*"
