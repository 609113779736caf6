// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_tracker_checker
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
    input logic [NUM_PORTS-1:0] trk_egr_avail_second,
    input logic [NUM_PORTS-1:0] trk_egr_avail_third,
    input kntb_trk_tag_t trk_egr_free_tag,
    input logic egr_trk_alloc_valid,
    input kntb_port_t alloc_source,
    input logic alloc_valid_q,
    input kntb_trk_tag_t alloc_tag_q,
    input logic uncharge_valid_q,
    input kntb_port_t uncharge_source_q,
    input logic ing_trk_lookup_valid,
    input logic trk_ing_lookup_ready,
    input logic trk_ing_result_valid,
    input logic result_lookup,
    input kntb_trk_action_e result_action,
    input logic ing_trk_op_credit,
    input logic err_valid,
    input kntb_err_code_e err_code,
    input kntb_trk_status_t status_q[ENTRIES],
    input logic lookup_valid_l1,
    input logic [INDEX_W-1:0] index_l1,
    input kntb_trk_status_t status_l1,
    input logic quarantine_l1,
    input logic l1_release_valid,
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
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] trk_ctn_purge_done,
    input logic [TRK_W:0] trk_regs_allocated,
    input logic [TRK_W:0] trk_regs_quarantined,
    input logic [INDEX_W-1:0] entry_first_q[ENTRIES],
    input logic [TRK_LIVE_W-1:0] live_q[ENTRIES],
    input logic [ENTRIES-1:0] live_pending,
    input logic retain,
    input logic end_valid_q,
    input logic [INDEX_W-1:0] end_index_q,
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
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [INDEX_W-1:0] open_first_q[NUM_PORTS],
    input logic alloc_links,
    input logic [INDEX_W-1:0] link_index,
    input logic block_walk,
    input logic [INDEX_W-1:0] block_walk_index,
    input logic engine_synth,
    input kntb_port_t engine_synth_source,
    input logic [NUM_PORTS-1:0] room_q,
    input logic [TRK_SYNTH_W-1:0] synth_used_q[NUM_PORTS]
);

  localparam int unsigned SHARED = ENTRIES - (NUM_PORTS - 1) * RESERVED;
  localparam int unsigned RETURN_DEPTH = (ENTRIES < TRK_RETURN_DEPTH) ? ENTRIES : TRK_RETURN_DEPTH;

  // bookkeeping recomputed from the entries
  logic [INDEX_W:0] free_span;
  int free_count;
  int held_count;
  int expected_shared;
  int active_by[NUM_PORTS];
  int listed[ENTRIES];
  logic free_generations_ok;
  logic held_generations_ok;
  logic chains_ok;
  logic quarantine_ok;
  logic free_entries_clean;
  logic settled_q;

  always_comb begin
    free_span = free_wr_ptr_q - free_rd_ptr_q;
    free_count = int'(free_span);
    held_count = 0;
    expected_shared = 0;
    free_generations_ok = 1'b1;
    held_generations_ok = 1'b1;
    chains_ok = 1'b1;
    quarantine_ok = 1'b1;
    free_entries_clean = 1'b1;
    for (int source = 0; source < NUM_PORTS; source++) active_by[source] = 0;
    for (int entry = 0; entry < ENTRIES; entry++) listed[entry] = 0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (slot < free_count) begin
        listed[free_fifo_q[(int'(free_rd_ptr_q)+slot)%ENTRIES].index[INDEX_W-1:0]]++;
        if (free_fifo_q[(int'(free_rd_ptr_q)+slot)%ENTRIES].generation == '0) begin
          free_generations_ok = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (status_q[entry].state != TRK_FREE) begin
        held_count++;
        if (status_q[entry].generation == '0) held_generations_ok = 1'b0;
      end else if (status_q[entry].held != '0) begin
        free_entries_clean = 1'b0;
      end
      if (status_q[entry].state == TRK_RETAIN && retain_charged_q[entry]) begin
        active_by[status_q[entry].source]++;
      end
      if (status_q[entry].state == TRK_QUARANTINE) active_by[status_q[entry].source]++;
      if (status_q[entry].state == TRK_ACTIVE) begin
        active_by[status_q[entry].source]++;
        // a later sub-request is alive and never a head while an earlier one is
        if (status_q[entry].has_successor &&
            (status_q[status_q[entry].successor[INDEX_W-1:0]].state == TRK_FREE ||
             status_q[status_q[entry].successor[INDEX_W-1:0]].head)) begin
          chains_ok = 1'b0;
        end
      end
      if (status_q[entry].state == TRK_QUARANTINE && status_q[entry].head) quarantine_ok = 1'b0;
    end
    // an entry that became free in the cycle before is still counted
    if (uncharge_valid_q) active_by[uncharge_source_q]++;
    if (stage_uncharge_valid_q) active_by[stage_uncharge_source_q]++;
    if (retain_q && retain_charged_q[push_index_q]) active_by[status_q[push_index_q].source]++;
    for (int source = 0; source < NUM_PORTS; source++) begin
      active_by[source] += int'(end_uncharge_q[source]);
    end
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (active_by[source] > int'(RESERVED)) expected_shared += active_by[source] - int'(RESERVED);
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
  int tail_sum;

  assign tail_same = tail_sources_q == tail_sources_last_q && tail_cap_q == tail_cap_last_q;
  assign tail_steady = tail_same && tail_same_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_sources_last_q <= '0;
      tail_cap_last_q <= '0;
      tail_same_q <= 1'b0;
    end else begin
      tail_sources_last_q <= tail_sources_q;
      tail_cap_last_q <= tail_cap_q;
      tail_same_q <= tail_same;
    end
  end

  always_comb begin
    tail_sum = 0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (tail_sources_q[source]) tail_sum += int'(source_used_q[source]);
    end
  end

  a_tail_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_steady |-> int'(tail_used_q) == tail_sum);

  a_tail_cap_positive :
  assert property (@(posedge clk) disable iff (!rst_n) tail_cap_q != '0);

  // allocation handshake
  a_alloc_when_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_alloc_valid |-> trk_egr_avail[alloc_source]);

  a_alloc_takes_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_alloc_valid |-> status_q[trk_egr_free_tag.index[INDEX_W-1:0]].state == TRK_FREE);

  // the lookup's copy of its entry, read a cycle early
  a_lookup_status_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_l1 |-> status_l1 == status_q[index_l1]);

  a_avail_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) |trk_egr_avail |-> free_count > 0);

  // chains being issued hold their first entry
  logic [ENTRIES-1:0] open_held;

  always_comb begin
    open_held = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (open_chain[source]) open_held[open_first_q[source]] = 1'b1;
    end
  end

  // no entry lost or listed twice
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_free_or_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        listed[entry] + int'(status_q[entry].state != TRK_FREE) +
        int'(alloc_valid_q && alloc_tag_q.index[INDEX_W-1:0] == INDEX_W'(entry)) +
        int'((push_valid_q || retain_q) && push_index_q == INDEX_W'(entry)) +
        int'(stage_valid_q && stage_index_q == INDEX_W'(entry)) == 1);

    a_returned_entry_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        return_listed[entry] |-> status_q[entry].state == TRK_RETAIN);

    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_q[entry].state inside {TRK_FREE, TRK_ACTIVE, TRK_QUARANTINE, TRK_RETAIN});

    // The first entry of a read is never free while a later entry of the read is active, so
    // the egress marks can name the read by it.
    a_first_not_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_q[entry].state == TRK_ACTIVE |->
            status_q[entry_first_q[entry]].state != TRK_FREE ||
            (retain_q && push_index_q == entry_first_q[entry]) ||
            (stage_valid_q && stage_index_q == entry_first_q[entry]));

    // A held first entry belongs to a read that is alive, has an end event being decided, or
    // waits in the return queue, so an ended read whose return was dropped fails here.
    a_retained_alive :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_q[entry].state == TRK_RETAIN |->
            live_q[entry] != '0 || live_pending[entry] || open_held[entry] || ending[entry] ||
            return_listed[entry]);

    a_retained_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_q[entry].state == TRK_RETAIN |-> status_q[entry].held == '0);

    a_live_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) live_q[entry] != '1);
  end

  a_first_returned_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid_q |-> status_q[end_index_q].state == TRK_RETAIN);

  c_first_retained :
  cover property (@(posedge clk) disable iff (!rst_n) retain);

  c_first_returned :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid_q);

  a_return_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(return_count_q) <= int'(RETURN_DEPTH));

  c_return_queue_two :
  cover property (@(posedge clk) disable iff (!rst_n) int'(return_count_q) >= 2);

  a_count_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count + held_count + int'(alloc_valid_q) + int'(push_valid_q || retain_q) +
          int'(stage_valid_q) == int'(ENTRIES));

  a_free_entries_hold_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) free_entries_clean);

  // generation 00 never appears in a 10-bit tag
  a_generation_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) free_generations_ok && held_generations_ok);

  a_free_tag_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count > 0 |-> trk_egr_free_tag.generation != '0);

  // chains
  a_chain_links_live :
  assert property (@(posedge clk) disable iff (!rst_n) chains_ok);

  a_quarantine_never_head :
  assert property (@(posedge clk) disable iff (!rst_n) quarantine_ok);

  // a read is cancelled before a walk puts any of it in quarantine
  a_no_link_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_links |-> status_q[link_index].state != TRK_QUARANTINE);

  // reservations, with entries in quarantine charged to their source
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    a_used_matches_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(source_used_q[source]) == active_by[source]);

    a_avail_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && tail_steady && int'(tail_used_q) == tail_sum |->
            trk_egr_avail[source] == (source != PORT && free_count > 0 &&
            (int'(source_used_q[source]) + int'(alloc_valid_q) < int'(RESERVED) ||
             int'(shared_used_q) + int'(alloc_valid_q) < int'(SHARED)) &&
            (!tail_sources_q[source] || tail_sum + int'(alloc_valid_q) < int'(tail_cap_q))));

    // room for one and two more allocations granted ahead of the tracker
    a_avail_second_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && tail_steady && int'(tail_used_q) == tail_sum |->
            trk_egr_avail_second[source] == (source != PORT && free_count > 1 &&
            (int'(source_used_q[source]) + int'(alloc_valid_q) + 1 < int'(RESERVED) ||
             int'(shared_used_q) + int'(alloc_valid_q) + 1 < int'(SHARED)) &&
            (!tail_sources_q[source] ||
             tail_sum + int'(alloc_valid_q) + 1 < int'(tail_cap_q))));

    a_avail_third_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && tail_steady && int'(tail_used_q) == tail_sum |->
            trk_egr_avail_third[source] == (source != PORT && free_count > 2 &&
            (int'(source_used_q[source]) + int'(alloc_valid_q) + 2 < int'(RESERVED) ||
             int'(shared_used_q) + int'(alloc_valid_q) + 2 < int'(SHARED)) &&
            (!tail_sources_q[source] ||
             tail_sum + int'(alloc_valid_q) + 2 < int'(tail_cap_q))));

    a_avail_never_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q && tail_steady && trk_egr_avail[source] |->
            !tail_sources_q[source] || tail_sum + int'(alloc_valid_q) < int'(tail_cap_q));
  end

  a_avail_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !settled_q |-> trk_egr_avail == '0);

  a_own_port_holds_none :
  assert property (@(posedge clk) disable iff (!rst_n) active_by[PORT] == 0);

  a_shared_matches_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(shared_used_q) == expected_shared && expected_shared <= int'(SHARED));

  // lookup results two cycles after acceptance, operations in the other cycles
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_lookup_valid && trk_ing_lookup_ready |-> ##2
      trk_ing_result_valid && result_lookup);

  a_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_result_valid && result_lookup |-> $past(
      ing_trk_lookup_valid && trk_ing_lookup_ready, 2
  ));

  a_lookup_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_result_valid && result_lookup |->
      result_action inside {TRK_DO_DROP, TRK_DO_QUEUE, TRK_DO_HOLD});

  a_operation_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_result_valid && !result_lookup |->
      result_action inside {TRK_DO_LINK, TRK_DO_FREE, TRK_DO_SYNTH});

  // operation credits
  a_operation_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) engine_emit |-> op_credits_q != '0);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(op_credits_q) <= int'(TRK_OP_CREDITS));

  a_credit_return_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_op_credit |-> int'(op_credits_q) < int'(TRK_OP_CREDITS));

  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(job_count) <= int'(TRK_JOB_DEPTH));

  // status counts, one cycle behind the entries
  int active_count;
  int quarantine_count;

  always_comb begin
    active_count = 0;
    quarantine_count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (status_q[entry].state inside {TRK_ACTIVE, TRK_RETAIN}) active_count++;
      if (status_q[entry].state == TRK_QUARANTINE) quarantine_count++;
    end
  end

  a_allocated_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q |-> int'(trk_regs_allocated) == $past(active_count));

  a_quarantined_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q |-> int'(trk_regs_quarantined) == $past(quarantine_count));

  // purges, one answer per pulse of each port
  // A fence may follow a block of the same port before the block is answered, so a port owes
  // at most two answers.
  logic [NUM_PORTS-1:0][1:0] purge_owed_q;
  logic [NUM_PORTS-1:0] purge_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_owed_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        purge_owed_q[port] <= purge_owed_q[port] + 2'(ctn_purge[port]) -
            2'(trk_ctn_purge_done[port]);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_owed[port] = purge_owed_q[port] != '0;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_purge
    a_purge_at_most_twice :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctn_purge[port] |-> purge_owed_q[port] <= 2'd1);
  end : g_purge

  a_purge_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_ctn_purge_done & ~purge_owed) == '0);

  // a malformed completion keeps its entry out of the free list while bytes are due
  a_malformed_not_released :
  assert property (@(posedge clk) disable iff (!rst_n) quarantine_l1 |-> !l1_release_valid);

  a_malformed_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      quarantine_l1 |=> status_q[$past(index_l1)].state == TRK_QUARANTINE &&
      status_q[$past(index_l1)].remaining != '0);

  // an owed uncharge of a returned first entry takes the uncharge of every cycle
  logic owed_uncharge;

  always_comb begin
    owed_uncharge = 1'b0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (end_uncharge_q[source] != '0) owed_uncharge = 1'b1;
    end
  end

  a_owed_uncharge_taken :
  assert property (@(posedge clk) disable iff (!rst_n) owed_uncharge |=> uncharge_valid_q);

  a_error_is_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_code == ERR_TIMEOUT);

  // An error completion is emitted only with room for it, so the descriptors counted toward the
  // requesters never exceed those the buffer keeps for built completions.
  int synth_total;

  always_comb begin
    synth_total = 0;
    for (int port = 0; port < NUM_PORTS; port++) synth_total += int'(synth_used_q[port]);
  end

  a_synth_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_synth |-> room_q[engine_synth_source]);

  a_synth_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) synth_total <= int'(TRK_SYNTH_DESCS));

  // the block walk of the own port never moves on from an entry that an allocation is writing
  a_block_walk_waits_for_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_walk && alloc_valid_q && alloc_tag_q.index[INDEX_W-1:0] == block_walk_index |=>
      block_walk_index == $past(block_walk_index));

endmodule

bind kntb_tracker kntb_tracker_checker #(
    .PORT    (PORT),
    .ENTRIES (ENTRIES),
    .RESERVED(RESERVED)
) u_tracker_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .trk_egr_avail          (trk_egr_avail),
    .trk_egr_avail_second   (trk_egr_avail_second),
    .trk_egr_avail_third    (trk_egr_avail_third),
    .trk_egr_free_tag       (trk_egr_free_tag),
    .egr_trk_alloc_valid    (egr_trk_alloc_valid),
    .alloc_source           (egr_trk_alloc_entry.source),
    .alloc_valid_q          (alloc_valid_q),
    .alloc_tag_q            (alloc_tag_q),
    .uncharge_valid_q       (uncharge_valid_q),
    .uncharge_source_q      (uncharge_source_q),
    .ing_trk_lookup_valid   (ing_trk_lookup_valid),
    .trk_ing_lookup_ready   (trk_ing_lookup_ready),
    .trk_ing_result_valid   (trk_ing_result_valid),
    .result_lookup          (trk_ing_result.lookup),
    .result_action          (trk_ing_result.action),
    .ing_trk_op_credit      (ing_trk_op_credit),
    .err_valid              (trk_regs_err.valid),
    .err_code               (trk_regs_err.code),
    .status_q               (status_q),
    .lookup_valid_l1        (lookup_valid_l1),
    .index_l1               (index_l1),
    .status_l1              (status_l1),
    .quarantine_l1          (quarantine_l1),
    .l1_release_valid       (l1_release_valid),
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
    .ctn_purge              (ctn_purge),
    .trk_ctn_purge_done     (trk_ctn_purge_done),
    .trk_regs_allocated     (trk_regs_allocated),
    .trk_regs_quarantined   (trk_regs_quarantined),
    .entry_first_q          (entry_first_q),
    .live_q                 (live_q),
    .live_pending           (live_pending),
    .retain                 (retain),
    .end_valid_q            (end_valid_q),
    .end_index_q            (end_index_q),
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
    .open_chain             (open_chain),
    .open_first_q           (open_first_q),
    .alloc_links            (alloc_links),
    .link_index             (link_index),
    .block_walk             (block_walk),
    .block_walk_index       (block_walk_index),
    .engine_synth           (engine_synth),
    .engine_synth_source    (engine_synth_source),
    .room_q                 (room_q),
    .synth_used_q           (synth_used_q)
);
