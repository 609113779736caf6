`verilator_config


// the statistics outputs of the egress feed the statistics unit, which is not part of this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*egr_stats_*"

// the purge, status and drop counts of containment have no consumer in the buffer, egress,
// tracker, local unit or register file yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctn_purge*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctn_regs_status*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctn_regs_event*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ing_regs_drops*"
