// dut: kntb_msix
rtl/kntb_pkg.sv
rtl/kntb_msix.sv
rtl/kntb_msix_checker.sv
dv/unit/msix/kntb_msix_tb.sv
