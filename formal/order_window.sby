[options]
mode prove

[engines]
abc pdr

[script]
read_slang kntb_pkg.sv kntb_sched_pkg.sv kntb_order.sv order_harness.sv --top order_harness
prep -top order_harness

[files]
../rtl/kntb_pkg.sv
../rtl/kntb_sched_pkg.sv
../rtl/kntb_order.sv
order_harness.sv
