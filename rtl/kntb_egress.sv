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

  // posted enqueue counts of every source toward this port, and posted
  // writes toward it that a purge freed in the source buffers
  input kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
  input logic [NUM_PORTS-1:0] cbuf_egr_purged_posted,

  // internal source
  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  output logic egr_local_pop,
  output kntb_seq_t [NUM_PORTS-1:0] egr_local_retired_seq,
  input logic msix_egr_valid,
  input kntb_internal_tlp_t msix_egr_tlp,
  output logic egr_msix_pop,

  // tracker
  input logic [NUM_PORTS-1:0] trk_egr_avail,
  input kntb_trk_tag_t trk_egr_free_tag,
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
  output logic [NUM_PORTS-1:0] egr_ctn_purge_done,
  output logic egr_ctn_stall,
  output logic egr_stats_valid,
  output kntb_port_t egr_stats_source,
  output logic [STATS_BYTES_W-1:0] egr_stats_bytes,
  output logic [NUM_PORTS-1:0] egr_stats_stall,

  output kntb_err_event_t egr_regs_err
);

  import kntb_sched_pkg::*;

  localparam int unsigned PURGE_WAIT = 4;
  localparam int unsigned PURGE_WAIT_W = $clog2(PURGE_WAIT + 1);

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
  logic [NUM_PORTS-1:0] purge_q;
  logic [NUM_PORTS-1:0] purge_fence_q;
  logic [NUM_PORTS-1:0] purge_busy_q;
  logic [NUM_PORTS-1:0] purge_active_q;
  logic [NUM_PORTS-1:0] purge_fence_held_q;
  logic [NUM_PORTS-1:0][PURGE_WAIT_W-1:0] purge_wait_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_cover;
  logic [NUM_PORTS-1:0] purge_clear;
  logic [NUM_PORTS-1:0] purge_finish;
  logic own_hold;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_empty;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drain;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] flush;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_grant;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drain_pop;
  logic [NUM_PORTS-1:0] drain_free;
  kntb_desc_idx_t [NUM_PORTS-1:0] drain_free_idx;
  logic [NUM_PORTS-1:0] drain_free_answer;
  logic [NUM_PORTS-1:0] drain_free_cells;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] piece_sent_q;
  logic [NUM_PORTS-1:0] xmit_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] xmit_free_idx;
  logic [NUM_PORTS-1:0] xmit_free_answer;
  logic [NUM_PORTS-1:0] xmit_free_cells;

  logic [NUM_PORTS-1:0] mark_armed_q;
  kntb_seq_t [NUM_PORTS-1:0] mark_retired_q;
  kntb_seq_t [NUM_PORTS-1:0] mark_enq_q;
  logic [NUM_PORTS-1:0][(1 << TAG_W)-1:0] mark_answered_read_q;
  kntb_seq_t [NUM_PORTS-1:0] mark_stamp;
  logic [NUM_PORTS-1:0] mark_order_free;
  logic [NUM_PORTS-1:0][LEN_W-1:0] mark_length;
  logic [NUM_PORTS-1:0][1:0] mark_lower_addr;
  kntb_cpl_status_e [NUM_PORTS-1:0] mark_status;
  kntb_tlp_type_e [NUM_PORTS-1:0] mark_type;
  logic [NUM_PORTS-1:0][BC_W-1:0] mark_byte_count;
  logic [NUM_PORTS-1:0][TAG_W-1:0] mark_tag;
  logic [NUM_PORTS-1:0] mark_hit_q;
  logic [NUM_PORTS-1:0] mark_stale_q;
  logic [NUM_PORTS-1:0] mark_wait;
  logic [NUM_PORTS-1:0] mark_plain;
  logic [NUM_PORTS-1:0] mark_error_q;
  logic [NUM_PORTS-1:0] mark_final_q;
  logic [NUM_PORTS-1:0] mark_answered_q;
  logic [NUM_PORTS-1:0] mark_sent_q;
  logic [NUM_PORTS-1:0] mark_convert;
  logic [NUM_PORTS-1:0] mark_drop;
  logic grant_convert;

  logic xmit_tx_valid;
  kntb_beat_t xmit_tx_data;
  logic [NUM_SLOTS-1:0] xmit_tx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] xmit_tx_hdr;
  logic xmit_tx_ready;
  logic stop_beat_q;
  logic [LEN_W:0] open_halves_q;
  logic open_stopped_q;
  logic [LEN_W:0] open_halves_next;
  logic open_stopped_next;
  logic [NUM_SLOTS-1:0] slot_keep;

  logic cancel_valid_q;
  kntb_port_t cancel_source_q;
  logic [TRK_W-1:0] cancel_index_q;
  logic [NUM_PORTS-1:0][TRK_W-1:0] first_index_q;
  logic [NUM_PORTS-1:0] cancel_match;
  logic [NUM_PORTS-1:0] cancel_hold_q;
  logic [NUM_PORTS-1:0] cancel_drop;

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
          .sched_reseg_grant    (head_grant[source][cls]),
          .sched_reseg_flush    (flush[source][cls]),
          .sched_reseg_tail_taken(tail_free[source]),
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
    .order_local_retired  (egr_local_retired_seq)
  );

  // candidates
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (source == PORT) begin
          head_cand[source][cls] = internal_cand[cls];
        end else begin
          head_cand[source][cls].valid = head_valid[source][cls] && !head_hold[source][cls] &&
              !drain[source][cls] && !((cls == int'(CLS_NP)) && cancel_drop[source]) &&
              !((cls == int'(CLS_CPL)) && mark_wait[source]);
          head_cand[source][cls].met = order_met[source][cls];
          head_cand[source][cls].needs_tag = (cls == int'(CLS_NP));
          head_cand[source][cls].data_need = head_data_need[source][cls];
          head_cand[source][cls].cost = head_cost[source][cls];
          head_cand[source][cls].reserve_cells = trk_egr_head_next[source] ? '0 :
              head_piece[source][cls].reserve_cells;
          if ((cls == int'(CLS_CPL)) && mark_convert[source]) begin
            head_cand[source][cls].data_need = '0;
            head_cand[source][cls].cost = HEADER_ONLY_COST;
            head_cand[source][cls].reserve_cells = '0;
          end
        end
      end
    end
  end

  // scheduler, held while the port is fenced or purged as a destination
  assign own_hold = purge_active_q[PORT];
  assign sched_ready = issue_ready && !fenced_q && !own_hold;

  kntb_sched u_sched (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_sched_weight        (sched_weight_q),
    .regs_sched_bucket_rate   (sched_bucket_rate_q),
    .regs_sched_bucket_depth  (sched_bucket_depth_q),
    .head_sched_cand          (head_cand),
    .trk_sched_avail          (trk_egr_avail),
    .cbuf_sched_split_room    (cbuf_egr_split_room),
    .issue_sched_ready        (sched_ready),
    .ctl_sched_credit         (ctl_ntb_tx_credit),
    .ctl_sched_credit_infinite(credit_infinite_q),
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
    // with its cells once it has been granted.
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
      grant_piece.join_free = 1'b0;
      grant_piece.join_poisoned = 1'b0;
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        head_grant[source][cls] = grant[source][cls] &&
            !((cls == int'(CLS_CPL)) && mark_convert[source]);
        head_pop[source][cls] = (head_grant[source][cls] && head_piece[source][cls].last) ||
            drain_pop[source][cls] || head_absorb[source][cls];
        head_advance[source][cls] = head_grant[source][cls] && !head_piece[source][cls].last;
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
                           head_advance[PORT]};

  // tracker entry of a read
  assign egr_trk_alloc_valid = grant_valid && !grant_internal && (grant_class == CLS_NP);

  always_comb begin
    egr_trk_alloc_entry = '0;
    egr_trk_alloc_entry.source = grant_source;
    egr_trk_alloc_entry.requester_id = grant_desc.requester_id;
    egr_trk_alloc_entry.tag = grant_desc.tag;
    egr_trk_alloc_entry.lower_addr = grant_read_span.lower_addr;
    egr_trk_alloc_entry.byte_count = grant_read_span.byte_count;
    egr_trk_alloc_entry.attr = grant_desc.attr;
    egr_trk_alloc_entry.tc = grant_desc.tc;
    egr_trk_alloc_entry.chain_first = grant_piece.chain_first;
    egr_trk_alloc_entry.chain_last = grant_piece.last;
    egr_trk_alloc_entry.sub_bytes = grant_piece.sub_bytes;
  end

  // reservation for the completions of a later sub-request
  assign egr_cbuf_split_take_valid = egr_trk_alloc_valid && (grant_piece.reserve_cells != '0) &&
      !trk_egr_head_next[grant_source];
  assign egr_cbuf_split_take_cells = grant_piece.reserve_cells;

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
      egr_stats_valid  <= piece_taken;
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

  // final header
  kntb_reseg_issue u_issue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_issue_port_cfg  (ctl_egr_port_cfg),
    .sched_issue_valid   (grant_valid),
    .sched_issue_source  (grant_source),
    .sched_issue_class   (grant_class),
    .sched_issue_internal(grant_internal),
    .head_issue_desc     (grant_desc),
    .head_issue_idx      (grant_idx),
    .head_issue_piece    (grant_piece),
    .local_issue_tlp     (internal_tlp),
    .trk_issue_tag       (trk_egr_free_tag),
    .issue_sched_ready   (issue_ready),
    .issue_xmit_valid    (issue_valid),
    .issue_xmit_piece    (issue_piece),
    .xmit_issue_ready    (xmit_ready)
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
    .ntb_ctl_tx_valid           (xmit_tx_valid),
    .ntb_ctl_tx_data            (xmit_tx_data),
    .ntb_ctl_tx_sop             (xmit_tx_sop),
    .ntb_ctl_tx_hdr             (xmit_tx_hdr),
    .ctl_ntb_tx_ready           (xmit_tx_ready),
    .xmit_regs_err              (egr_regs_err)
  );

  // transmit stop of a fenced port
  // Pieces granted before the fence can wait in the data side for their
  // cells for tens of cycles. Every TLP that starts in a beat loaded while
  // the port is fenced is therefore removed from the beat here, and a beat
  // left empty is taken from the data side without being sent. The TLP in
  // progress is finished. The decision is taken when the data side loads a
  // beat, so a beat that is waiting for ready is never changed.
  function automatic logic [LEN_W:0] tlp_halves(input kntb_tlp_type_e tlp_type,
                                                input logic [LEN_W-1:0] length);
    if (!tlp_has_data(tlp_type)) begin
      return (LEN_W + 1)'(1);
    end
    return (length_dws(length) + (LEN_W + 1)'(7)) >> 3;
  endfunction

  always_comb begin
    logic [LEN_W:0] halves;
    logic stopped;
    halves = open_halves_q;
    stopped = open_stopped_q;
    slot_keep = '0;

    // lower half, then upper half
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (halves != '0) begin
        slot_keep[slot] = !stopped;
        halves = halves - 1'b1;
      end else if (xmit_tx_sop[slot]) begin
        stopped = stop_beat_q;
        slot_keep[slot] = !stopped;
        halves = tlp_halves(xmit_tx_hdr[slot].tlp_type, xmit_tx_hdr[slot].length) - 1'b1;
      end
    end

    open_halves_next = halves;
    open_stopped_next = stopped;
  end

  assign ntb_ctl_tx_valid = xmit_tx_valid && (slot_keep != '0);
  assign ntb_ctl_tx_data = {
    slot_keep[1] ? xmit_tx_data[DATA_W-1:DATA_W/2] : (DATA_W / 2)'(0),
    slot_keep[0] ? xmit_tx_data[DATA_W/2-1:0] : (DATA_W / 2)'(0)
  };
  assign ntb_ctl_tx_sop = xmit_tx_sop & slot_keep;
  assign ntb_ctl_tx_hdr[0] = slot_keep[0] ? xmit_tx_hdr[0] : '0;
  assign ntb_ctl_tx_hdr[1] = slot_keep[1] ? xmit_tx_hdr[1] : '0;
  assign xmit_tx_ready = ctl_ntb_tx_ready || (slot_keep == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_beat_q <= 1'b0;
      open_halves_q <= '0;
      open_stopped_q <= 1'b0;
    end else begin
      if (!xmit_tx_valid || xmit_tx_ready) begin
        stop_beat_q <= fenced_q;
      end
      if (xmit_tx_valid && xmit_tx_ready) begin
        open_halves_q <= open_halves_next;
        open_stopped_q <= open_stopped_next;
      end
    end
  end

  // purge inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unavail_q <= '0;
      purge_q <= '0;
      purge_fence_q <= '0;
    end else begin
      unavail_q <= ctn_egr_unavail;
      purge_q <= ctn_egr_purge;
      purge_fence_q <= ctn_egr_purge_fence;
    end
  end

  // heads each purge covers
  // A purge of this port drops the heads of every source. A fence purge of
  // a peer drops its posted and non-posted heads, and its completions stay.
  // Covered heads are dropped until the port is available again, so a late
  // descriptor is freed rather than sent.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          purge_cover[port][source][cls] = (source != PORT) &&
              ((port == PORT) || (purge_fence_held_q[port] && (source == port) &&
              (cls != int'(CLS_CPL))));
        end
      end
    end

    flush = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (purge_active_q[port]) begin
        flush = flush | purge_cover[port];
      end
    end
    drain = flush;
    for (int port = 0; port < NUM_PORTS; port++) begin
      drain[port][CLS_CPL] = drain[port][CLS_CPL] | mark_drop[port];
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_clear[port] = 1'b1;
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (purge_cover[port][source][cls] &&
              (!class_empty[source][cls] || tail_held[source][cls])) begin
            purge_clear[port] = 1'b0;
          end
        end
      end
      purge_finish[port] = purge_busy_q[port] && (purge_wait_q[port] == '0) && purge_clear[port];
    end
  end

  // One covered head per source is freed per cycle, in a cycle in which the
  // data side frees nothing there. The wait lets pops that were in flight at
  // the purge reach the prefetch count before it is trusted to be empty. A
  // read whose first sub-request has left is freed without an answer,
  // because the tracker answers it. A head with data of which no piece was
  // granted is freed with its cells, as none of them has been read. One with
  // pieces granted is freed without, and its unread cells are lost.
  always_comb begin
    drain_pop = '0;
    drain_free = '0;
    drain_free_idx = '0;
    drain_free_answer = '0;
    drain_free_cells = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
        if ((drain[source][cls] || ((cls == int'(CLS_NP)) && cancel_drop[source])) &&
            head_valid[source][cls] && !xmit_free_valid[source]) begin
          drain_pop[source] = '0;
          drain_pop[source][cls] = 1'b1;
          drain_free[source] = 1'b1;
          drain_free_idx[source] = head_idx[source][cls];
          drain_free_answer[source] = (cls == int'(CLS_NP)) && head_piece[source][cls].chain_first;
          drain_free_cells[source] = !piece_sent_q[source][cls] &&
              tlp_has_data(head_desc[source][cls].tlp_type);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_busy_q <= '0;
      purge_fence_held_q <= '0;
      purge_wait_q <= '0;
      egr_ctn_purge_done <= '0;
      purge_active_q <= '0;
    end else begin
      egr_ctn_purge_done <= purge_finish;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (purge_q[port]) begin
          purge_active_q[port] <= 1'b1;
        end else if (!unavail_q[port] && !purge_busy_q[port]) begin
          purge_active_q[port] <= 1'b0;
        end
        if (purge_q[port]) begin
          purge_busy_q[port] <= 1'b1;
          purge_fence_held_q[port] <= purge_fence_q[port];
          purge_wait_q[port] <= PURGE_WAIT_W'(PURGE_WAIT);
        end else if (purge_finish[port]) begin
          purge_busy_q[port] <= 1'b0;
        end else if (purge_wait_q[port] != '0) begin
          purge_wait_q[port] <= purge_wait_q[port] - 1'b1;
        end
      end
    end
  end

  // stale completions of a fenced peer
  // The outstanding window of the peer is latched at its fence purge, with a
  // write granted in that cycle counted and before any purged write reaches
  // the retire count. A completion head whose stamp lies in that window waited
  // for a purged write and is marked. The mark is worked out from the
  // registered head, so while the peer is armed a new head, and every head in
  // the cycle after the latch, waits one cycle for its mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_armed_q <= '0;
      mark_retired_q <= '0;
      mark_enq_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (purge_q[source] && purge_fence_q[source] && (source != PORT)) begin
          mark_armed_q[source] <= 1'b1;
          mark_retired_q[source] <= egr_local_retired_seq[source] + SEQ_W'(retire[source]);
          mark_enq_q[source] <= ing_egr_posted_enq_seq[source];
        end else if (!unavail_q[source]) begin
          mark_armed_q[source] <= 1'b0;
        end
      end
    end
  end

  // fields of the completion head
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      mark_stamp[source] = head_desc[source][CLS_CPL].stamp;
      mark_order_free[source] = head_desc[source][CLS_CPL].order_free;
      mark_length[source] = head_desc[source][CLS_CPL].length;
      mark_lower_addr[source] = head_desc[source][CLS_CPL].lower_addr[1:0];
      mark_status[source] = head_desc[source][CLS_CPL].cpl_status;
      mark_type[source] = head_desc[source][CLS_CPL].tlp_type;
      mark_byte_count[source] = head_desc[source][CLS_CPL].byte_count;
      mark_tag[source] = head_desc[source][CLS_CPL].tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_hit_q <= '0;
      mark_stale_q <= '0;
      mark_error_q <= '0;
      mark_final_q <= '0;
      mark_answered_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        logic [BC_W+1:0] payload_bytes;
        logic error;
        payload_bytes = (BC_W + 2)'({length_dws(mark_length[source]), 2'b00}) -
            (BC_W + 2)'(mark_lower_addr[source]);
        error = mark_status[source] != CPL_SC;
        mark_hit_q[source] <= mark_armed_q[source] && (source != PORT) && !mark_order_free[source] &&
            stamp_unmet(mark_stamp[source], mark_retired_q[source], mark_enq_q[source]);
        mark_stale_q[source] <= head_load[source][CLS_CPL] ||
            (purge_q[source] && purge_fence_q[source]);
        mark_error_q[source] <= error;
        mark_final_q[source] <= error || !tlp_has_data(mark_type[source]) ||
            ((BC_W + 2)'(mark_byte_count[source]) <= payload_bytes);
        mark_answered_q[source] <= mark_answered_read_q[source][mark_tag[source]];
      end
    end
  end

  // The first marked completion of a read leaves as one completer abort with
  // its own byte count and lower address, and every later one of that read
  // is dropped. Its read is remembered by tag until the final completion of
  // the read is dropped. An error completion that is the first marked one of
  // its read is sent unchanged. A head already sent as an abort is dropped
  // also after the release, so it never leaves a second time. A head that
  // joins a held tail of its read is sent as it is, because dropping it
  // would strand the tail in the tail store.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      mark_wait[source] = mark_armed_q[source] && mark_stale_q[source] && !mark_sent_q[source];
      mark_plain[source] = head_piece[source][CLS_CPL].join_cells == '0;
      mark_drop[source] = head_valid[source][CLS_CPL] && (mark_sent_q[source] ||
          (mark_armed_q[source] && !mark_stale_q[source] && mark_hit_q[source] &&
          mark_answered_q[source] && mark_plain[source] && !head_hold[source][CLS_CPL]));
      mark_convert[source] = head_valid[source][CLS_CPL] && mark_armed_q[source] &&
          !mark_stale_q[source] && mark_hit_q[source] && !mark_answered_q[source] &&
          !mark_sent_q[source] && !mark_error_q[source] && mark_plain[source];
    end
  end

  always_comb begin
    grant_convert = 1'b0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      grant_convert = grant_convert | (grant[source][CLS_CPL] && mark_convert[source]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_sent_q <= '0;
      mark_answered_read_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (head_pop[source][CLS_CPL]) begin
          mark_sent_q[source] <= 1'b0;
        end else if (grant[source][CLS_CPL] && mark_convert[source]) begin
          mark_sent_q[source] <= 1'b1;
        end

        if (purge_q[source] && purge_fence_q[source]) begin
          mark_answered_read_q[source] <= '0;
        end else if (grant[source][CLS_CPL] && mark_convert[source] && !mark_final_q[source]) begin
          mark_answered_read_q[source][head_desc[source][CLS_CPL].tag] <= 1'b1;
        end else if (drain_pop[source][CLS_CPL] && mark_drop[source] && mark_answered_q[source] &&
                     mark_final_q[source]) begin
          mark_answered_read_q[source][head_desc[source][CLS_CPL].tag] <= 1'b0;
        end
      end
    end
  end

  // tracker cancel of a split read
  // The tracker names a read by the entry of its first sub-request. The
  // read is dropped only while it is still the non-posted head of its source
  // with sub-requests left, and it stays masked until its free finds a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
      cancel_source_q <= '0;
      cancel_index_q <= '0;
      first_index_q <= '0;
      cancel_hold_q <= '0;
    end else begin
      cancel_valid_q <= trk_egr_cancel_valid;
      cancel_source_q <= trk_egr_cancel_source;
      cancel_index_q <= trk_egr_cancel_index;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (grant[source][CLS_NP] && head_piece[source][CLS_NP].chain_first) begin
          first_index_q[source] <= trk_egr_free_tag.index;
        end
        cancel_hold_q[source] <= cancel_drop[source] && !drain_pop[source][CLS_NP];
      end
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      cancel_match[source] = cancel_valid_q && (cancel_source_q == kntb_port_t'(source)) &&
          (source != PORT) && head_valid[source][CLS_NP] &&
          !head_piece[source][CLS_NP].chain_first && (first_index_q[source] == cancel_index_q);
      cancel_drop[source] = cancel_match[source] || cancel_hold_q[source];
    end
  end

  // heads with a piece granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_sent_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (head_pop[source][cls]) begin
            piece_sent_q[source][cls] <= 1'b0;
          end else if (head_advance[source][cls]) begin
            piece_sent_q[source][cls] <= 1'b1;
          end
        end
      end
    end
  end

  // Held completion tails of a purged destination are freed when nothing else
  // frees. A tail descriptor keeps every cell through its reads, so the
  // buffer frees its cells with it.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      tail_free[source] = tail_free_valid[source][CLS_CPL] && !xmit_free_valid[source] &&
          !drain_free[source];
    end
  end

  // buffer frees from the data side and the purge, merged into one flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cbuf_free_valid <= '0;
      egr_cbuf_free_idx <= '0;
      egr_cbuf_free_answer <= '0;
      egr_cbuf_free_cells <= '0;
    end else begin
      egr_cbuf_free_valid <= xmit_free_valid | drain_free | tail_free;
      for (int source = 0; source < NUM_PORTS; source++) begin
        egr_cbuf_free_idx[source] <= xmit_free_valid[source] ? xmit_free_idx[source] :
            drain_free[source] ? drain_free_idx[source] : tail_free_idx[source][CLS_CPL];
        egr_cbuf_free_answer[source] <= xmit_free_valid[source] ? xmit_free_answer[source] :
            (drain_free_answer[source] && own_hold);
        egr_cbuf_free_cells[source] <= xmit_free_valid[source] ? xmit_free_cells[source] :
            drain_free[source] ? (drain_free_cells[source] &&
            !(drain_free_answer[source] && own_hold)) : tail_free[source];
      end
    end
  end

endmodule
