[gold]
read_slang gold/kntb_pkg.sv gold/kntb_ingress_pkg.sv gold/kntb_ingress_rx.sv --top kntb_ingress_rx
prep -top kntb_ingress_rx

[gate]
read_slang gate/kntb_pkg.sv gate/kntb_ingress_pkg.sv gate/kntb_ingress_rx.sv --top kntb_ingress_rx
prep -top kntb_ingress_rx

[strategy sat]
use sat
depth 5
