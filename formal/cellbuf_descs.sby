[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -G CHECK_CELLS=0 kntb_pkg.sv kntb_cellbuf_pkg.sv kntb_cellbuf_alloc.sv kntb_cellbuf_desc_free.sv cellbuf_free_harness.sv --top cellbuf_free_harness
prep -top cellbuf_free_harness

[files]
../rtl/kntb_pkg.sv
../rtl/kntb_cellbuf_pkg.sv
../rtl/kntb_cellbuf_alloc.sv
../rtl/kntb_cellbuf_desc_free.sv
cellbuf_free_harness.sv
