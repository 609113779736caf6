module kntb_egress_mark
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,

  input logic [NUM_PORTS-1:0] purge_mark_pulse,
  input logic [NUM_PORTS-1:0] purge_mark_fence,
  input logic [NUM_PORTS-1:0] purge_mark_unavail,
  input kntb_seq_t [NUM_PORTS-1:0] order_mark_retired,
  input logic [NUM_PORTS-1:0] sched_mark_retire,
  input kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
  input logic [NUM_PORTS-1:0] ing_egr_contain_epoch,

  // completion head of every peer source
  input logic [NUM_PORTS-1:0] head_mark_valid,
  input logic [NUM_PORTS-1:0] head_mark_load,
  input logic [NUM_PORTS-1:0] head_mark_hold,
  input logic [NUM_PORTS-1:0] head_mark_empty,
  input logic [NUM_PORTS-1:0] cbuf_mark_nonempty,
  input kntb_desc_t [NUM_PORTS-1:0] head_mark_desc,
  input logic [NUM_PORTS-1:0] sched_mark_grant,
  input logic [NUM_PORTS-1:0] sched_mark_pop,
  input logic [NUM_PORTS-1:0] purge_mark_drain_pop,

  output logic [NUM_PORTS-1:0] mark_wait,
  output logic [NUM_PORTS-1:0] mark_convert,
  output logic [NUM_PORTS-1:0] mark_drop,
  output logic [NUM_PORTS-1:0] mark_reseg_marked,
  output logic [NUM_PORTS-1:0] mark_reseg_drop,
  output logic [NUM_PORTS-1:0] mark_reseg_armed,
  output logic [NUM_PORTS-1:0] egr_ctn_marks_held
);

  localparam int unsigned EPOCHS = 2;

  // one set of marks per epoch of every peer
  logic [NUM_PORTS-1:0][EPOCHS-1:0] mark_armed_q;
  kntb_seq_t [NUM_PORTS-1:0][EPOCHS-1:0] mark_retired_q;
  kntb_seq_t [NUM_PORTS-1:0][EPOCHS-1:0] mark_enq_q;
  logic [NUM_PORTS-1:0] nonempty_q;
  logic [NUM_PORTS-1:0] head_armed;
  logic [NUM_PORTS-1:0] drained;
  logic [NUM_PORTS-1:0] idle;
  logic [NUM_PORTS-1:0] marks_held_q;
  logic [NUM_PORTS-1:0] current_head;
  logic [NUM_PORTS-1:0] mark_hit_q;
  logic [NUM_PORTS-1:0] mark_stale_q;
  logic [NUM_PORTS-1:0] mark_error_q;
  logic [NUM_PORTS-1:0] mark_final_q;
  logic [NUM_PORTS-1:0] mark_answered_q;
  logic [NUM_PORTS-1:0] mark_sent_q;
  logic [NUM_PORTS-1:0] epoch_q;
  logic [NUM_PORTS-1:0] flagged;
  logic [NUM_PORTS-1:0] late;

  // reads already answered, by epoch and the tracker entry of their first sub-request
  logic [NUM_PORTS-1:0][EPOCHS-1:0][TRK_ENTRIES-1:0] answered_q;
  logic [NUM_PORTS-1:0] remember;
  logic [NUM_PORTS-1:0] forget;
  logic [NUM_PORTS-1:0] arm_head_epoch;
  logic [NUM_PORTS-1:0] answer_write_q;
  logic [NUM_PORTS-1:0] answer_value_q;
  logic [NUM_PORTS-1:0] answer_epoch_q;
  logic [NUM_PORTS-1:0][TRK_W-1:0] answer_index_q;
  logic [NUM_PORTS-1:0] answer_pending_hit;

  // stale completions of a fenced peer
  // The outstanding window of the peer is latched at its fence purge, with a
  // write granted in that cycle counted and before any purged write reaches
  // the retire count. It goes into the set of the epoch that the ingress of
  // the peer shows, and the set of the other epoch is left alone, because
  // completions queued before an earlier release can still wait behind slow
  // credits. A set is kept until the peer is available again and its
  // completion queue has been seen empty. The set of the older epoch also
  // ends when a completion of the current epoch reaches the head, because the
  // queue holds the epochs in order. A completion of the older epoch that is
  // queued after the release that ended it is checked without its set, so the
  // set also ends once the queue is seen empty, while the peer is still
  // contained.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_armed_q <= '0;
      mark_retired_q <= '0;
      mark_enq_q <= '0;
      nonempty_q <= '0;
      marks_held_q <= '0;
    end else begin
      nonempty_q <= cbuf_mark_nonempty;
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int epoch = 0; epoch < EPOCHS; epoch++) begin
          if (purge_mark_pulse[source] && purge_mark_fence[source] && (source != PORT) &&
              (ing_egr_contain_epoch[source] == 1'(epoch))) begin
            mark_armed_q[source][epoch] <= 1'b1;
            mark_retired_q[source][epoch] <=
                order_mark_retired[source] + SEQ_W'(sched_mark_retire[source]);
            mark_enq_q[source][epoch] <= ing_egr_posted_enq_seq[source];
          end else if (drained[source] || ((current_head[source] || idle[source]) &&
                                           (ing_egr_contain_epoch[source] != 1'(epoch)))) begin
            mark_armed_q[source][epoch] <= 1'b0;
          end
        end

        // the set that the next release of the peer would reuse
        marks_held_q[source] <= mark_armed_q[source][!ing_egr_contain_epoch[source]] ||
            late[source];
      end
    end
  end

  // previous peer epochs
  // The egress registers the epoch that comes from the peer's slice, so every decision here
  // takes it from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= ing_egr_contain_epoch;
    end
  end

  // A completion of the peer, a flagged one or an abort of its tracker walk among them, can
  // still be in the enqueue stages of the peer buffer when the peer is released and the set of
  // its epoch is disarmed. A head of an older epoch is therefore checked as if its set were still
  // armed, with the window and answered record of that epoch. Its epoch must differ from the
  // peer epoch both before and after the second register, so a head of a new epoch is never taken for
  // an old one.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      flagged[source] = head_mark_valid[source] && head_mark_desc[source].behind_fence_drop &&
          (source != PORT);
      late[source] = head_mark_valid[source] && (source != PORT) &&
          (head_mark_desc[source].contain_epoch != ing_egr_contain_epoch[source]) &&
          (head_mark_desc[source].contain_epoch != epoch_q[source]);
      mark_reseg_armed[source] = (|mark_armed_q[source]) || flagged[source] || late[source];
      head_armed[source] = mark_armed_q[source][head_mark_desc[source].contain_epoch] ||
          late[source];
      idle[source] = head_mark_empty[source] && !nonempty_q[source];
      drained[source] = !purge_mark_unavail[source] && idle[source];
      current_head[source] = head_mark_valid[source] &&
          (head_mark_desc[source].contain_epoch == ing_egr_contain_epoch[source]);
    end
  end

  // the mark is worked out from the registered head, so a new head, and
  // every head in the cycle after the latch, waits one cycle for it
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
        logic in_window;
        logic epoch;
        epoch = head_mark_desc[source].contain_epoch;
        payload_bytes = (BC_W + 2)'({length_dws(head_mark_desc[source].length), 2'b00}) -
            (BC_W + 2)'(head_mark_desc[source].lower_addr[1:0]);
        error = head_mark_desc[source].cpl_status != CPL_SC;
        in_window = stamp_unmet(head_mark_desc[source].stamp, mark_retired_q[source][epoch],
                                mark_enq_q[source][epoch]);
        mark_hit_q[source] <= head_armed[source] && (source != PORT) &&
            !head_mark_desc[source].order_free &&
            (in_window || head_mark_desc[source].behind_fence_drop);
        mark_stale_q[source] <= head_mark_load[source] ||
            (purge_mark_pulse[source] && purge_mark_fence[source]);
        mark_error_q[source] <= error;
        mark_final_q[source] <= error || !tlp_has_data(head_mark_desc[source].tlp_type) ||
            ((BC_W + 2)'(head_mark_desc[source].byte_count) <= payload_bytes);
        mark_answered_q[source] <= answer_pending_hit[source] ? answer_value_q[source] :
            answered_q[source][epoch][head_mark_desc[source].trk_first];
      end
    end
  end

  // The first marked completion of a read leaves as one completer abort, and
  // every later completion of that read is dropped, marked or not. A parked
  // completion of a later sub-request can carry a stamp older than the purged
  // write and follow the abort in the queue. A head that joins a held tail
  // takes the tail's byte count and lower address into its abort. Its joined
  // piece is never granted to the piece register, so the head leaves with a
  // drop and the tail becomes an orphan that the piece register frees with
  // its cells.
  // A completion that the ingress flagged behind a write dropped by the fence can reach the head
  // before the fence purge of its source arms the marks, and waits for them.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      mark_wait[source] = (mark_reseg_armed[source] && mark_stale_q[source] && !mark_sent_q[source])
          || (head_mark_valid[source] && head_mark_desc[source].behind_fence_drop &&
          !head_armed[source] && (source != PORT));
      mark_drop[source] = head_mark_valid[source] && (mark_sent_q[source] ||
          (head_armed[source] && !mark_stale_q[source] && mark_answered_q[source] &&
          !head_mark_hold[source]));
      mark_convert[source] = head_mark_valid[source] && head_armed[source] &&
          !mark_stale_q[source] && mark_hit_q[source] && !mark_answered_q[source] &&
          !mark_sent_q[source] && !mark_error_q[source];
      mark_reseg_marked[source] = head_armed[source] && !mark_stale_q[source] &&
          (mark_hit_q[source] || mark_answered_q[source]);
      mark_reseg_drop[source] = purge_mark_drain_pop[source] && mark_drop[source];
      remember[source] = sched_mark_grant[source] && mark_convert[source] && !mark_final_q[source];
      forget[source] = purge_mark_drain_pop[source] && mark_drop[source] &&
          mark_answered_q[source] && mark_final_q[source];
    end
  end

  assign egr_ctn_marks_held = marks_held_q;

  // answered record
  // A remember or forget is registered and written to its bit in the next cycle, so the grant
  // does not reach the 256 bits of every set. A head that reads the bit while the write waits
  // takes the registered value, and a fence purge that clears the set drops a write of its epoch.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      arm_head_epoch[source] = purge_mark_pulse[source] && purge_mark_fence[source] &&
          (ing_egr_contain_epoch[source] == head_mark_desc[source].contain_epoch);
      answer_pending_hit[source] = answer_write_q[source] &&
          (answer_epoch_q[source] == head_mark_desc[source].contain_epoch) &&
          (answer_index_q[source] == head_mark_desc[source].trk_first);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_sent_q <= '0;
      answer_write_q <= '0;
      answer_value_q <= '0;
      answer_epoch_q <= '0;
      answer_index_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (sched_mark_pop[source]) begin
          mark_sent_q[source] <= 1'b0;
        end else if (sched_mark_grant[source] && mark_convert[source]) begin
          mark_sent_q[source] <= 1'b1;
        end

        answer_write_q[source] <= (remember[source] || forget[source]) && !arm_head_epoch[source];
        if (remember[source] || forget[source]) begin
          answer_value_q[source] <= remember[source];
          answer_epoch_q[source] <= head_mark_desc[source].contain_epoch;
          answer_index_q[source] <= head_mark_desc[source].trk_first;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int epoch = 0; epoch < EPOCHS; epoch++) begin
          if (purge_mark_pulse[source] && purge_mark_fence[source] &&
              (ing_egr_contain_epoch[source] == 1'(epoch))) begin
            answered_q[source][epoch] <= '0;
          end else if (answer_write_q[source] && (answer_epoch_q[source] == 1'(epoch))) begin
            answered_q[source][epoch][answer_index_q[source]] <= answer_value_q[source];
          end
        end
      end
    end
  end

endmodule
