// dut: kntb_contain
rtl/kntb_pkg.sv
rtl/kntb_contain_seq.sv
rtl/kntb_contain.sv
rtl/kntb_contain_checker.sv
dv/unit/contain/kntb_contain_tb.sv
