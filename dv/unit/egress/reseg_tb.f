// dut: kntb_reseg_piece
rtl/kntb_pkg.sv
rtl/kntb_sched_pkg.sv
rtl/kntb_reseg_piece.sv
dv/unit/egress/kntb_reseg_tb.sv
