// dut: kntb_regs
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
