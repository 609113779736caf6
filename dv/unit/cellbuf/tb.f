// dut: kntb_cellbuf
// gate deduplication ran for more than 11 minutes of processor time on this testbench without
// finishing, and the whole front end takes about two minutes without it
// verilator: -fno-dedup
// a loop of the initial process holds 18 inlined copies of the cycle task and becomes one C++
// function of 14.6 MB that no split option divides, which took about 27 minutes to compile at -Os
// and takes under a minute without optimization, and the test then runs in about 78 s
// verilator: -CFLAGS -O0
rtl/kntb_pkg.sv
rtl/kntb_secded_pkg.sv
rtl/kntb_secded_enc.sv
rtl/kntb_secded_dec.sv
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_sp.sv
rtl/kntb_ram_1r1w.sv
-f rtl/kntb_macros_sim.f
rtl/kntb_cellbuf_pkg.sv
rtl/kntb_cellbuf_alloc.sv
rtl/kntb_cellbuf_request_queue.sv
rtl/kntb_cellbuf_cells.sv
rtl/kntb_cellbuf_desc_free.sv
rtl/kntb_cellbuf_purge.sv
rtl/kntb_cellbuf_pending.sv
rtl/kntb_cellbuf_return.sv
rtl/kntb_cellbuf_release.sv
rtl/kntb_cellbuf_lists.sv
rtl/kntb_cellbuf_queues.sv
rtl/kntb_cellbuf_credit_account.sv
rtl/kntb_cellbuf_credit_room.sv
rtl/kntb_cellbuf_credit_grant.sv
rtl/kntb_cellbuf_credit.sv
rtl/kntb_cellbuf.sv
rtl/kntb_cellbuf_checker.sv
rtl/kntb_cellbuf_queue_checker.sv
rtl/kntb_cellbuf_conserve_checker.sv
rtl/kntb_cellbuf_owner_checker.sv
dv/unit/cellbuf/kntb_cellbuf_tb.sv
