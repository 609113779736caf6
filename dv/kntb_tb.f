// dut: kntb_top
-f rtl/kntb_top.f
-f rtl/kntb_macros_sim.f
-f rtl/kntb_checkers.f
-f dv/checkers/kntb_checkers.f
+incdir+dv/env
+incdir+dv/model
+incdir+dv/checkers
+incdir+dv/tests
+incdir+dv/coverage
dv/env/kntb_sys_if.sv
dv/env/kntb_port_if.sv
dv/env/kntb_mgmt_if.sv
dv/env/kntb_tb_pkg.sv
dv/tests/kntb_test_pkg.sv
dv/tb/kntb_tb.sv
dv/coverage/kntb_coverage.sv
