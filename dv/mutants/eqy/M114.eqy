[gold]
read_slang gold/kntb_pkg.sv gold/kntb_regs_pkg.sv gold/kntb_regs_drop_counter.sv gold/kntb_regs_contain.sv --top kntb_regs_contain
prep -top kntb_regs_contain

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_regs_pkg.sv gate/kntb_regs_drop_counter.sv gate/kntb_regs_contain.sv --top kntb_regs_contain
prep -top kntb_regs_contain

[strategy sat]
use sat
depth 5
