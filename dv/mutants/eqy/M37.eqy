[gold]
read_slang gold/kntb_pkg.sv gold/kntb_regs_pkg.sv gold/kntb_regs_cfg.sv --top kntb_regs_cfg
prep -top kntb_regs_cfg

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_regs_pkg.sv gate/kntb_regs_cfg.sv --top kntb_regs_cfg
prep -top kntb_regs_cfg

# one partition for all of cfg_q, to avoid a solver start per field
[collect *]
join cfg_q

[strategy sat]
use sat
depth 5
noapply kntb_regs_cfg.cfg_d

# cfg_d is pure logic, so one step is enough. It goes to a word-level solver without
# x-propagation because the bit-level runs did not close it.
[strategy word]
use sby
engine smtbmc bitwuzla
depth 1
xprop off
apply kntb_regs_cfg.cfg_d
