// dut: kntb_stream_checker
+incdir+dv/env
+incdir+dv/model
rtl/kntb_pkg.sv
dv/model/selftest/kntb_model_selftest_pkg.sv
dv/checkers/kntb_stream_checker.sv
dv/model/selftest/kntb_model_selftest.sv
