module kntb_egress_heads
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_heads_max_payload,
  input logic [2:0] ctl_heads_max_read,
  input logic ctl_heads_rcb_128,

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

  // scheduler, purge and issue stage
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_heads_pop,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_heads_advance,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_heads_grant,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_heads_flush,
  input logic [NUM_PORTS-1:0] purge_heads_tail_free,
  input logic [NUM_PORTS-1:0] purge_heads_marked,
  input logic [NUM_PORTS-1:0] purge_heads_drop,
  input logic [NUM_PORTS-1:0] purge_heads_armed,
  input logic [NUM_PORTS-1:0] stale_heads_drop,
  input logic [NUM_PORTS-1:0] stale_heads_reseg_drop,
  input logic [NUM_PORTS-1:0] issue_heads_part_busy,

  // prefetched heads
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_valid,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_class_empty,
  output kntb_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_desc,
  output kntb_desc_idx_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_idx,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_load,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_valid_next,
  output kntb_head_select_e [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_select,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_W-1:0] heads_stamp,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_order_free,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_W-1:0] heads_second_stamp,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_second_order_free,
  output logic [NUM_PORTS-1:0][SEQ_W-1:0] heads_return_stamp,
  output logic [NUM_PORTS-1:0] heads_return_order_free,

  // current piece of every head
  output kntb_reseg_piece_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_piece,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DATA_NEED_W-1:0] heads_data_need,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COST_W-1:0] heads_cost,
  output kntb_read_span_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_read_span,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_hold,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_absorb,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_tail_free_valid,
  output kntb_desc_idx_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_tail_free_idx,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] heads_tail_held
);

  kntb_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_next;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_valid;
  kntb_head_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_head;

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    if (source != PORT) begin : g_peer
      kntb_egress_prefetch u_prefetch (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .ctl_prefetch_max_payload(ctl_heads_max_payload),
        .egr_cbuf_pop_valid      (egr_cbuf_pop_valid[source]),
        .egr_cbuf_pop_class      (egr_cbuf_pop_class[source]),
        .cbuf_egr_pop_credit     (cbuf_egr_pop_credit[source]),
        .cbuf_egr_voq_nonempty   (cbuf_egr_voq_nonempty[source]),
        .cbuf_egr_desc_valid     (cbuf_egr_desc_valid[source]),
        .cbuf_egr_desc_empty     (cbuf_egr_desc_empty[source]),
        .cbuf_egr_desc_class     (cbuf_egr_desc_class[source]),
        .cbuf_egr_desc_idx       (cbuf_egr_desc_idx[source]),
        .cbuf_egr_desc           (cbuf_egr_desc[source]),
        .sched_prefetch_pop      (sched_heads_pop[source]),
        .prefetch_head_valid     (heads_valid[source]),
        .prefetch_class_empty    (heads_class_empty[source]),
        .prefetch_head_desc      (heads_desc[source]),
        .prefetch_head_idx       (heads_idx[source]),
        .prefetch_head_load      (heads_load[source]),
        .prefetch_head_valid_next(heads_valid_next[source]),
        .prefetch_head_next      (head_next[source]),
        .prefetch_head_select    (heads_select[source]),
        .prefetch_head_stamp     (heads_stamp[source]),
        .prefetch_head_free      (heads_order_free[source]),
        .prefetch_second_stamp   (heads_second_stamp[source]),
        .prefetch_second_free    (heads_second_order_free[source]),
        .prefetch_second_valid   (second_valid[source]),
        .prefetch_second         (second_head[source]),
        .prefetch_return_stamp   (heads_return_stamp[source]),
        .prefetch_return_free    (heads_return_order_free[source])
      );

      for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
        kntb_reseg_piece #(
            .CLASS(kntb_class_e'(cls))
        ) u_piece (
          .clk                  (clk),
          .rst_n                (rst_n),
          .ctl_reseg_max_payload(ctl_heads_max_payload),
          .ctl_reseg_max_read   (ctl_heads_max_read),
          .ctl_reseg_rcb_128    (ctl_heads_rcb_128),
          .prefetch_reseg_load  (heads_load[source][cls]),
          .prefetch_reseg_head  (head_next[source][cls]),
          .sched_reseg_advance  (sched_heads_advance[source][cls]),
          .sched_reseg_grant    (sched_heads_grant[source][cls]),
          .sched_reseg_flush    (purge_heads_flush[source][cls]),
          .sched_reseg_tail_taken(purge_heads_tail_free[source]),
          .sched_reseg_marked   ((cls == int'(CLS_CPL)) &&
                                 (purge_heads_marked[source] || stale_heads_drop[source])),
          .sched_reseg_drop     ((cls == int'(CLS_CPL)) &&
                                 (purge_heads_drop[source] || stale_heads_reseg_drop[source])),
          .sched_reseg_armed    ((cls != int'(CLS_CPL)) || purge_heads_armed[source]),
          .issue_reseg_part_busy(issue_heads_part_busy[source]),
          .prefetch_reseg_second_valid(second_valid[source][cls]),
          .prefetch_reseg_second(second_head[source][cls]),
          .reseg_piece          (heads_piece[source][cls]),
          .reseg_data_need      (heads_data_need[source][cls]),
          .reseg_cost           (heads_cost[source][cls]),
          .reseg_read_span      (heads_read_span[source][cls]),
          .reseg_hold           (heads_hold[source][cls]),
          .reseg_pop            (heads_absorb[source][cls]),
          .reseg_tail_free_valid(heads_tail_free_valid[source][cls]),
          .reseg_tail_free_idx  (heads_tail_free_idx[source][cls]),
          .reseg_tail_held      (heads_tail_held[source][cls])
        );
      end
    end else begin : g_internal
      // the internal source leaves no tail
      logic unused_inputs;
      assign unused_inputs = ^{cbuf_egr_voq_nonempty[source],
                               cbuf_egr_pop_credit[source],
                               cbuf_egr_desc_valid[source],
                               cbuf_egr_desc_empty[source],
                               cbuf_egr_desc_class[source],
                               cbuf_egr_desc_idx[source],
                               cbuf_egr_desc[source],
                               sched_heads_pop[source],
                               sched_heads_advance[source],
                               sched_heads_grant[source],
                               purge_heads_flush[source],
                               purge_heads_tail_free[source],
                               purge_heads_marked[source],
                               purge_heads_drop[source],
                               purge_heads_armed[source],
                               stale_heads_drop[source],
                               stale_heads_reseg_drop[source],
                               issue_heads_part_busy[source],
                               head_next[source],
                               second_valid[source],
                               second_head[source]};
      assign egr_cbuf_pop_valid[source] = 1'b0;
      assign egr_cbuf_pop_class[source] = CLS_P;
      assign heads_valid[source] = '0;
      assign heads_class_empty[source] = '1;
      assign heads_desc[source] = '0;
      assign heads_idx[source] = '0;
      assign heads_load[source] = '0;
      assign heads_valid_next[source] = '0;
      assign head_next[source] = '0;
      assign heads_select[source] = {NUM_CLASSES{HEAD_KEEP}};
      assign heads_stamp[source] = '0;
      assign heads_order_free[source] = '0;
      assign heads_second_stamp[source] = '0;
      assign heads_second_order_free[source] = '0;
      assign second_valid[source] = '0;
      assign second_head[source] = '0;
      assign heads_return_stamp[source] = '0;
      assign heads_return_order_free[source] = '0;
      assign heads_piece[source] = '0;
      assign heads_data_need[source] = '0;
      assign heads_cost[source] = '0;
      assign heads_read_span[source] = '0;
      assign heads_hold[source] = '0;
      assign heads_absorb[source] = '0;
      assign heads_tail_free_valid[source] = '0;
      assign heads_tail_free_idx[source] = '0;
      assign heads_tail_held[source] = '0;
    end
  end

endmodule
