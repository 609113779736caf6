// dut: kntb_regs
// gate deduplication ran for more than 15 minutes of processor time on this testbench without
// finishing, and the whole front end takes about one minute without it
// verilator: -fno-dedup
// the bus and model tasks are inlined at every call site of the initial process into C++ files of
// up to 4 MB, which compile in 7 minutes of processor time in all without optimization, and the test
// then runs in about 73 s of processor time
// verilator: -CFLAGS -O0
rtl/kntb_pkg.sv
rtl/kntb_regs_pkg.sv
rtl/kntb_local_fifo.sv
rtl/kntb_regs_axil.sv
rtl/kntb_regs_read.sv
rtl/kntb_regs_err.sv
rtl/kntb_regs_engine.sv
rtl/kntb_regs_cfg.sv
rtl/kntb_regs_lookup.sv
rtl/kntb_regs_drop_counter.sv
rtl/kntb_regs_contain.sv
rtl/kntb_regs_status.sv
rtl/kntb_regs_doorbell.sv
rtl/kntb_regs_msix.sv
rtl/kntb_regs.sv
rtl/kntb_regs_checker.sv
rtl/kntb_regs_doorbell_checker.sv
rtl/kntb_regs_msix_checker.sv
rtl/kntb_local_fifo_checker.sv
dv/unit/regs/kntb_regs_tb.sv
