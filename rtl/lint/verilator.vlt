`verilator_config


// the port events feed containment, which is not part of this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctl_ntb_link_up*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctl_ntb_hot_reset*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctl_ntb_flr*"

// split-read takes, stall flags and statistics of the egress feed the buffer pool, containment and
// statistics units, which are not part of this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*egr_cbuf_split_take_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*egr_ctn_stall*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*egr_stats_*"
