[options]
mode prove

[engines]
abc pdr

[script]
read_slang kntb_pkg.sv kntb_sched_pkg.sv kntb_reseg_piece.sv sched_split_harness.sv --top sched_split_harness
prep -top sched_split_harness

[files]
../rtl/kntb_pkg.sv
../rtl/kntb_sched_pkg.sv
../rtl/kntb_reseg_piece.sv
sched_split_harness.sv
