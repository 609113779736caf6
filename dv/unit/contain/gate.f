// dut: kntb_contain_netlist
rtl/kntb_pkg.sv
dv/checkers/kntb_known_checker.sv
dv/unit/contain/kntb_contain_gate.sv
dv/unit/contain/kntb_contain_known.sv
dv/unit/contain/kntb_contain_tb.sv
