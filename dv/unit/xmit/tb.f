// dut: kntb_egress_xmit
rtl/kntb_pkg.sv
rtl/kntb_egress_xmit_pkg.sv
rtl/kntb_egress_xmit_reader.sv
rtl/kntb_txpack.sv
rtl/kntb_egress_xmit.sv
rtl/kntb_egress_xmit_checker.sv
rtl/kntb_egress_xmit_reader_checker.sv
dv/unit/xmit/kntb_xmit_tb.sv
