[tasks]
prove
reach
events

[options]
prove: mode bmc
prove: depth 11
reach: mode cover
reach: depth 11
events: mode cover
events: depth 11

[engines]
prove: abc bmc3
reach: smtbmc yices
events: smtbmc yices

[script]
prove: read_slang kntb_pkg.sv kntb_secded_pkg.sv kntb_ram_macro_pkg.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeram_64x20.sv fakeram_64x22.sv store_macro_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv kntb_ram_sp.sv kntb_ram_1r1w.sv kntb_secded_enc.sv kntb_secded_dec.sv kntb_cellbuf_pkg.sv kntb_cellbuf_alloc.sv kntb_cellbuf_request_queue.sv kntb_cellbuf_cells.sv kntb_cellbuf_desc_free.sv kntb_cellbuf_purge.sv kntb_cellbuf_pending.sv kntb_cellbuf_return.sv kntb_cellbuf_release.sv kntb_cellbuf_lists.sv kntb_cellbuf_queues.sv kntb_cellbuf_credit_account.sv kntb_cellbuf_credit_room.sv kntb_cellbuf_credit_grant.sv kntb_cellbuf_credit.sv kntb_cellbuf.sv cellbuf_owner_harness.sv --top cellbuf_owner_harness
events: read_slang kntb_pkg.sv kntb_secded_pkg.sv kntb_ram_macro_pkg.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeram_64x20.sv fakeram_64x22.sv store_macro_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv kntb_ram_sp.sv kntb_ram_1r1w.sv kntb_secded_enc.sv kntb_secded_dec.sv kntb_cellbuf_pkg.sv kntb_cellbuf_alloc.sv kntb_cellbuf_request_queue.sv kntb_cellbuf_cells.sv kntb_cellbuf_desc_free.sv kntb_cellbuf_purge.sv kntb_cellbuf_pending.sv kntb_cellbuf_return.sv kntb_cellbuf_release.sv kntb_cellbuf_lists.sv kntb_cellbuf_queues.sv kntb_cellbuf_credit_account.sv kntb_cellbuf_credit_room.sv kntb_cellbuf_credit_grant.sv kntb_cellbuf_credit.sv kntb_cellbuf.sv cellbuf_owner_harness.sv --top cellbuf_owner_harness
reach: read_slang -D REACH kntb_pkg.sv kntb_secded_pkg.sv kntb_ram_macro_pkg.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeram_64x20.sv fakeram_64x22.sv store_macro_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv kntb_ram_sp.sv kntb_ram_1r1w.sv kntb_secded_enc.sv kntb_secded_dec.sv kntb_cellbuf_pkg.sv kntb_cellbuf_alloc.sv kntb_cellbuf_request_queue.sv kntb_cellbuf_cells.sv kntb_cellbuf_desc_free.sv kntb_cellbuf_purge.sv kntb_cellbuf_pending.sv kntb_cellbuf_return.sv kntb_cellbuf_release.sv kntb_cellbuf_lists.sv kntb_cellbuf_queues.sv kntb_cellbuf_credit_account.sv kntb_cellbuf_credit_room.sv kntb_cellbuf_credit_grant.sv kntb_cellbuf_credit.sv kntb_cellbuf.sv cellbuf_owner_harness.sv --top cellbuf_owner_harness
prep -top cellbuf_owner_harness
async2sync

[files]
../rtl/kntb_pkg.sv
../rtl/kntb_secded_pkg.sv
../rtl/kntb_ram_macro_pkg.sv
../rtl/macros/fakeram7_128x64.sv
../rtl/macros/fakeram7_2048x39.sv
../rtl/macros/fakeram7_256x256.sv
../rtl/macros/fakeram7_256x32.sv
../rtl/macros/fakeram7_256x34.sv
../rtl/macros/fakeram7_64x21.sv
../rtl/macros/fakeram7_64x25.sv
../rtl/macros/fakeram7_64x256.sv
../rtl/macros/fakeram7_64x28.sv
../rtl/macros/fakeram_256x128.sv
../rtl/macros/fakeram_256x64.sv
../rtl/macros/fakeram_32x46.sv
../rtl/macros/fakeram_512x8.sv
../rtl/macros/fakeram_64x20.sv
../rtl/macros/fakeram_64x22.sv
store_macro_model.sv
../rtl/macros/fakeregfile_32x46.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/kntb_ram_sp.sv
../rtl/kntb_ram_1r1w.sv
../rtl/kntb_secded_enc.sv
../rtl/kntb_secded_dec.sv
../rtl/kntb_cellbuf_pkg.sv
../rtl/kntb_cellbuf_alloc.sv
../rtl/kntb_cellbuf_request_queue.sv
../rtl/kntb_cellbuf_cells.sv
../rtl/kntb_cellbuf_desc_free.sv
../rtl/kntb_cellbuf_purge.sv
../rtl/kntb_cellbuf_pending.sv
../rtl/kntb_cellbuf_return.sv
../rtl/kntb_cellbuf_release.sv
../rtl/kntb_cellbuf_lists.sv
../rtl/kntb_cellbuf_queues.sv
../rtl/kntb_cellbuf_credit_account.sv
../rtl/kntb_cellbuf_credit_room.sv
../rtl/kntb_cellbuf_credit_grant.sv
../rtl/kntb_cellbuf_credit.sv
../rtl/kntb_cellbuf.sv
cellbuf_owner_harness.sv
