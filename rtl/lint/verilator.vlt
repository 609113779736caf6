`verilator_config


// the port events feed containment, which is not part of this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctl_ntb_link_up*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctl_ntb_hot_reset*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*ctl_ntb_flr*"

// the egress takes no cancel of the tracker yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/kntb_top.sv" -match "*trk_egr_cancel_*"
