// dut: kntb_tracker
rtl/kntb_pkg.sv
rtl/kntb_tracker_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_1r1w.sv
rtl/kntb_tracker_park.sv
rtl/kntb_tracker_first.sv
rtl/kntb_tracker_timeout.sv
rtl/kntb_tracker_scope.sv
rtl/kntb_tracker_room.sv
rtl/kntb_tracker_engine.sv
rtl/kntb_tracker_control.sv
rtl/kntb_tracker_alloc.sv
rtl/kntb_tracker_lookup.sv
rtl/kntb_tracker_tail_cap.sv
rtl/kntb_tracker_entries.sv
rtl/kntb_tracker.sv
rtl/kntb_tracker_checker.sv
rtl/kntb_tracker_engine_checker.sv
dv/unit/tracker/kntb_tracker_tb.sv
