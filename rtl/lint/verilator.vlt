`verilator_config


// the purge of containment has no consumer in the buffer, egress, tracker or local unit yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctn_purge*"
