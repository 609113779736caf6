module kntb_tracker_props
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned RESERVED = TRK_RESERVED_PER_SOURCE,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1),
    localparam int unsigned JOB_W = $clog2(TRK_JOB_DEPTH),
    localparam int unsigned CREDIT_W = $clog2(TRK_OP_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] trk_egr_avail,
    input kntb_trk_tag_t trk_egr_free_tag,
    input logic egr_trk_alloc_valid,
    input logic alloc_valid_q,
    input kntb_trk_tag_t alloc_tag_q,
    input logic uncharge_valid_q,
    input kntb_port_t uncharge_source_q,
    input kntb_trk_status_t status_q[ENTRIES],
    input kntb_trk_tag_t free_fifo_q[ENTRIES],
    input logic [INDEX_W:0] free_rd_ptr_q,
    input logic [INDEX_W:0] free_wr_ptr_q,
    input logic [COUNT_W-1:0] source_used_q[NUM_PORTS],
    input logic [COUNT_W-1:0] shared_used_q,
    input logic [NUM_PORTS-1:0] tail_sources_q,
    input logic [COUNT_W-1:0] tail_cap_q,
    input logic [COUNT_W-1:0] tail_used_q,
    input logic [JOB_W:0] job_count,
    input logic [CREDIT_W-1:0] op_credits_q,
    input logic engine_emit,
    input logic engine_synth,
    input kntb_port_t engine_synth_source,
    input logic [NUM_PORTS-1:0] room_q,
    input logic [TRK_SYNTH_W-1:0] synth_used_q[NUM_PORTS],
    input logic sweep_release,
    input logic late_release_l1,
    input logic quarantine_l1,
    input logic l1_release_valid,
    input logic lookup_valid_l1,
    input logic [INDEX_W-1:0] index_l1,
    input kntb_trk_status_t status_l1,
    input logic [INDEX_W-1:0] entry_first_q[ENTRIES],
    input logic retain,
    input logic end_valid_q,
    input logic stage_valid_q,
    input logic [INDEX_W-1:0] stage_index_q,
    input logic stage_uncharge_valid_q,
    input kntb_port_t stage_uncharge_source_q,
    input logic [ENTRIES-1:0] ending,
    input logic push_valid_q,
    input logic retain_q,
    input logic [INDEX_W-1:0] push_index_q,
    input logic [$clog2(TRK_RETURN_DEPTH+1)-1:0] return_count_q,
    input logic [ENTRIES-1:0] return_listed,
    input logic [ENTRIES-1:0] retain_charged_q,
    input logic [TRK_W:0] end_uncharge_q[NUM_PORTS],
    input logic [TRK_LIVE_W-1:0] live_q[ENTRIES],
    input logic [ENTRIES-1:0] live_pending,
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [INDEX_W-1:0] open_first_q[NUM_PORTS],
    input logic alloc_links,
    input logic [INDEX_W-1:0] link_index
);

  localparam int unsigned SHARED = ENTRIES - (NUM_PORTS - 1) * RESERVED;
  localparam int unsigned RETURN_DEPTH = (ENTRIES < TRK_RETURN_DEPTH) ? ENTRIES : TRK_RETURN_DEPTH;

  // bookkeeping recomputed from the entries
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  logic [INDEX_W:0] free_span;
  count_t free_count;
  count_t held_count;
  count_t expected_shared;
  count_t active_by[NUM_PORTS];
  count_t listed[ENTRIES];
  index_t slot_index;
  logic free_generations_ok;
  logic held_generations_ok;
  logic settled_q;

  // built-completion descriptors in use toward every requester
  logic [TRK_SYNTH_W+1:0] synth_total;

  always_comb begin
    synth_total = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      synth_total = synth_total + (TRK_SYNTH_W + 2)'(synth_used_q[port]);
    end
  end

  // chains being issued hold their first entry
  logic [ENTRIES-1:0] open_held;

  always_comb begin
    open_held = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (open_chain[source]) open_held[open_first_q[source]] = 1'b1;
    end
  end

  always_comb begin
    free_span = free_wr_ptr_q - free_rd_ptr_q;
    free_count = count_t'(free_span);
    held_count = '0;
    expected_shared = '0;
    slot_index = '0;
    free_generations_ok = 1'b1;
    held_generations_ok = 1'b1;
    for (int source = 0; source < NUM_PORTS; source++) active_by[source] = '0;
    for (int entry = 0; entry < ENTRIES; entry++) listed[entry] = '0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      slot_index = free_rd_ptr_q[INDEX_W-1:0] + index_t'(slot);
      if (count_t'(slot) < free_count) begin
        listed[free_fifo_q[slot_index].index[INDEX_W-1:0]] += 1'b1;
        if (free_fifo_q[slot_index].generation == '0) begin
          free_generations_ok = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (status_q[entry].state != TRK_FREE) begin
        held_count += 1'b1;
        if (status_q[entry].generation == '0) held_generations_ok = 1'b0;
      end
      if (status_q[entry].state inside {TRK_ACTIVE, TRK_QUARANTINE} ||
          (status_q[entry].state == TRK_RETAIN && retain_charged_q[entry])) begin
        active_by[status_q[entry].source] += 1'b1;
      end
    end
    // an entry that became free in the cycle before is still counted, and so is a returned
    // first entry whose uncharge waits
    if (uncharge_valid_q) active_by[uncharge_source_q] += 1'b1;
    if (stage_uncharge_valid_q) active_by[stage_uncharge_source_q] += 1'b1;
    if (retain_q && retain_charged_q[push_index_q]) begin
      active_by[status_q[push_index_q].source] += 1'b1;
    end
    for (int source = 0; source < NUM_PORTS; source++) begin
      active_by[source] += count_t'(end_uncharge_q[source]);
    end
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (active_by[source] > count_t'(RESERVED)) begin
        expected_shared += active_by[source] - count_t'(RESERVED);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // the tail cap is checked once its sources and value have held for two cycles
  logic [NUM_PORTS-1:0] tail_sources_last_q;
  logic [COUNT_W-1:0] tail_cap_last_q;
  logic tail_same;
  logic tail_same_q;
  logic tail_steady;
  logic [COUNT_W:0] tail_sum;
  logic tail_matched;
  logic tail_matched_q;

  // The flags are set from the count of the cycle before, so the rule holds once the count
  // matched twice.
  assign tail_matched = tail_sum == (COUNT_W + 1)'(tail_used_q);

  assign tail_same = tail_sources_q == tail_sources_last_q && tail_cap_q == tail_cap_last_q;
  assign tail_steady = tail_same && tail_same_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_sources_last_q <= '0;
      tail_cap_last_q <= '0;
      tail_same_q <= 1'b0;
      tail_matched_q <= 1'b0;
    end else begin
      tail_sources_last_q <= tail_sources_q;
      tail_cap_last_q <= tail_cap_q;
      tail_same_q <= tail_same;
      tail_matched_q <= tail_matched;
    end
  end

  always_comb begin
    tail_sum = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (tail_sources_q[source]) tail_sum += (COUNT_W + 1)'(source_used_q[source]);
    end
  end

  // quarantine ends and reuse of the entry, for the cover run
  kntb_trk_state_e state_before_q;
  logic quarantined_q;
  logic refused_q;
  index_t refused_index_q;
  logic refused_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before_q <= TRK_FREE;
      quarantined_q <= 1'b0;
      refused_q <= 1'b0;
      refused_index_q <= '0;
      refused_seen_q <= 1'b0;
    end else begin
      state_before_q <= status_q[0].state;
      quarantined_q <= quarantined_q || status_q[0].state == TRK_QUARANTINE;
      refused_q <= quarantine_l1;
      refused_index_q <= index_l1;
      refused_seen_q <= refused_seen_q || quarantine_l1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (state_before_q == TRK_QUARANTINE && status_q[0].state == TRK_FREE);
      cover (quarantined_q && egr_trk_alloc_valid && trk_egr_free_tag.index == '0);
      cover (sweep_release);
      cover (late_release_l1);
      cover (quarantine_l1);
      cover (refused_seen_q && late_release_l1);
      cover (retain);
      cover (end_valid_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      // the lookup's copy of its entry, read a cycle early
      if (lookup_valid_l1) begin
        assert (status_l1 == status_q[index_l1]);
      end

      // a malformed completion keeps its entry out of the free list while bytes are due
      if (quarantine_l1) begin
        assert (!l1_release_valid);
      end
      if (refused_q) begin
        assert (status_q[refused_index_q].state == TRK_QUARANTINE);
        assert (status_q[refused_index_q].remaining != '0);
      end

      // no entry allocated twice, none offered while the free list is empty
      if (egr_trk_alloc_valid) begin
        assert (status_q[trk_egr_free_tag.index[INDEX_W-1:0]].state == TRK_FREE);
      end
      if (|trk_egr_avail) begin
        assert (free_count != '0);
      end

      // no entry lost or listed twice, whether active, quarantined, held, returning or free
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (listed[entry] + count_t'(status_q[entry].state != TRK_FREE) +
            count_t'(alloc_valid_q && alloc_tag_q.index[INDEX_W-1:0] == index_t'(entry)) +
            count_t'((push_valid_q || retain_q) && push_index_q == index_t'(entry)) +
            count_t'(stage_valid_q && stage_index_q == index_t'(entry)) == count_t'(1));
        // a held first entry belongs to a live read or waits in the return queue
        if (status_q[entry].state == TRK_RETAIN) begin
          assert (live_q[entry] != '0 || live_pending[entry] || open_held[entry] || ending[entry] ||
              return_listed[entry]);
        end
        if (return_listed[entry]) begin
          assert (status_q[entry].state == TRK_RETAIN);
        end
        assert (status_q[entry].state inside {TRK_FREE, TRK_ACTIVE, TRK_QUARANTINE, TRK_RETAIN});
        if (status_q[entry].state == TRK_RETAIN) begin
          assert (status_q[entry].held == '0);
        end
        // the first entry of a read is not free while a later entry of the read is active
        if (status_q[entry].state == TRK_ACTIVE) begin
          assert (status_q[entry_first_q[entry]].state != TRK_FREE ||
              (retain_q && push_index_q == entry_first_q[entry]) ||
              (stage_valid_q && stage_index_q == entry_first_q[entry]));
        end
        if (status_q[entry].state == TRK_FREE) begin
          assert (status_q[entry].held == '0);
        end
        if (status_q[entry].state == TRK_QUARANTINE) begin
          assert (!status_q[entry].head);
        end
        // a later sub-request stays alive and is never a head while an earlier one is active
        if (status_q[entry].state == TRK_ACTIVE && status_q[entry].has_successor) begin
          assert (status_q[status_q[entry].successor[INDEX_W-1:0]].state != TRK_FREE);
          assert (!status_q[status_q[entry].successor[INDEX_W-1:0]].head);
        end
      end
      assert (free_count + held_count + count_t'(alloc_valid_q) +
          count_t'(push_valid_q || retain_q) + count_t'(stage_valid_q) == count_t'(ENTRIES));
      assert (return_count_q <= ($clog2(TRK_RETURN_DEPTH + 1))'(RETURN_DEPTH));

      // generation never 00
      assert (free_generations_ok && held_generations_ok);
      if (free_count != '0) begin
        assert (trk_egr_free_tag.generation != '0);
      end

      // reservations count active entries, quarantine is charged to no source
      for (int source = 0; source < NUM_PORTS; source++) begin
        assert (source_used_q[source] == active_by[source]);
        if (settled_q && tail_steady && tail_matched && tail_matched_q) begin
          assert (trk_egr_avail[source] == (source != PORT && free_count != '0 &&
              (source_used_q[source] + count_t'(alloc_valid_q) < count_t'(RESERVED) ||
               shared_used_q + count_t'(alloc_valid_q) < count_t'(SHARED)) &&
              (!tail_sources_q[source] ||
               tail_sum + (COUNT_W + 1)'(alloc_valid_q) < (COUNT_W + 1)'(tail_cap_q))));
        end
        if (settled_q && tail_steady && trk_egr_avail[source]) begin
          assert (!tail_sources_q[source] ||
              tail_sum + (COUNT_W + 1)'(alloc_valid_q) < (COUNT_W + 1)'(tail_cap_q));
        end
        if (!settled_q) begin
          assert (!trk_egr_avail[source]);
        end
      end
      assert (active_by[PORT] == '0);

      if (tail_steady) begin
        assert (tail_sum == (COUNT_W + 1)'(tail_used_q));
      end
      assert (tail_cap_q != '0);
      assert (shared_used_q == expected_shared && expected_shared <= count_t'(SHARED));

      // a read is cancelled before a walk puts any of it in quarantine
      if (alloc_links) begin
        assert (status_q[link_index].state != TRK_QUARANTINE);
      end

      // operations within their credits, jobs within their queue
      if (engine_emit) begin
        assert (op_credits_q != '0);
      end
      assert (op_credits_q <= CREDIT_W'(TRK_OP_CREDITS));
      assert (job_count <= (JOB_W + 1)'(TRK_JOB_DEPTH));

      // an error completion only with room for it, so the buffer never runs out
      if (engine_synth) begin
        assert (room_q[engine_synth_source]);
      end
      assert (synth_total <= (TRK_SYNTH_W + 2)'(TRK_SYNTH_DESCS));
    end
  end

endmodule

bind kntb_tracker kntb_tracker_props #(
    .PORT    (PORT),
    .ENTRIES (ENTRIES),
    .RESERVED(RESERVED)
) u_tracker_props (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .trk_egr_avail          (trk_egr_avail),
    .trk_egr_free_tag       (trk_egr_free_tag),
    .egr_trk_alloc_valid    (egr_trk_alloc_valid),
    .alloc_valid_q          (alloc_valid_q),
    .alloc_tag_q            (alloc_tag_q),
    .uncharge_valid_q       (uncharge_valid_q),
    .uncharge_source_q      (uncharge_source_q),
    .status_q               (status_q),
    .free_fifo_q            (free_fifo_q),
    .free_rd_ptr_q          (free_rd_ptr_q),
    .free_wr_ptr_q          (free_wr_ptr_q),
    .source_used_q          (source_used_q),
    .shared_used_q          (shared_used_q),
    .tail_sources_q         (tail_sources_q),
    .tail_cap_q             (tail_cap_q),
    .tail_used_q            (tail_used_q),
    .job_count              (job_count),
    .op_credits_q           (op_credits_q),
    .engine_emit            (engine_emit),
    .engine_synth           (engine_synth),
    .engine_synth_source    (engine_synth_source),
    .room_q                 (room_q),
    .synth_used_q           (synth_used_q),
    .sweep_release          (sweep_release),
    .late_release_l1        (late_release_l1),
    .quarantine_l1          (quarantine_l1),
    .l1_release_valid       (l1_release_valid),
    .lookup_valid_l1        (lookup_valid_l1),
    .index_l1               (index_l1),
    .status_l1              (status_l1),
    .entry_first_q          (entry_first_q),
    .retain                 (retain),
    .end_valid_q            (end_valid_q),
    .stage_valid_q          (stage_valid_q),
    .stage_index_q          (stage_index_q),
    .stage_uncharge_valid_q (stage_uncharge_valid_q),
    .stage_uncharge_source_q(stage_uncharge_source_q),
    .ending                 (ending),
    .push_valid_q           (push_valid_q),
    .retain_q               (retain_q),
    .push_index_q           (push_index_q),
    .return_count_q         (return_count_q),
    .return_listed          (return_listed),
    .retain_charged_q       (retain_charged_q),
    .end_uncharge_q         (end_uncharge_q),
    .live_q                 (live_q),
    .live_pending           (live_pending),
    .open_chain             (open_chain),
    .open_first_q           (open_first_q),
    .alloc_links            (alloc_links),
    .link_index             (link_index)
);
