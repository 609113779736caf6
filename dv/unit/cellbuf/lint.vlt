`verilator_config
// the bound checker samples rst_n in disable iff, which the design resets asynchronously
lint_off -rule SYNCASYNCNET -file "*rtl/kntb_cellbuf.sv"
