// dut: kntb_ingress
-f rtl/kntb_macros_sim.f
rtl/kntb_pkg.sv
rtl/kntb_ingress_pkg.sv
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_1r1w.sv
rtl/kntb_ingress_rx.sv
rtl/kntb_ingress_hdrq.sv
rtl/kntb_firewall.sv
rtl/kntb_xlate.sv
rtl/kntb_ingress_order.sv
rtl/kntb_ingress_decide.sv
rtl/kntb_ingress_lookup.sv
rtl/kntb_ingress.sv
rtl/kntb_ingress_checker.sv
rtl/kntb_cellbuf_pkg.sv
rtl/kntb_cellbuf_credit_account.sv
rtl/kntb_cellbuf_credit_room.sv
rtl/kntb_cellbuf_credit_grant.sv
rtl/kntb_cellbuf_credit.sv
dv/unit/ingress/kntb_ingress_tb.sv
