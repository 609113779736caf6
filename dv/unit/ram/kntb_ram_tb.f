// dut: kntb_ram_sp kntb_ram_1r1w kntb_reset_sync
-f rtl/kntb_macros_sim.f
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_sp.sv
rtl/kntb_ram_1r1w.sv
rtl/kntb_reset_sync.sv
dv/unit/ram/kntb_ram_sp_harness.sv
dv/unit/ram/kntb_ram_1r1w_harness.sv
dv/unit/ram/kntb_ram_tb.sv
