[gold]
read_slang gold/kntb_pkg.sv gold/kntb_local_pkg.sv gold/kntb_local_fifo.sv gold/kntb_local.sv --top kntb_local
prep -top kntb_local

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_local_pkg.sv gate/kntb_local_fifo.sv gate/kntb_local.sv --top kntb_local
prep -top kntb_local

[strategy sat]
use sat
depth 5
