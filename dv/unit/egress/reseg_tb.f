// dut: kntb_reseg_piece
rtl/kntb_pkg.sv
rtl/kntb_sched_pkg.sv
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/kntb_reseg_tail.sv
rtl/kntb_reseg_cpl.sv
rtl/kntb_reseg_piece.sv
rtl/kntb_reseg_piece_checker.sv
rtl/kntb_reseg_cpl_checker.sv
dv/unit/egress/kntb_reseg_tb.sv
