[gold]
read_slang gold/kntb_pkg.sv gold/kntb_regs_pkg.sv gold/kntb_regs_drop_counter.sv gold/kntb_regs_status.sv --top kntb_regs_status
prep -top kntb_regs_status

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_regs_pkg.sv gate/kntb_regs_drop_counter.sv gate/kntb_regs_status.sv --top kntb_regs_status
prep -top kntb_regs_status

[strategy sat]
use sat
depth 5
