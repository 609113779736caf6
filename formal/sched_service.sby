[options]
mode prove

[engines]
abc pdr

[script]
read_slang kntb_pkg.sv kntb_sched_pkg.sv kntb_sched.sv sched_harness.sv --top sched_harness
prep -top sched_harness

[files]
../rtl/kntb_pkg.sv
../rtl/kntb_sched_pkg.sv
../rtl/kntb_sched.sv
sched_harness.sv
