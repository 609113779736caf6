// dut: kntb_cellbuf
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
rtl/kntb_cellbuf_queues.sv
rtl/kntb_cellbuf_credit_account.sv
rtl/kntb_cellbuf_credit_room.sv
rtl/kntb_cellbuf_credit_grant.sv
rtl/kntb_cellbuf_credit.sv
rtl/kntb_cellbuf.sv
rtl/kntb_cellbuf_checker.sv
dv/unit/cellbuf/kntb_cellbuf_tb.sv
