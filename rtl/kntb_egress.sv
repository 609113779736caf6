module kntb_egress
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_egr_port_cfg,
  input kntb_cfg_t regs_egr_cfg,

  // source buffers, indexed by source port; the own-port entries are unused
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
  output logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
  output kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
  input logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
  input logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
  input logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
  input kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
  input kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx,
  input kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc,
  output logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
  output kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
  output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
  output logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
  input logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
  input logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
  input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
  input kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
  input logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,
  output logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
  output kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
  output logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
  output logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
  output logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,

  // posted enqueue counts of every source toward this port, and posted
  // writes toward it that a purge freed in the source buffers
  input kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
  input logic [NUM_PORTS-1:0] ing_egr_contain_epoch,
  input logic [NUM_PORTS-1:0] cbuf_egr_purged_posted,

  // internal source
  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  input logic local_egr_read,
  input logic local_egr_stand_in,
  output logic egr_local_pop,
  output kntb_seq_t [NUM_PORTS-1:0] egr_local_retired_seq,
  input logic msix_egr_valid,
  input kntb_internal_tlp_t msix_egr_tlp,
  output logic egr_msix_pop,

  // tracker
  input logic [NUM_PORTS-1:0] trk_egr_avail,
  input logic [NUM_PORTS-1:0] trk_egr_avail_second,
  input logic [NUM_PORTS-1:0] trk_egr_avail_third,
  input kntb_trk_tag_t trk_egr_free_tag,
  input kntb_trk_tag_t trk_egr_second_tag,
  input kntb_trk_tag_t trk_egr_third_tag,
  input logic [NUM_PORTS-1:0] trk_egr_head_next,
  output logic egr_trk_alloc_valid,
  output kntb_trk_entry_t egr_trk_alloc_entry,
  input logic trk_egr_cancel_valid,
  input kntb_port_t trk_egr_cancel_source,
  input logic [TRK_W-1:0] trk_egr_cancel_index,

  // split-read reservation pool of the own buffer
  input logic [CELL_CNT_W-1:0] cbuf_egr_split_room,
  output logic egr_cbuf_split_take_valid,
  output logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells,

  // controller transmit
  output logic ntb_ctl_tx_valid,
  output kntb_beat_t ntb_ctl_tx_data,
  output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic ctl_ntb_tx_ready,
  input kntb_credit_inc_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit,
  input kntb_credit_infinite_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,
  input logic ctl_ntb_link_up,
  input logic ctl_ntb_hot_reset,

  // containment and statistics
  input logic ctn_egr_fenced,
  input logic [NUM_PORTS-1:0] ctn_egr_unavail,
  input logic [NUM_PORTS-1:0] ctn_egr_purge,
  input logic [NUM_PORTS-1:0] ctn_egr_purge_fence,
  input logic [NUM_PORTS-1:0] ctn_egr_stale_drop,
  output logic [NUM_PORTS-1:0] egr_ctn_purge_done,
  output logic [NUM_PORTS-1:0] egr_ctn_marks_held,
  output logic egr_ctn_stall,
  output logic egr_stats_valid,
  output kntb_port_t egr_stats_source,
  output logic [STATS_BYTES_W-1:0] egr_stats_bytes,
  output logic [NUM_PORTS-1:0] egr_stats_stall,

  output kntb_err_event_t egr_regs_err,
  output logic [NUM_SLOTS-1:0] egr_regs_read_drop,
  output logic [NUM_SLOTS-1:0] egr_regs_msix_drop,
  output logic [NUM_PORTS-1:0] egr_regs_stale_drop
);

  import kntb_sched_pkg::*;

  kntb_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_desc;
  kntb_desc_idx_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_idx;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_load;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid_next;
  kntb_head_select_e [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_select;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_W-1:0] head_stamp;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_free;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_W-1:0] second_stamp;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_order_free;
  logic [NUM_PORTS-1:0][SEQ_W-1:0] return_stamp;
  logic [NUM_PORTS-1:0] return_order_free;
  kntb_reseg_piece_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_piece;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DATA_NEED_W-1:0] head_data_need;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COST_W-1:0] head_cost;
  kntb_read_span_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_read_span;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_hold;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_pop;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_advance;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_absorb;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_free_idx;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_held;
  logic [NUM_PORTS-1:0] tail_free;
  kntb_sched_cand_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_cand;
  kntb_sched_cand_t [NUM_CLASSES-1:0] internal_cand;
  logic internal_local_valid;
  logic internal_msix_valid;
  kntb_internal_tlp_t internal_tlp;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_met;
  logic order_local_met;
  logic order_msix_met;
  logic [NUM_PORTS-1:0] retire;
  logic [NUM_PORTS-1:0] purged_q;
  logic fenced_q;
  logic sched_ready;

  logic [2:0] max_payload_q;
  logic [2:0] max_read_q;
  logic rcb_128_q;
  logic [STALL_WEIGHT_W-1:0] stall_weight_q;
  logic [STALL_SCORE_W-1:0] stall_threshold_q;
  logic [NUM_PORTS-1:0][WEIGHT_W-1:0] sched_weight_q;
  logic [NUM_PORTS-1:0][TB_RATE_W-1:0] sched_bucket_rate_q;
  logic [NUM_PORTS-1:0][TB_DEPTH_W-1:0] sched_bucket_depth_q;
  kntb_credit_infinite_t [NUM_CLASSES-1:0] credit_infinite_q;
  logic credit_restart_q;
  logic grant_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] grant;
  kntb_port_t grant_source;
  kntb_class_e grant_class;
  logic grant_internal;

  kntb_desc_t grant_desc;
  kntb_desc_idx_t grant_idx;
  kntb_reseg_piece_t grant_piece;
  kntb_read_span_t grant_read_span;
  logic issue_ready;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_stall;

  logic [NUM_PORTS-1:0] unavail_q;
  logic own_hold;
  logic [NUM_PORTS-1:0] contain_epoch_q;
  logic [NUM_PORTS-1:0] head_next_granted;
  logic [NUM_PORTS-1:0] avail_granted;
  kntb_trk_tag_t tag_granted;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_empty;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drain;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] flush;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_grant;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] reseg_grant;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drain_pop;
  logic [NUM_PORTS-1:0] xmit_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] xmit_free_idx;
  logic [NUM_PORTS-1:0] xmit_free_answer;
  logic [NUM_PORTS-1:0] xmit_free_cells;
  logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] xmit_free_lead;
  logic [NUM_PORTS-1:0] part_busy;
  logic [NUM_PORTS-1:0] cancel_drop;

  logic discard_valid;
  kntb_port_t discard_source;
  kntb_class_e discard_class;
  kntb_desc_t discard_desc;
  kntb_desc_idx_t discard_idx;
  kntb_reseg_piece_t discard_piece;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] discard_pop;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] discard_advance;

  logic [NUM_PORTS-1:0] mark_wait;
  logic [NUM_PORTS-1:0] mark_convert;
  logic [NUM_PORTS-1:0] mark_reseg_marked;
  logic [NUM_PORTS-1:0] mark_reseg_drop;
  logic [NUM_PORTS-1:0] mark_reseg_armed;
  logic [NUM_PORTS-1:0] stale_drop;
  logic [NUM_PORTS-1:0] stale_reseg_drop;
  logic [NUM_PORTS-1:0] cpl_valid;
  logic [NUM_PORTS-1:0] cpl_load;
  logic [NUM_PORTS-1:0] cpl_epoch;
  logic [NUM_PORTS-1:0] cpl_drain_pop;
  logic [NUM_PORTS-1:0] cpl_discard_pop;
  logic grant_convert;

  kntb_credit_refund_t [NUM_CLASSES-1:0] stop_refund;
  kntb_seq_t [NUM_PORTS-1:0] purge_retired;

  // configuration, static credit flags and link state, registered at the
  // boundary so no grant path starts at a port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_payload_q <= '0;
      max_read_q <= '0;
      rcb_128_q <= 1'b0;
      stall_weight_q <= '0;
      stall_threshold_q <= '0;
      sched_weight_q <= '0;
      sched_bucket_rate_q <= '0;
      sched_bucket_depth_q <= '0;
      credit_infinite_q <= '0;
      credit_restart_q <= 1'b0;
      purged_q <= '0;
      fenced_q <= 1'b0;
    end else begin
      max_payload_q <= ctl_egr_port_cfg.max_payload;
      max_read_q <= ctl_egr_port_cfg.max_read_request;
      rcb_128_q <= ctl_egr_port_cfg.rcb_128;
      stall_weight_q <= regs_egr_cfg.port[PORT].stall_weight;
      stall_threshold_q <= regs_egr_cfg.port[PORT].stall_threshold;
      for (int source = 0; source < NUM_PORTS; source++) begin
        sched_weight_q[source] <= regs_egr_cfg.port[PORT].weight[source];
        sched_bucket_rate_q[source] <= regs_egr_cfg.port[PORT].bucket_rate[source];
        sched_bucket_depth_q[source] <= regs_egr_cfg.port[PORT].bucket_depth[source];
      end
      credit_infinite_q <= ctl_ntb_tx_credit_infinite;
      credit_restart_q <= !ctl_ntb_link_up || ctl_ntb_hot_reset;
      purged_q <= cbuf_egr_purged_posted;
      fenced_q <= ctn_egr_fenced;
    end
  end

  // peer sources
  kntb_egress_heads #(
      .PORT(PORT)
  ) u_heads (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_heads_max_payload  (max_payload_q),
    .ctl_heads_max_read     (max_read_q),
    .ctl_heads_rcb_128      (rcb_128_q),
    .cbuf_egr_voq_nonempty  (cbuf_egr_voq_nonempty),
    .egr_cbuf_pop_valid     (egr_cbuf_pop_valid),
    .egr_cbuf_pop_class     (egr_cbuf_pop_class),
    .cbuf_egr_pop_credit    (cbuf_egr_pop_credit),
    .cbuf_egr_desc_valid    (cbuf_egr_desc_valid),
    .cbuf_egr_desc_empty    (cbuf_egr_desc_empty),
    .cbuf_egr_desc_class    (cbuf_egr_desc_class),
    .cbuf_egr_desc_idx      (cbuf_egr_desc_idx),
    .cbuf_egr_desc          (cbuf_egr_desc),
    .sched_heads_pop        (head_pop),
    .sched_heads_advance    (head_advance),
    .sched_heads_grant      (reseg_grant),
    .purge_heads_flush      (flush),
    .purge_heads_tail_free  (tail_free),
    .purge_heads_marked     (mark_reseg_marked),
    .purge_heads_drop       (mark_reseg_drop),
    .purge_heads_armed      (mark_reseg_armed),
    .stale_heads_drop       (stale_drop),
    .stale_heads_reseg_drop (stale_reseg_drop),
    .issue_heads_part_busy  (part_busy),
    .heads_valid            (head_valid),
    .heads_class_empty      (class_empty),
    .heads_desc             (head_desc),
    .heads_idx              (head_idx),
    .heads_load             (head_load),
    .heads_valid_next       (head_valid_next),
    .heads_select           (head_select),
    .heads_stamp            (head_stamp),
    .heads_order_free       (head_order_free),
    .heads_second_stamp     (second_stamp),
    .heads_second_order_free(second_order_free),
    .heads_return_stamp     (return_stamp),
    .heads_return_order_free(return_order_free),
    .heads_piece            (head_piece),
    .heads_data_need        (head_data_need),
    .heads_cost             (head_cost),
    .heads_read_span        (head_read_span),
    .heads_hold             (head_hold),
    .heads_absorb           (head_absorb),
    .heads_tail_free_valid  (tail_free_valid),
    .heads_tail_free_idx    (tail_free_idx),
    .heads_tail_held        (tail_held)
  );

  // internal source
  kntb_egress_prefetch_internal u_prefetch_internal (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .local_egr_valid         (local_egr_valid),
    .local_egr_tlp           (local_egr_tlp),
    .local_egr_stand_in      (local_egr_stand_in),
    .egr_local_pop           (egr_local_pop),
    .msix_egr_valid          (msix_egr_valid),
    .msix_egr_tlp            (msix_egr_tlp),
    .egr_msix_pop            (egr_msix_pop),
    .prefetch_local_valid    (internal_local_valid),
    .prefetch_msix_valid     (internal_msix_valid),
    .sched_prefetch_grant    (grant[PORT]),
    .order_prefetch_local_met(order_local_met),
    .order_prefetch_msix_met (order_msix_met),
    .prefetch_internal_tlp   (internal_tlp),
    .prefetch_sched_cand     (internal_cand)
  );

  // ordering
  kntb_order #(
      .PORT(PORT)
  ) u_order (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ing_order_enq_seq    (ing_egr_posted_enq_seq),
    .sched_order_retire   (retire),
    .cbuf_order_purged    (purged_q),
    .head_order_valid_next(head_valid_next),
    .head_order_select    (head_select),
    .head_order_stamp     (head_stamp),
    .head_order_free      (head_order_free),
    .second_order_stamp   (second_stamp),
    .second_order_free    (second_order_free),
    .return_order_stamp   (return_stamp),
    .return_order_free    (return_order_free),
    .local_order_valid    (internal_local_valid),
    .local_order_stamp    (local_egr_tlp.stamp),
    .sched_order_local_pop(egr_local_pop),
    .msix_order_valid     (internal_msix_valid),
    .msix_order_stamp     (msix_egr_tlp.stamp),
    .sched_order_msix_pop (egr_msix_pop),
    .order_sched_met      (order_met),
    .order_sched_local_met(order_local_met),
    .order_sched_msix_met (order_msix_met),
    .order_local_retired  (egr_local_retired_seq),
    .order_purge_retired  (purge_retired)
  );

  // candidates
  // A read of an unavailable source is not granted, so no sub-request of it
  // is allocated after its tracker purge has begun. The purge drops it.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (source == PORT) begin
          head_cand[source][cls] = internal_cand[cls];
        end else begin
          head_cand[source][cls].valid = head_valid[source][cls] && !head_hold[source][cls] &&
              !drain[source][cls] &&
              !((cls == int'(CLS_NP)) && (cancel_drop[source] || unavail_q[source])) &&
              !((cls == int'(CLS_CPL)) && mark_wait[source]);
          head_cand[source][cls].met = order_met[source][cls];
          head_cand[source][cls].needs_tag = (cls == int'(CLS_NP));
          head_cand[source][cls].data_need = head_data_need[source][cls];
          head_cand[source][cls].cost = head_cost[source][cls];
          head_cand[source][cls].reserve_cells = head_piece[source][cls].reserve_cells;
          if ((cls == int'(CLS_CPL)) && mark_convert[source]) begin
            head_cand[source][cls].data_need = '0;
            head_cand[source][cls].cost = HEADER_ONLY_COST;
            head_cand[source][cls].reserve_cells = '0;
          end
        end
      end
    end
  end

  // scheduler, held while the port is fenced or purged as a destination,
  // and while the rest of a purged head waits for the issue stage
  assign sched_ready = issue_ready && !fenced_q && !own_hold && !discard_valid;

  kntb_sched u_sched (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_sched_weight        (sched_weight_q),
    .regs_sched_bucket_rate   (sched_bucket_rate_q),
    .regs_sched_bucket_depth  (sched_bucket_depth_q),
    .head_sched_cand          (head_cand),
    .trk_sched_avail          (avail_granted),
    .trk_sched_head_next      (head_next_granted),
    .cbuf_sched_split_room    (cbuf_egr_split_room),
    .issue_sched_ready        (sched_ready),
    .ctl_sched_credit         (ctl_ntb_tx_credit),
    .ctl_sched_credit_infinite(credit_infinite_q),
    .ctl_sched_restart        (credit_restart_q),
    .stop_sched_refund        (stop_refund),
    .sched_grant_valid        (grant_valid),
    .sched_grant              (grant),
    .sched_grant_source       (grant_source),
    .sched_grant_class        (grant_class),
    .sched_credit_stall       (credit_stall)
  );

  // winning head
  assign grant_internal = grant_valid && (grant_source == kntb_port_t'(PORT));

  always_comb begin
    grant_desc = '0;
    grant_idx = '0;
    grant_piece = '0;
    grant_read_span = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (grant[source][cls]) begin
          grant_desc = grant_desc | head_desc[source][cls];
          grant_idx = grant_idx | head_idx[source][cls];
          grant_piece = grant_piece | head_piece[source][cls];
          grant_read_span = grant_read_span | head_read_span[source][cls];
        end
      end
    end

    // A marked completion leaves as a completer abort without data. The data
    // side must not free its descriptor, because the purge drain frees it
    // with its cells once it has been granted. A joined tail is left to the
    // piece register, which frees it as an orphan after the drop.
    if (grant_convert) begin
      grant_desc.tlp_type = TLP_CPL;
      grant_desc.cpl_status = CPL_CA;
      grant_desc.poisoned = 1'b0;
      grant_piece.dws = '0;
      grant_piece.cells = '0;
      grant_piece.num_cells = '0;
      grant_piece.first_dw = '0;
      grant_piece.last = 1'b0;
      grant_piece.desc_keep = 1'b0;
      grant_piece.join_cells = '0;
      grant_piece.join_dws = '0;
      grant_piece.join_poisoned = 1'b0;
      grant_piece.join_free = 1'b0;
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        head_grant[source][cls] = grant[source][cls] &&
            !((cls == int'(CLS_CPL)) && mark_convert[source]);
        head_pop[source][cls] = (head_grant[source][cls] && head_piece[source][cls].last) ||
            drain_pop[source][cls] || head_absorb[source][cls] || discard_pop[source][cls];
        head_advance[source][cls] = (head_grant[source][cls] && !head_piece[source][cls].last) ||
            discard_advance[source][cls];
        reseg_grant[source][cls] = head_grant[source][cls] || discard_pop[source][cls] ||
            discard_advance[source][cls];
      end
      retire[source] = (source != PORT) && head_pop[source][CLS_P];
    end
  end

  // own-port entries and fields other units use
  logic unused_inputs;
  assign unused_inputs = ^{regs_egr_cfg, head_load[PORT]};

  // tracker allocation
  kntb_egress_alloc u_alloc (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .trk_egr_avail            (trk_egr_avail),
    .trk_egr_avail_second     (trk_egr_avail_second),
    .trk_egr_avail_third      (trk_egr_avail_third),
    .trk_egr_free_tag         (trk_egr_free_tag),
    .trk_egr_second_tag       (trk_egr_second_tag),
    .trk_egr_third_tag        (trk_egr_third_tag),
    .trk_egr_head_next        (trk_egr_head_next),
    .sched_alloc_valid        (grant_valid),
    .sched_alloc_internal     (grant_internal),
    .sched_alloc_source       (grant_source),
    .sched_alloc_class        (grant_class),
    .head_alloc_desc          (grant_desc),
    .head_alloc_read_span     (grant_read_span),
    .head_alloc_piece         (grant_piece),
    .alloc_sched_avail        (avail_granted),
    .alloc_sched_head_next    (head_next_granted),
    .alloc_issue_tag          (tag_granted),
    .egr_trk_alloc_valid      (egr_trk_alloc_valid),
    .egr_trk_alloc_entry      (egr_trk_alloc_entry),
    .egr_cbuf_split_take_valid(egr_cbuf_split_take_valid),
    .egr_cbuf_split_take_cells(egr_cbuf_split_take_cells)
  );

  // peer epochs for the stale drop and the completion marks
  // A descriptor of a new epoch needs many more cycles to reach the head than this register adds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contain_epoch_q <= '0;
    end else begin
      contain_epoch_q <= ing_egr_contain_epoch;
    end
  end

  // issue stage, data side, transmit stop, stall score and statistics
  kntb_egress_output #(
      .PORT(PORT)
  ) u_output (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ctl_egr_port_cfg           (ctl_egr_port_cfg),
    .regs_output_stall_weight   (stall_weight_q),
    .regs_output_stall_threshold(stall_threshold_q),
    .sched_output_valid         (grant_valid),
    .sched_output_source        (grant_source),
    .sched_output_class         (grant_class),
    .sched_output_internal      (grant_internal),
    .head_output_desc           (grant_desc),
    .head_output_idx            (grant_idx),
    .head_output_piece          (grant_piece),
    .local_output_tlp           (internal_tlp),
    .alloc_output_tag           (tag_granted),
    .purge_output_discard_valid (discard_valid),
    .purge_output_discard_source(discard_source),
    .purge_output_discard_class (discard_class),
    .purge_output_discard_desc  (discard_desc),
    .purge_output_discard_idx   (discard_idx),
    .purge_output_discard_piece (discard_piece),
    .output_sched_ready         (issue_ready),
    .output_reseg_part_busy     (part_busy),
    .ctn_output_fenced          (fenced_q),
    .ctl_output_restart         (credit_restart_q),
    .local_output_read          (egr_local_pop && local_egr_read),
    .msix_output_pop            (egr_msix_pop),
    .sched_output_credit_stall  (credit_stall),
    .ctn_output_stall_clear     (unavail_q[PORT]),
    .egr_cbuf_rd_valid          (egr_cbuf_rd_valid),
    .egr_cbuf_rd_ptr            (egr_cbuf_rd_ptr),
    .egr_cbuf_rd_tag            (egr_cbuf_rd_tag),
    .egr_cbuf_rd_keep           (egr_cbuf_rd_keep),
    .cbuf_egr_rd_credit         (cbuf_egr_rd_credit),
    .cbuf_egr_rd_valid          (cbuf_egr_rd_valid),
    .cbuf_egr_rd_tag            (cbuf_egr_rd_tag),
    .cbuf_egr_rd_data           (cbuf_egr_rd_data),
    .cbuf_egr_rd_uncorrectable  (cbuf_egr_rd_uncorrectable),
    .output_purge_free_valid    (xmit_free_valid),
    .output_purge_free_idx      (xmit_free_idx),
    .output_purge_free_answer   (xmit_free_answer),
    .output_purge_free_cells    (xmit_free_cells),
    .output_purge_free_lead     (xmit_free_lead),
    .ntb_ctl_tx_valid           (ntb_ctl_tx_valid),
    .ntb_ctl_tx_data            (ntb_ctl_tx_data),
    .ntb_ctl_tx_sop             (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr             (ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready           (ctl_ntb_tx_ready),
    .output_sched_refund        (stop_refund),
    .egr_ctn_stall              (egr_ctn_stall),
    .egr_stats_valid            (egr_stats_valid),
    .egr_stats_source           (egr_stats_source),
    .egr_stats_bytes            (egr_stats_bytes),
    .egr_stats_stall            (egr_stats_stall),
    .egr_regs_err               (egr_regs_err),
    .egr_regs_read_drop         (egr_regs_read_drop),
    .egr_regs_msix_drop         (egr_regs_msix_drop)
  );

  // purges, marks, cancels and buffer frees
  kntb_egress_purge #(
      .PORT(PORT)
  ) u_purge (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctn_egr_unavail           (ctn_egr_unavail),
    .ctn_egr_purge             (ctn_egr_purge),
    .ctn_egr_purge_fence       (ctn_egr_purge_fence),
    .egr_ctn_purge_done        (egr_ctn_purge_done),
    .purge_unavail             (unavail_q),
    .purge_own_hold            (own_hold),
    .head_purge_valid          (head_valid),
    .head_purge_desc           (head_desc),
    .head_purge_idx            (head_idx),
    .head_purge_piece          (head_piece),
    .head_purge_empty          (class_empty),
    .head_purge_tail_held      (tail_held),
    .head_purge_tail_free_valid(tail_free_valid),
    .head_purge_tail_free_idx  (tail_free_idx),
    .sched_purge_grant         (grant),
    .sched_purge_advance       (head_advance),
    .sched_purge_pop           (head_pop),
    .order_purge_retired       (purge_retired),
    .sched_purge_retire        (retire),
    .ing_egr_posted_enq_seq    (ing_egr_posted_enq_seq),
    .ing_egr_contain_epoch     (contain_epoch_q),
    .cbuf_egr_voq_nonempty     (cbuf_egr_voq_nonempty),
    .head_purge_load           (head_load),
    .head_purge_hold           (head_hold),
    .purge_mark_wait           (mark_wait),
    .purge_mark_convert        (mark_convert),
    .purge_mark_reseg_marked   (mark_reseg_marked),
    .purge_mark_reseg_drop     (mark_reseg_drop),
    .purge_mark_reseg_armed    (mark_reseg_armed),
    .egr_ctn_marks_held        (egr_ctn_marks_held),
    .stale_purge_drop          (stale_drop),
    .purge_drain               (drain),
    .purge_flush               (flush),
    .purge_drain_pop           (drain_pop),
    .purge_tail_free           (tail_free),
    .trk_purge_free_index      (tag_granted.index),
    .trk_egr_cancel_valid      (trk_egr_cancel_valid),
    .trk_egr_cancel_source     (trk_egr_cancel_source),
    .trk_egr_cancel_index      (trk_egr_cancel_index),
    .purge_cancel_drop         (cancel_drop),
    .issue_purge_ready         (issue_ready),
    .purge_discard_valid       (discard_valid),
    .purge_discard_source      (discard_source),
    .purge_discard_class       (discard_class),
    .purge_discard_desc        (discard_desc),
    .purge_discard_idx         (discard_idx),
    .purge_discard_piece       (discard_piece),
    .purge_discard_pop         (discard_pop),
    .purge_discard_advance     (discard_advance),
    .xmit_purge_free_valid     (xmit_free_valid),
    .xmit_purge_free_idx       (xmit_free_idx),
    .xmit_purge_free_answer    (xmit_free_answer),
    .xmit_purge_free_cells     (xmit_free_cells),
    .xmit_purge_free_lead      (xmit_free_lead),
    .egr_cbuf_free_valid       (egr_cbuf_free_valid),
    .egr_cbuf_free_idx         (egr_cbuf_free_idx),
    .egr_cbuf_free_answer      (egr_cbuf_free_answer),
    .egr_cbuf_free_cells       (egr_cbuf_free_cells),
    .egr_cbuf_free_lead        (egr_cbuf_free_lead)
  );

  // completions of the older epoch of a peer whose release is held too long
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      cpl_valid[source] = head_valid[source][CLS_CPL];
      cpl_load[source] = head_load[source][CLS_CPL];
      cpl_epoch[source] = head_desc[source][CLS_CPL].contain_epoch;
      cpl_drain_pop[source] = drain_pop[source][CLS_CPL];
      cpl_discard_pop[source] = discard_pop[source][CLS_CPL];
    end
  end

  kntb_egress_stale #(
      .PORT(PORT)
  ) u_stale (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctn_egr_stale_drop     (ctn_egr_stale_drop),
    .ing_egr_contain_epoch  (contain_epoch_q),
    .head_stale_valid       (cpl_valid),
    .head_stale_load        (cpl_load),
    .head_stale_epoch       (cpl_epoch),
    .purge_stale_drain_pop  (cpl_drain_pop),
    .purge_stale_discard_pop(cpl_discard_pop),
    .purge_stale_mark_drop  (mark_reseg_drop),
    .stale_drop             (stale_drop),
    .stale_reseg_drop       (stale_reseg_drop),
    .egr_regs_stale_drop    (egr_regs_stale_drop)
  );

  always_comb begin
    grant_convert = 1'b0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      grant_convert = grant_convert | (grant[source][CLS_CPL] && mark_convert[source]);
    end
  end
endmodule
