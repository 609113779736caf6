[tasks]
entries4 size4
entries2 size2
reach4 size4 reach
reach2 size2 reach

[options]
entries4: mode bmc
entries4: depth 14
entries2: mode bmc
entries2: depth 17
reach: mode cover
reach: depth 18

[engines]
entries4: abc bmc3
entries2: abc bmc3
reach: smtbmc yices

[script]
size4: read_slang -G ENTRIES=4 -G RESERVED=1 -G DESCS=4 kntb_pkg.sv kntb_tracker_pkg.sv kntb_ram_macro_pkg.sv kntb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv kntb_tracker_park.sv kntb_tracker_first.sv kntb_tracker_timeout.sv kntb_tracker_scope.sv kntb_tracker_room.sv kntb_tracker_engine.sv kntb_tracker_control.sv kntb_tracker_alloc.sv kntb_tracker_lookup.sv kntb_tracker_tail_cap.sv kntb_tracker_entries.sv kntb_tracker.sv kntb_tracker_props.sv kntb_tracker_formal.sv --top kntb_tracker_formal
size2: read_slang -G ENTRIES=2 -G RESERVED=0 -G DESCS=2 kntb_pkg.sv kntb_tracker_pkg.sv kntb_ram_macro_pkg.sv kntb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv kntb_tracker_park.sv kntb_tracker_first.sv kntb_tracker_timeout.sv kntb_tracker_scope.sv kntb_tracker_room.sv kntb_tracker_engine.sv kntb_tracker_control.sv kntb_tracker_alloc.sv kntb_tracker_lookup.sv kntb_tracker_tail_cap.sv kntb_tracker_entries.sv kntb_tracker.sv kntb_tracker_props.sv kntb_tracker_formal.sv --top kntb_tracker_formal
prep -top kntb_tracker_formal
async2sync

[files]
../rtl/kntb_pkg.sv
../rtl/kntb_tracker_pkg.sv
../rtl/kntb_ram_macro_pkg.sv
../rtl/kntb_ram_1r1w.sv
../rtl/macros/fakeregfile_128x64.sv
../rtl/macros/fakeregfile_64x64.sv
../rtl/macros/fakeregfile_32x46.sv
../rtl/kntb_tracker_park.sv
../rtl/kntb_tracker_first.sv
../rtl/kntb_tracker_timeout.sv
../rtl/kntb_tracker_scope.sv
../rtl/kntb_tracker_room.sv
../rtl/kntb_tracker_engine.sv
../rtl/kntb_tracker_control.sv
../rtl/kntb_tracker_alloc.sv
../rtl/kntb_tracker_lookup.sv
../rtl/kntb_tracker_tail_cap.sv
../rtl/kntb_tracker_entries.sv
../rtl/kntb_tracker.sv
kntb_tracker_props.sv
kntb_tracker_formal.sv
