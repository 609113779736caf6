rtl/kntb_pkg.sv
rtl/kntb_secded_pkg.sv
rtl/kntb_ingress_pkg.sv
rtl/kntb_sched_pkg.sv
rtl/kntb_egress_xmit_pkg.sv
rtl/kntb_tracker_pkg.sv
rtl/kntb_local_pkg.sv
rtl/kntb_regs_pkg.sv
rtl/kntb_reset_sync.sv
rtl/kntb_ram_macro_pkg.sv
rtl/kntb_ram_sp.sv
rtl/kntb_ram_1r1w.sv
rtl/kntb_secded_enc.sv
rtl/kntb_secded_dec.sv
rtl/kntb_ingress_rx.sv
rtl/kntb_ingress_hdrq.sv
rtl/kntb_ingress_order.sv
rtl/kntb_ingress_decide.sv
rtl/kntb_ingress_lookup.sv
rtl/kntb_xlate.sv
rtl/kntb_firewall.sv
rtl/kntb_ingress.sv
rtl/kntb_cellbuf_pkg.sv
rtl/kntb_cellbuf_alloc.sv
rtl/kntb_cellbuf_request_queue.sv
rtl/kntb_cellbuf_cells.sv
rtl/kntb_cellbuf_desc_free.sv
rtl/kntb_cellbuf_purge.sv
rtl/kntb_cellbuf_pending.sv
rtl/kntb_cellbuf_return.sv
rtl/kntb_cellbuf_release.sv
rtl/kntb_cellbuf_lists.sv
rtl/kntb_cellbuf_queues.sv
rtl/kntb_cellbuf_credit_account.sv
rtl/kntb_cellbuf_credit_room.sv
rtl/kntb_cellbuf_credit_grant.sv
rtl/kntb_cellbuf_credit.sv
rtl/kntb_cellbuf.sv
rtl/kntb_egress_prefetch_internal.sv
rtl/kntb_egress_prefetch.sv
rtl/kntb_order.sv
rtl/kntb_sched.sv
rtl/kntb_sched_stall.sv
rtl/kntb_reseg_tail.sv
rtl/kntb_reseg_cpl.sv
rtl/kntb_reseg_piece.sv
rtl/kntb_reseg_issue.sv
rtl/kntb_egress_xmit_reader.sv
rtl/kntb_txpack.sv
rtl/kntb_egress_xmit.sv
rtl/kntb_egress_stop.sv
rtl/kntb_egress_purge.sv
rtl/kntb_egress_mark.sv
rtl/kntb_egress_stale.sv
rtl/kntb_egress_heads.sv
rtl/kntb_egress_alloc.sv
rtl/kntb_egress_output.sv
rtl/kntb_egress.sv
rtl/kntb_tracker_park.sv
rtl/kntb_tracker_first.sv
rtl/kntb_tracker_timeout.sv
rtl/kntb_tracker_scope.sv
rtl/kntb_tracker_room.sv
rtl/kntb_tracker_engine.sv
rtl/kntb_tracker_control.sv
rtl/kntb_tracker_alloc.sv
rtl/kntb_tracker_lookup.sv
rtl/kntb_tracker_tail_cap.sv
rtl/kntb_tracker_entries.sv
rtl/kntb_tracker.sv
rtl/kntb_local_fifo.sv
rtl/kntb_local.sv
rtl/kntb_msix.sv
rtl/kntb_regs_axil.sv
rtl/kntb_regs_read.sv
rtl/kntb_regs_err.sv
rtl/kntb_regs_engine.sv
rtl/kntb_regs_cfg.sv
rtl/kntb_regs_lookup.sv
rtl/kntb_regs_drop_counter.sv
rtl/kntb_regs_contain.sv
rtl/kntb_regs_status.sv
rtl/kntb_regs_doorbell.sv
rtl/kntb_regs_msix.sv
rtl/kntb_regs.sv
rtl/kntb_regs_slice.sv
rtl/kntb_contain_seq.sv
rtl/kntb_contain.sv
rtl/kntb_stats.sv
rtl/kntb_port_slice.sv
rtl/kntb_top.sv
