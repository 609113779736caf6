+define+KNTB_GATE_NETLIST
rtl/kntb_pkg.sv
rtl/kntb_secded_pkg.sv
rtl/kntb_ingress_pkg.sv
rtl/kntb_sched_pkg.sv
rtl/kntb_egress_xmit_pkg.sv
rtl/kntb_tracker_pkg.sv
rtl/kntb_local_pkg.sv
rtl/kntb_regs_pkg.sv
rtl/kntb_cellbuf_pkg.sv
-f rtl/kntb_macros_sim.f
+incdir+dv/env
+incdir+dv/model
+incdir+dv/checkers
+incdir+dv/tests
+incdir+dv/coverage
dv/checkers/kntb_known_checker.sv
dv/gate/kntb_top_gate.sv
dv/gate/kntb_top_known.sv
dv/env/kntb_sys_if.sv
dv/env/kntb_port_if.sv
dv/env/kntb_mgmt_if.sv
dv/env/kntb_tb_pkg.sv
dv/tests/kntb_test_pkg.sv
dv/tb/kntb_tb.sv
dv/coverage/kntb_coverage.sv
