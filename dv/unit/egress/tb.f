// dut: kntb_egress
rtl/kntb_pkg.sv
rtl/kntb_sched_pkg.sv
rtl/kntb_egress_xmit_pkg.sv
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/kntb_order.sv
rtl/kntb_egress_prefetch.sv
rtl/kntb_egress_prefetch_internal.sv
rtl/kntb_reseg_tail.sv
rtl/kntb_reseg_cpl.sv
rtl/kntb_reseg_piece.sv
rtl/kntb_reseg_issue.sv
rtl/kntb_sched.sv
rtl/kntb_sched_stall.sv
rtl/kntb_egress_xmit_reader.sv
rtl/kntb_txpack.sv
rtl/kntb_egress_xmit.sv
rtl/kntb_egress_stop.sv
rtl/kntb_egress_purge.sv
rtl/kntb_egress_mark.sv
rtl/kntb_egress_stale.sv
rtl/kntb_egress_heads.sv
rtl/kntb_egress_alloc.sv
rtl/kntb_egress_output.sv
rtl/kntb_egress.sv
rtl/kntb_egress_checker.sv
rtl/kntb_egress_mark_checker.sv
rtl/kntb_egress_stale_checker.sv
rtl/kntb_egress_stop_checker.sv
rtl/kntb_order_checker.sv
rtl/kntb_egress_prefetch_checker.sv
rtl/kntb_egress_prefetch_internal_checker.sv
rtl/kntb_reseg_checker.sv
rtl/kntb_reseg_piece_checker.sv
rtl/kntb_reseg_cpl_checker.sv
rtl/kntb_sched_checker.sv
rtl/kntb_sched_stall_checker.sv
rtl/kntb_egress_xmit_checker.sv
rtl/kntb_egress_xmit_reader_checker.sv
dv/unit/egress/kntb_egress_tb.sv
