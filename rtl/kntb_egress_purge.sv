module kntb_egress_purge
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,

  input logic [NUM_PORTS-1:0] ctn_egr_unavail,
  input logic [NUM_PORTS-1:0] ctn_egr_purge,
  input logic [NUM_PORTS-1:0] ctn_egr_purge_fence,
  output logic [NUM_PORTS-1:0] egr_ctn_purge_done,
  output logic [NUM_PORTS-1:0] purge_unavail,
  output logic purge_own_hold,

  // heads of the peer sources
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_valid,
  input kntb_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_desc,
  input kntb_desc_idx_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_idx,
  input kntb_reseg_piece_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_piece,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_empty,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_tail_held,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_tail_free_valid,
  input kntb_desc_idx_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_tail_free_idx,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_load,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_purge_hold,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_purge_grant,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_purge_advance,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_purge_pop,

  // completions stamped behind the purged writes of a fenced peer
  input kntb_seq_t [NUM_PORTS-1:0] order_purge_retired,
  input logic [NUM_PORTS-1:0] sched_purge_retire,
  input kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
  input logic [NUM_PORTS-1:0] ing_egr_contain_epoch,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
  output logic [NUM_PORTS-1:0] purge_mark_wait,
  output logic [NUM_PORTS-1:0] purge_mark_convert,
  output logic [NUM_PORTS-1:0] purge_mark_reseg_marked,
  output logic [NUM_PORTS-1:0] purge_mark_reseg_drop,
  output logic [NUM_PORTS-1:0] purge_mark_reseg_armed,
  output logic [NUM_PORTS-1:0] egr_ctn_marks_held,
  input logic [NUM_PORTS-1:0] stale_purge_drop,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_drain,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_flush,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_drain_pop,
  output logic [NUM_PORTS-1:0] purge_tail_free,

  // tracker cancel of a split read
  input logic [TRK_W-1:0] trk_purge_free_index,
  input logic trk_egr_cancel_valid,
  input kntb_port_t trk_egr_cancel_source,
  input logic [TRK_W-1:0] trk_egr_cancel_index,
  output logic [NUM_PORTS-1:0] purge_cancel_drop,

  // rest of a partly granted head, read by the data side and never sent
  input logic issue_purge_ready,
  output logic purge_discard_valid,
  output kntb_port_t purge_discard_source,
  output kntb_class_e purge_discard_class,
  output kntb_desc_t purge_discard_desc,
  output kntb_desc_idx_t purge_discard_idx,
  output kntb_reseg_piece_t purge_discard_piece,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_discard_pop,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] purge_discard_advance,

  // buffer frees
  input logic [NUM_PORTS-1:0] xmit_purge_free_valid,
  input kntb_desc_idx_t [NUM_PORTS-1:0] xmit_purge_free_idx,
  input logic [NUM_PORTS-1:0] xmit_purge_free_answer,
  input logic [NUM_PORTS-1:0] xmit_purge_free_cells,
  input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] xmit_purge_free_lead,
  output logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
  output kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
  output logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
  output logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
  output logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead
);

  localparam int unsigned PURGE_WAIT = 4;
  localparam int unsigned PURGE_WAIT_W = $clog2(PURGE_WAIT + 1);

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
  logic [NUM_PORTS-1:0][1:0] purge_owed_q;
  logic [NUM_PORTS-1:0] purge_repeat;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] flush;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drain;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drain_pop;
  logic [NUM_PORTS-1:0] drain_free;
  kntb_desc_idx_t [NUM_PORTS-1:0] drain_free_idx;
  logic [NUM_PORTS-1:0] drain_free_answer;
  logic [NUM_PORTS-1:0] drain_free_cells;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] piece_sent_q;
  logic [NUM_PORTS-1:0] tail_free;
  logic [NUM_PORTS-1:0] mark_drop;

  logic [NUM_PORTS-1:0] discard_take;
  kntb_class_e [NUM_PORTS-1:0] discard_class;
  logic discard_valid_q;
  kntb_port_t discard_source_q;
  kntb_class_e discard_class_q;
  logic discard_end;
  kntb_desc_idx_t discard_idx;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] discard_pop;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] discard_advance;

  logic cancel_valid_q;
  kntb_port_t cancel_source_q;
  logic [TRK_W-1:0] cancel_index_q;
  logic [NUM_PORTS-1:0][TRK_W-1:0] first_index_q;
  logic [NUM_PORTS-1:0] cancel_match;
  logic [NUM_PORTS-1:0] cancel_hold_q;
  logic [NUM_PORTS-1:0] cancel_drop;

  // A read of a source that is unavailable is freed without an answer. A
  // fenced host has been reset, and a blocked host gets no part of its reads
  // issued before the block.
  logic [NUM_PORTS-1:0] source_gone;
  assign source_gone = unavail_q | purge_active_q | purge_q;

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

  assign purge_unavail = unavail_q;
  assign purge_own_hold = purge_active_q[PORT];

  // heads each purge covers
  // A purge of this port drops the heads of every source. A purge of a peer
  // drops its reads, and a fence purge its posted writes as well. Its
  // completions stay. Covered heads are dropped until the port is available
  // again, so a late descriptor is freed rather than sent. Open purges of
  // several ports cover the union of their heads.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          purge_cover[port][source][cls] = (source != PORT) &&
              ((port == PORT) || ((source == port) && ((cls == int'(CLS_NP)) ||
              (purge_fence_held_q[port] && (cls == int'(CLS_P))))));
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
      drain[port][CLS_CPL] = drain[port][CLS_CPL] | mark_drop[port] | stale_purge_drop[port];
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_clear[port] = !discard_valid_q;
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (purge_cover[port][source][cls] &&
              (!head_purge_empty[source][cls] || head_purge_tail_held[source][cls])) begin
            purge_clear[port] = 1'b0;
          end
        end
      end
      purge_finish[port] = purge_busy_q[port] && (purge_wait_q[port] == '0) && purge_clear[port];
    end
  end

  assign purge_drain = drain;
  assign purge_flush = flush;
  assign purge_drain_pop = drain_pop;
  assign purge_cancel_drop = cancel_drop;

  // rest of a partly granted head
  // Its remaining pieces go to the data side one per cycle, cut as they
  // would have been sent, and are removed at the transmit port. A completion
  // that keeps its cells for a tail goes as one piece without data that
  // frees its descriptor with every cell once the reads of its granted
  // pieces are done.
  always_comb begin
    kntb_desc_t desc;
    kntb_reseg_piece_t piece;
    desc = '0;
    piece = '0;
    discard_idx = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if ((discard_source_q == kntb_port_t'(source)) && (discard_class_q == kntb_class_e'(cls))) begin
          desc = head_purge_desc[source][cls];
          piece = head_purge_piece[source][cls];
          discard_idx = head_purge_idx[source][cls];
        end
      end
    end
    if ((discard_class_q == CLS_CPL) && piece.desc_keep) begin
      desc.tlp_type = TLP_CPL;
      piece.dws = '0;
      piece.cells = '0;
      piece.num_cells = '0;
      piece.first_dw = '0;
      piece.last = 1'b0;
      piece.desc_keep = 1'b0;
      piece.join_cells = '0;
      piece.join_dws = '0;
      piece.join_free = 1'b1;
      piece.join_desc_idx = discard_idx;
      piece.join_poisoned = 1'b0;
      discard_end = 1'b1;
    end else begin
      discard_end = piece.last;
    end
    purge_discard_desc = desc;
    purge_discard_piece = piece;
  end

  always_comb begin
    discard_pop = '0;
    discard_advance = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (discard_valid_q && issue_purge_ready && (discard_source_q == kntb_port_t'(source)) &&
            (discard_class_q == kntb_class_e'(cls))) begin
          discard_pop[source][cls] = discard_end;
          discard_advance[source][cls] = !discard_end;
        end
      end
    end
  end

  assign purge_discard_valid = discard_valid_q;
  assign purge_discard_source = discard_source_q;
  assign purge_discard_class = discard_class_q;
  assign purge_discard_idx = discard_idx;
  assign purge_discard_pop = discard_pop;
  assign purge_discard_advance = discard_advance;

  // heads dropped
  // One covered head per source is dropped per cycle. A read whose first
  // sub-request has left is freed without an answer, because the tracker
  // answers it. A head with data of which no piece was granted is freed with
  // its cells. A head with pieces granted sends its rest to the data side,
  // one such head at a time.
  always_comb begin
    logic taken;
    drain_pop = '0;
    drain_free = '0;
    drain_free_idx = '0;
    drain_free_answer = '0;
    drain_free_cells = '0;
    discard_take = '0;
    taken = discard_valid_q;
    for (int source = 0; source < NUM_PORTS; source++) begin
      logic found;
      logic partial;
      logic [NUM_CLASSES-1:0] pick;
      kntb_desc_idx_t idx;
      logic answer;
      logic cells;
      found = 1'b0;
      partial = 1'b0;
      pick = '0;
      idx = '0;
      answer = 1'b0;
      cells = 1'b0;
      discard_class[source] = CLS_P;
      for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
        if ((drain[source][cls] || ((cls == int'(CLS_NP)) && cancel_drop[source])) &&
            head_purge_valid[source][cls]) begin
          found = 1'b1;
          pick = NUM_CLASSES'(1) << cls;
          discard_class[source] = kntb_class_e'(cls);
          cells = tlp_has_data(head_purge_desc[source][cls].tlp_type);
          partial = piece_sent_q[source][cls] && cells;
          idx = head_purge_idx[source][cls];
          answer = (cls == int'(CLS_NP)) && head_purge_piece[source][cls].chain_first &&
              !source_gone[source];
        end
      end

      if (found && partial && !taken) begin
        taken = 1'b1;
        discard_take[source] = 1'b1;
      end else if (found && !partial && !xmit_purge_free_valid[source]) begin
        drain_pop[source] = pick;
        drain_free[source] = 1'b1;
        drain_free_idx[source] = idx;
        drain_free_answer[source] = answer;
        drain_free_cells[source] = cells;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_valid_q <= 1'b0;
      discard_source_q <= '0;
      discard_class_q <= CLS_P;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (discard_take[source]) begin
          discard_valid_q <= 1'b1;
          discard_source_q <= kntb_port_t'(source);
          discard_class_q <= discard_class[source];
        end
      end
      if (discard_valid_q && issue_purge_ready && discard_end) begin
        discard_valid_q <= 1'b0;
      end
    end
  end

  // done per port
  // A fence pulse that arrives while the block purge of its port is open
  // restarts it, and both pulses are answered when it finishes.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_repeat[port] = !purge_q[port] && !purge_busy_q[port] &&
          purge_owed_q[port] != {1'b0, egr_ctn_purge_done[port]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_busy_q <= '0;
      purge_fence_held_q <= '0;
      purge_wait_q <= '0;
      purge_owed_q <= '0;
      egr_ctn_purge_done <= '0;
      purge_active_q <= '0;
    end else begin
      egr_ctn_purge_done <= purge_finish | purge_repeat;
      for (int port = 0; port < NUM_PORTS; port++) begin
        purge_owed_q[port] <= purge_owed_q[port] + 2'(purge_q[port]) - 2'(egr_ctn_purge_done[port]);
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

  logic [NUM_PORTS-1:0] cpl_valid;
  logic [NUM_PORTS-1:0] cpl_load;
  logic [NUM_PORTS-1:0] cpl_hold;
  logic [NUM_PORTS-1:0] cpl_empty;
  logic [NUM_PORTS-1:0] cpl_nonempty;
  kntb_desc_t [NUM_PORTS-1:0] cpl_desc;
  logic [NUM_PORTS-1:0] cpl_grant;
  logic [NUM_PORTS-1:0] cpl_pop;
  logic [NUM_PORTS-1:0] cpl_drain_pop;

  // completion heads of a fenced peer
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      cpl_valid[source] = head_purge_valid[source][CLS_CPL];
      cpl_load[source] = head_purge_load[source][CLS_CPL];
      cpl_hold[source] = head_purge_hold[source][CLS_CPL];
      cpl_empty[source] = head_purge_empty[source][CLS_CPL];
      cpl_nonempty[source] = cbuf_egr_voq_nonempty[source][CLS_CPL];
      cpl_desc[source] = head_purge_desc[source][CLS_CPL];
      cpl_grant[source] = sched_purge_grant[source][CLS_CPL];
      cpl_pop[source] = sched_purge_pop[source][CLS_CPL];
      cpl_drain_pop[source] = drain_pop[source][CLS_CPL];
    end
  end

  kntb_egress_mark #(
      .PORT(PORT)
  ) u_mark (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .purge_mark_pulse      (purge_q),
    .purge_mark_fence      (purge_fence_q),
    .purge_mark_unavail    (unavail_q),
    .order_mark_retired    (order_purge_retired),
    .sched_mark_retire     (sched_purge_retire),
    .ing_egr_posted_enq_seq(ing_egr_posted_enq_seq),
    .ing_egr_contain_epoch (ing_egr_contain_epoch),
    .head_mark_valid       (cpl_valid),
    .head_mark_load        (cpl_load),
    .head_mark_hold        (cpl_hold),
    .head_mark_empty       (cpl_empty),
    .cbuf_mark_nonempty    (cpl_nonempty),
    .head_mark_desc        (cpl_desc),
    .sched_mark_grant      (cpl_grant),
    .sched_mark_pop        (cpl_pop),
    .purge_mark_drain_pop  (cpl_drain_pop),
    .mark_wait             (purge_mark_wait),
    .mark_convert          (purge_mark_convert),
    .mark_drop             (mark_drop),
    .mark_reseg_marked     (purge_mark_reseg_marked),
    .mark_reseg_drop       (purge_mark_reseg_drop),
    .mark_reseg_armed      (purge_mark_reseg_armed),
    .egr_ctn_marks_held    (egr_ctn_marks_held)
  );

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
        if (sched_purge_grant[source][CLS_NP] && head_purge_piece[source][CLS_NP].chain_first) begin
          first_index_q[source] <= trk_purge_free_index;
        end
        cancel_hold_q[source] <= cancel_drop[source] && !drain_pop[source][CLS_NP];
      end
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      cancel_match[source] = cancel_valid_q && (cancel_source_q == kntb_port_t'(source)) &&
          (source != PORT) && head_purge_valid[source][CLS_NP] &&
          !head_purge_piece[source][CLS_NP].chain_first &&
          (first_index_q[source] == cancel_index_q);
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
          if (sched_purge_pop[source][cls]) begin
            piece_sent_q[source][cls] <= 1'b0;
          end else if (sched_purge_advance[source][cls]) begin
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
      tail_free[source] = head_purge_tail_free_valid[source][CLS_CPL] &&
          !xmit_purge_free_valid[source] && !drain_free[source];
    end
  end

  assign purge_tail_free = tail_free;

  // buffer frees from the data side and the purge, merged into one flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cbuf_free_valid <= '0;
      egr_cbuf_free_idx <= '0;
      egr_cbuf_free_answer <= '0;
      egr_cbuf_free_cells <= '0;
      egr_cbuf_free_lead <= '0;
    end else begin
      egr_cbuf_free_valid <= xmit_purge_free_valid | drain_free | tail_free;
      for (int source = 0; source < NUM_PORTS; source++) begin
        egr_cbuf_free_idx[source] <= xmit_purge_free_valid[source] ? xmit_purge_free_idx[source] :
            drain_free[source] ? drain_free_idx[source] : head_purge_tail_free_idx[source][CLS_CPL];
        egr_cbuf_free_answer[source] <= xmit_purge_free_valid[source] ?
            xmit_purge_free_answer[source] : (drain_free_answer[source] && purge_own_hold);
        egr_cbuf_free_cells[source] <= xmit_purge_free_valid[source] ?
            xmit_purge_free_cells[source] : drain_free[source] ? (drain_free_cells[source] &&
            !(drain_free_answer[source] && purge_own_hold)) : tail_free[source];
        egr_cbuf_free_lead[source] <= xmit_purge_free_valid[source] ? xmit_purge_free_lead[source] :
            '0;
      end
    end
  end

endmodule
