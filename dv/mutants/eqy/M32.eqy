[gold]
read_slang gold/kntb_pkg.sv gold/kntb_egress_xmit_pkg.sv gold/kntb_egress_xmit_reader.sv gold/kntb_txpack.sv gold/kntb_egress_xmit.sv --top kntb_egress_xmit
prep -top kntb_egress_xmit

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_egress_xmit_pkg.sv gate/kntb_egress_xmit_reader.sv gate/kntb_txpack.sv gate/kntb_egress_xmit.sv --top kntb_egress_xmit
prep -top kntb_egress_xmit

[strategy sat]
use sat
depth 5
