// dut: kntb_local
rtl/kntb_pkg.sv
rtl/kntb_local_pkg.sv
rtl/kntb_local_fifo.sv
rtl/kntb_local.sv
rtl/kntb_local_checker.sv
rtl/kntb_local_fifo_checker.sv
dv/unit/local/kntb_local_tb.sv
