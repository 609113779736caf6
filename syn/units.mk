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

# the cell banks keep 15 um clear of their pin edges, and the descriptor store's register files are placed on the
# routing tracks, because 5 um channels and an M3 track 0.02 um outside a pin edge left the router with spacing faults
kntb_cellbuf_MACRO_HALO := 15 15
kntb_cellbuf_MACRO_PLACEMENT = $(SYN_DIR)regfile_place.tcl

# unit testbenches that also run on the routed netlist from unknown values (name, top, file list, seed)
kntb_contain_GATE_TEST := contain_unit kntb_contain_tb dv/unit/contain/gate.f 1
