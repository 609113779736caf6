rtl/kntb_cellbuf_checker.sv
rtl/kntb_cellbuf_queue_checker.sv
rtl/kntb_cellbuf_conserve_checker.sv
rtl/kntb_cellbuf_owner_checker.sv
rtl/kntb_contain_checker.sv
rtl/kntb_egress_checker.sv
rtl/kntb_egress_mark_checker.sv
rtl/kntb_egress_stale_checker.sv
rtl/kntb_egress_stop_checker.sv
rtl/kntb_egress_prefetch_checker.sv
rtl/kntb_egress_prefetch_internal_checker.sv
rtl/kntb_egress_xmit_checker.sv
rtl/kntb_egress_xmit_reader_checker.sv
rtl/kntb_ingress_checker.sv
rtl/kntb_local_checker.sv
rtl/kntb_local_fifo_checker.sv
rtl/kntb_msix_checker.sv
rtl/kntb_order_checker.sv
rtl/kntb_regs_checker.sv
rtl/kntb_regs_doorbell_checker.sv
rtl/kntb_regs_msix_checker.sv
rtl/kntb_reseg_checker.sv
rtl/kntb_reseg_piece_checker.sv
rtl/kntb_reseg_cpl_checker.sv
rtl/kntb_sched_checker.sv
rtl/kntb_sched_stall_checker.sv
rtl/kntb_stats_checker.sv
rtl/kntb_tracker_checker.sv
rtl/kntb_tracker_engine_checker.sv
rtl/kntb_port_slice_checker.sv
