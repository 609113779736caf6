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
  kntb_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_next;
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
  logic internal_valid;
  kntb_internal_tlp_t internal_tlp;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_met;
  logic order_local_met;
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
  logic issue_valid;
  kntb_piece_t issue_piece;
  logic xmit_ready;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_stall;
  logic [NUM_CLASSES-1:0] class_stall;
  logic piece_taken;

  logic [NUM_PORTS-1:0] unavail_q;
  logic own_hold;
  logic alloc_grant;
  (* keep *) logic alloc_valid_q;
  (* keep *) kntb_port_t alloc_source_q;
  logic alloc_older_valid_q;
  kntb_port_t alloc_older_source_q;
  logic [NUM_PORTS-1:0] alloc_pending;
  logic [NUM_PORTS-1:0] avail_q;
  logic [NUM_PORTS-1:0] avail_second_q;
  logic [NUM_PORTS-1:0] avail_third_q;
  logic [NUM_PORTS-1:0] head_next_q;
  kntb_trk_tag_t free_tag_q;
  kntb_trk_tag_t second_tag_q;
  kntb_trk_tag_t third_tag_q;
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
  logic [NUM_PORTS-1:0] part_done;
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
  logic issue_load_valid;
  kntb_port_t issue_load_source;
  kntb_class_e issue_load_class;
  kntb_desc_t issue_load_desc;
  kntb_desc_idx_t issue_load_idx;
  kntb_reseg_piece_t issue_load_piece;
  logic issue_discard;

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
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_valid;
  kntb_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_head;
  logic grant_convert;

  logic xmit_tx_valid;
  kntb_beat_t xmit_tx_data;
  logic [NUM_SLOTS-1:0] xmit_tx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] xmit_tx_hdr;
  logic xmit_tx_ready;
  kntb_credit_refund_t [NUM_CLASSES-1:0] stop_refund;
  kntb_seq_t [NUM_PORTS-1:0] purge_retired;

  // configuration and static credit flags, registered at the boundary so no
  // grant path starts at a port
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
      purged_q <= cbuf_egr_purged_posted;
      fenced_q <= ctn_egr_fenced;
    end
  end

  // peer sources
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    if (source != PORT) begin : g_peer
      kntb_egress_prefetch u_prefetch (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .ctl_prefetch_max_payload(max_payload_q),
        .egr_cbuf_pop_valid      (egr_cbuf_pop_valid[source]),
        .egr_cbuf_pop_class      (egr_cbuf_pop_class[source]),
        .cbuf_egr_pop_credit     (cbuf_egr_pop_credit[source]),
        .cbuf_egr_voq_nonempty   (cbuf_egr_voq_nonempty[source]),
        .cbuf_egr_desc_valid     (cbuf_egr_desc_valid[source]),
        .cbuf_egr_desc_empty     (cbuf_egr_desc_empty[source]),
        .cbuf_egr_desc_class     (cbuf_egr_desc_class[source]),
        .cbuf_egr_desc_idx       (cbuf_egr_desc_idx[source]),
        .cbuf_egr_desc           (cbuf_egr_desc[source]),
        .sched_prefetch_pop      (head_pop[source]),
        .prefetch_head_valid     (head_valid[source]),
        .prefetch_class_empty    (class_empty[source]),
        .prefetch_head_desc      (head_desc[source]),
        .prefetch_head_idx       (head_idx[source]),
        .prefetch_head_load      (head_load[source]),
        .prefetch_head_valid_next(head_valid_next[source]),
        .prefetch_head_next      (head_next[source]),
        .prefetch_head_select    (head_select[source]),
        .prefetch_head_stamp     (head_stamp[source]),
        .prefetch_head_free      (head_order_free[source]),
        .prefetch_second_stamp   (second_stamp[source]),
        .prefetch_second_free    (second_order_free[source]),
        .prefetch_second_valid   (second_valid[source]),
        .prefetch_second         (second_head[source]),
        .prefetch_return_stamp   (return_stamp[source]),
        .prefetch_return_free    (return_order_free[source])
      );

      for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
        kntb_reseg_piece #(
            .CLASS(kntb_class_e'(cls))
        ) u_piece (
          .clk                  (clk),
          .rst_n                (rst_n),
          .ctl_reseg_max_payload(max_payload_q),
          .ctl_reseg_max_read   (max_read_q),
          .ctl_reseg_rcb_128    (rcb_128_q),
          .prefetch_reseg_load  (head_load[source][cls]),
          .prefetch_reseg_head  (head_next[source][cls]),
          .sched_reseg_advance  (head_advance[source][cls]),
          .sched_reseg_grant    (reseg_grant[source][cls]),
          .sched_reseg_flush    (flush[source][cls]),
          .sched_reseg_tail_taken(tail_free[source]),
          .sched_reseg_marked   ((cls == int'(CLS_CPL)) &&
                                 (mark_reseg_marked[source] || stale_drop[source])),
          .sched_reseg_drop     ((cls == int'(CLS_CPL)) &&
                                 (mark_reseg_drop[source] || stale_reseg_drop[source])),
          .sched_reseg_armed    ((cls != int'(CLS_CPL)) || mark_reseg_armed[source]),
          .issue_reseg_part_busy(part_busy[source]),
          .prefetch_reseg_second_valid(second_valid[source][cls]),
          .prefetch_reseg_second(second_head[source][cls]),
          .reseg_piece          (head_piece[source][cls]),
          .reseg_data_need      (head_data_need[source][cls]),
          .reseg_cost           (head_cost[source][cls]),
          .reseg_read_span      (head_read_span[source][cls]),
          .reseg_hold           (head_hold[source][cls]),
          .reseg_pop            (head_absorb[source][cls]),
          .reseg_tail_free_valid(tail_free_valid[source][cls]),
          .reseg_tail_free_idx  (tail_free_idx[source][cls]),
          .reseg_tail_held      (tail_held[source][cls])
        );
      end
    end else begin : g_internal
      // the internal source leaves no tail
      logic unused_part_busy;
      assign unused_part_busy = part_busy[source];
      assign egr_cbuf_pop_valid[source] = 1'b0;
      assign egr_cbuf_pop_class[source] = CLS_P;
      assign head_valid[source] = '0;
      assign class_empty[source] = '1;
      assign head_desc[source] = '0;
      assign head_idx[source] = '0;
      assign head_load[source] = '0;
      assign head_valid_next[source] = '0;
      assign head_next[source] = '0;
      assign head_select[source] = {NUM_CLASSES{HEAD_KEEP}};
      assign head_stamp[source] = '0;
      assign head_order_free[source] = '0;
      assign second_stamp[source] = '0;
      assign second_order_free[source] = '0;
      assign second_valid[source] = '0;
      assign second_head[source] = '0;
      assign return_stamp[source] = '0;
      assign return_order_free[source] = '0;
      assign head_piece[source] = '0;
      assign head_data_need[source] = '0;
      assign head_cost[source] = '0;
      assign head_read_span[source] = '0;
      assign head_hold[source] = '0;
      assign head_absorb[source] = '0;
      assign tail_free_valid[source] = '0;
      assign tail_free_idx[source] = '0;
      assign tail_held[source] = '0;
    end
  end

  // internal source
  kntb_egress_prefetch_internal u_prefetch_internal (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .local_egr_valid        (local_egr_valid),
    .local_egr_tlp          (local_egr_tlp),
    .egr_local_pop          (egr_local_pop),
    .msix_egr_valid         (msix_egr_valid),
    .msix_egr_tlp           (msix_egr_tlp),
    .egr_msix_pop           (egr_msix_pop),
    .prefetch_internal_valid(internal_valid),
    .prefetch_internal_tlp  (internal_tlp),
    .sched_prefetch_pop     (grant_internal),
    .order_prefetch_met     (order_local_met),
    .prefetch_sched_cand    (internal_cand)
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
    .local_order_valid    (internal_valid),
    .local_order_stamp    (internal_tlp.stamp),
    .sched_order_local_pop(grant_internal),
    .order_sched_met      (order_met),
    .order_sched_local_met(order_local_met),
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
  assign unused_inputs = ^{regs_egr_cfg,
                           cbuf_egr_voq_nonempty[PORT],
                           cbuf_egr_pop_credit[PORT],
                           cbuf_egr_desc_valid[PORT],
                           cbuf_egr_desc_empty[PORT],
                           cbuf_egr_desc_class[PORT],
                           cbuf_egr_desc_idx[PORT],
                           cbuf_egr_desc[PORT],
                           head_load[PORT],
                           head_next[PORT],
                           second_valid[PORT],
                           second_head[PORT],
                           mark_reseg_armed[PORT],
                           tail_free[PORT],
                           flush[PORT],
                           reseg_grant[PORT],
                           head_advance[PORT],
                           mark_reseg_marked[PORT],
                           mark_reseg_drop[PORT],
                           stale_reseg_drop[PORT]};

  // tracker allocation
  // The tracker's offer is registered here and the allocation leaves a flop, so the tracker has
  // not seen the grants of the two cycles before. The grant then takes the FIFO entry and the
  // availability that leave room for them, and ignores head_next of their sources.
  // The grant reads its own copy of the valid and source, to keep the port load off the grant.
  assign alloc_grant = grant_valid && !grant_internal && (grant_class == CLS_NP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
      avail_second_q <= '0;
      avail_third_q <= '0;
      head_next_q <= '0;
      free_tag_q <= '0;
      second_tag_q <= '0;
      third_tag_q <= '0;
    end else begin
      avail_q <= trk_egr_avail;
      avail_second_q <= trk_egr_avail_second;
      avail_third_q <= trk_egr_avail_third;
      head_next_q <= trk_egr_head_next;
      free_tag_q <= trk_egr_free_tag;
      second_tag_q <= trk_egr_second_tag;
      third_tag_q <= trk_egr_third_tag;
    end
  end

  always_comb begin
    alloc_pending = '0;
    alloc_pending[alloc_older_source_q] = alloc_older_valid_q;
    alloc_pending[alloc_source_q] = alloc_pending[alloc_source_q] || alloc_valid_q;
  end

  assign head_next_granted = head_next_q & ~alloc_pending;

  always_comb begin
    case ({alloc_older_valid_q, alloc_valid_q})
      2'b00: begin
        avail_granted = avail_q;
        tag_granted = free_tag_q;
      end
      2'b11: begin
        avail_granted = avail_third_q;
        tag_granted = third_tag_q;
      end
      default: begin
        avail_granted = avail_second_q;
        tag_granted = second_tag_q;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      alloc_source_q <= '0;
      alloc_older_valid_q <= 1'b0;
      alloc_older_source_q <= '0;
      egr_trk_alloc_valid <= 1'b0;
      egr_trk_alloc_entry <= '0;
    end else begin
      alloc_valid_q <= alloc_grant;
      alloc_older_valid_q <= alloc_valid_q;
      alloc_older_source_q <= alloc_source_q;
      egr_trk_alloc_valid <= alloc_grant;
      if (alloc_grant) begin
        alloc_source_q <= grant_source;
        egr_trk_alloc_entry.source <= grant_source;
        egr_trk_alloc_entry.requester_id <= grant_desc.requester_id;
        egr_trk_alloc_entry.tag <= grant_desc.tag;
        egr_trk_alloc_entry.lower_addr <= grant_read_span.lower_addr;
        egr_trk_alloc_entry.byte_count <= grant_read_span.byte_count;
        egr_trk_alloc_entry.attr <= grant_desc.attr;
        egr_trk_alloc_entry.tc <= grant_desc.tc;
        egr_trk_alloc_entry.chain_first <= grant_piece.chain_first;
        egr_trk_alloc_entry.chain_last <= grant_piece.last;
        egr_trk_alloc_entry.sub_bytes <= grant_piece.sub_bytes;
      end
    end
  end

  // peer epochs for the stale drop and the completion marks
  // A descriptor of a new epoch needs many more cycles to reach the head than this register adds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contain_epoch_q <= '0;
    end else begin
      contain_epoch_q <= ing_egr_contain_epoch;
    end
  end

  // reservation for the completions of a later sub-request
  // The take is registered on its way to the buffer, which therefore counts it one cycle after
  // the grant, and the scheduler also subtracts the take of the grant before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cbuf_split_take_valid <= 1'b0;
      egr_cbuf_split_take_cells <= '0;
    end else begin
      egr_cbuf_split_take_valid <= alloc_grant && (grant_piece.reserve_cells != '0) &&
          !head_next_granted[grant_source];
      egr_cbuf_split_take_cells <= grant_piece.reserve_cells;
    end
  end

  // stall score per class
  always_comb begin
    class_stall = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      class_stall = class_stall | credit_stall[source];
    end
  end

  kntb_sched_stall u_stall (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_stall_weight   (stall_weight_q),
    .regs_stall_threshold(stall_threshold_q),
    .sched_stall_held    (class_stall),
    .ctn_stall_clear     (unavail_q[PORT]),
    .ntb_ctl_tx_valid    (ntb_ctl_tx_valid),
    .ctl_ntb_tx_ready    (ctl_ntb_tx_ready),
    .ntb_ctl_tx_sop      (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr      (ntb_ctl_tx_hdr),
    .egr_ctn_stall       (egr_ctn_stall)
  );

  // statistics of every piece as the data side takes it, in grant order
  assign piece_taken = issue_valid && xmit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_stats_valid  <= 1'b0;
      egr_stats_source <= '0;
      egr_stats_bytes  <= '0;
      egr_stats_stall  <= '0;
    end else begin
      egr_stats_valid  <= piece_taken && !issue_discard;
      egr_stats_source <= issue_piece.source;
      egr_stats_bytes  <= '0;
      if (piece_taken && tlp_has_data(issue_piece.hdr.tlp_type)) begin
        egr_stats_bytes <= STATS_BYTES_W'({length_dws(issue_piece.hdr.length), 2'b00});
      end
      for (int source = 0; source < NUM_PORTS; source++) begin
        egr_stats_stall[source] <= |credit_stall[source];
      end
    end
  end

  // final header, of the granted piece or the rest of a purged head, which
  // like a grant is offered only while the issue stage has room
  assign issue_load_valid = grant_valid || (discard_valid && issue_ready);
  assign issue_load_source = discard_valid ? discard_source : grant_source;
  assign issue_load_class = discard_valid ? discard_class : grant_class;
  assign issue_load_desc = discard_valid ? discard_desc : grant_desc;
  assign issue_load_idx = discard_valid ? discard_idx : grant_idx;
  assign issue_load_piece = discard_valid ? discard_piece : grant_piece;

  kntb_reseg_issue u_issue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_issue_port_cfg  (ctl_egr_port_cfg),
    .sched_issue_valid   (issue_load_valid),
    .sched_issue_source  (issue_load_source),
    .sched_issue_class   (issue_load_class),
    .sched_issue_internal(grant_internal),
    .head_issue_desc     (issue_load_desc),
    .head_issue_idx      (issue_load_idx),
    .head_issue_piece    (issue_load_piece),
    .local_issue_tlp     (internal_tlp),
    .trk_issue_tag       (tag_granted),
    .issue_sched_ready   (issue_ready),
    .issue_xmit_valid    (issue_valid),
    .issue_xmit_piece    (issue_piece),
    .xmit_issue_ready    (xmit_ready),
    .xmit_issue_part_done(part_done),
    .issue_reseg_part_busy(part_busy)
  );

  // data side
  kntb_egress_xmit #(
      .PORT(PORT)
  ) u_xmit (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_xmit_valid           (issue_valid),
    .sched_xmit_piece           (issue_piece),
    .xmit_sched_ready           (xmit_ready),
    .egr_cbuf_rd_valid          (egr_cbuf_rd_valid),
    .egr_cbuf_rd_ptr            (egr_cbuf_rd_ptr),
    .egr_cbuf_rd_tag            (egr_cbuf_rd_tag),
    .egr_cbuf_rd_keep           (egr_cbuf_rd_keep),
    .cbuf_egr_rd_credit         (cbuf_egr_rd_credit),
    .cbuf_egr_rd_valid          (cbuf_egr_rd_valid),
    .cbuf_egr_rd_tag            (cbuf_egr_rd_tag),
    .cbuf_egr_rd_data           (cbuf_egr_rd_data),
    .cbuf_egr_rd_uncorrectable  (cbuf_egr_rd_uncorrectable),
    .egr_cbuf_free_valid        (xmit_free_valid),
    .egr_cbuf_free_idx          (xmit_free_idx),
    .egr_cbuf_free_answer       (xmit_free_answer),
    .egr_cbuf_free_cells        (xmit_free_cells),
    .egr_cbuf_free_lead         (xmit_free_lead),
    .ntb_ctl_tx_valid           (xmit_tx_valid),
    .ntb_ctl_tx_data            (xmit_tx_data),
    .ntb_ctl_tx_sop             (xmit_tx_sop),
    .ntb_ctl_tx_hdr             (xmit_tx_hdr),
    .ctl_ntb_tx_ready           (xmit_tx_ready),
    .xmit_regs_err              (egr_regs_err)
  );

  // transmit stop and discarded pieces
  kntb_egress_stop u_stop (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctn_stop_fenced    (fenced_q),
    .issue_stop_load    (issue_load_valid && issue_ready),
    .issue_stop_discard (discard_valid),
    .issue_stop_read    (egr_local_pop && local_egr_read),
    .issue_stop_msix    (egr_msix_pop),
    .issue_stop_take    (piece_taken),
    .stop_issue_discard (issue_discard),
    .xmit_tx_valid      (xmit_tx_valid),
    .xmit_tx_data       (xmit_tx_data),
    .xmit_tx_sop        (xmit_tx_sop),
    .xmit_tx_hdr        (xmit_tx_hdr),
    .xmit_tx_ready      (xmit_tx_ready),
    .ntb_ctl_tx_valid   (ntb_ctl_tx_valid),
    .ntb_ctl_tx_data    (ntb_ctl_tx_data),
    .ntb_ctl_tx_sop     (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr     (ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready   (ctl_ntb_tx_ready),
    .stop_regs_read_drop(egr_regs_read_drop),
    .stop_regs_msix_drop(egr_regs_msix_drop),
    .stop_sched_refund  (stop_refund)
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

  // a partial free leaves the data side toward the purge flop in this cycle
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      part_done[source] = xmit_free_valid[source] && (xmit_free_lead[source] != '0);
    end
  end

  always_comb begin
    grant_convert = 1'b0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      grant_convert = grant_convert | (grant[source][CLS_CPL] && mark_convert[source]);
    end
  end
endmodule
