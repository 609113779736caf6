// dut: kntb_stats
rtl/kntb_pkg.sv
rtl/kntb_stats.sv
rtl/kntb_stats_checker.sv
dv/unit/stats/kntb_stats_tb.sv
