[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang kntb_pkg.sv kntb_tracker_pkg.sv kntb_ram_macro_pkg.sv kntb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv kntb_tracker_park.sv kntb_tracker_engine.sv kntb_tracker.sv kntb_tracker_props.sv kntb_tracker_formal.sv --top kntb_tracker_formal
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
../rtl/kntb_tracker_engine.sv
../rtl/kntb_tracker.sv
kntb_tracker_props.sv
kntb_tracker_formal.sv
