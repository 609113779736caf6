// dut: kntb_tracker_first
rtl/kntb_pkg.sv
rtl/kntb_tracker_pkg.sv
rtl/kntb_tracker_first.sv
dv/unit/tracker/kntb_tracker_first_tb.sv
