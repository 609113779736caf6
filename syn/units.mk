# units laid out one at a time, each with its parameters and, where 40% does not fit, its core utilization
PNR_UNITS ?= kntb_contain kntb_stats kntb_local kntb_tracker kntb_ingress kntb_egress kntb_cellbuf kntb_regs

kntb_contain_PARAMS :=
kntb_stats_PARAMS :=
kntb_local_PARAMS := PORT=0
# a quarter of the tracker entries, because the full tracker is over 110,000 cells
kntb_tracker_PARAMS := PORT=0 ENTRIES=64 RESERVED=8
kntb_ingress_PARAMS := PORT=0
kntb_egress_PARAMS := PORT=0
kntb_cellbuf_PARAMS := PORT=0
kntb_regs_PARAMS :=

kntb_ingress_UTILIZATION := 30

# the descriptor store's register files bring 210 M4 pins each to one edge, and a 5 um channel in front of that
# edge left the router crossing it with spacing faults
kntb_cellbuf_MACRO_HALO := 15 15
# no rows in that channel, so no rail and no M2 to M5 via stack of the power grid stands in front of a pin edge
kntb_cellbuf_ROWS_HALO := 15

# unit testbenches that also run on the routed netlist from unknown values (name, top, file list, seed)
kntb_contain_GATE_TEST := contain_unit kntb_contain_tb dv/unit/contain/gate.f 1
