// dut: kntb_reseg_piece
rtl/kntb_pkg.sv
rtl/kntb_sched_pkg.sv
rtl/kntb_reseg_piece.sv
rtl/kntb_reseg_piece_checker.sv
dv/unit/egress/kntb_reseg_tb.sv
