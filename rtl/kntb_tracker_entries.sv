module kntb_tracker_entries
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // allocation and its link
    input logic alloc_fire,
    input logic [INDEX_W-1:0] alloc_index,
    input kntb_trk_status_t alloc_status,
    input logic alloc_links,
    input logic [INDEX_W-1:0] link_index,

    // lookup accept and stage 1
    input logic lookup_fire,
    input logic [INDEX_W-1:0] lookup_index,
    input logic [INDEX_W-1:0] index_l1,
    input logic active_hit_l1,
    input logic late_hit_l1,
    input logic hold_l1,
    input logic done_l1,
    input logic quarantine_l1,
    input logic late_release_l1,
    input logic [BC_W-1:0] remaining_next_l1,
    input logic crossed_l1,
    input logic [TRK_RESERVE_W-1:0] reserve_after_hold_l1,
    input logic error_l1,
    input logic dropped_at_l1,

    // held completions dropped by the ingress
    input logic dropped_valid,
    input logic [INDEX_W-1:0] dropped_index,
    input logic [TRK_HELD_W-1:0] dropped_held_base,

    // engine, sweep and returns
    input logic engine_status_write,
    input logic [INDEX_W-1:0] engine_entry_q,
    input kntb_trk_status_t engine_write_status,
    input logic sweep_release,
    input logic [INDEX_W-1:0] sweep_index_q,
    input logic age_write,
    input logic [TRK_AGE_W-1:0] age_next,
    input logic promote_valid,
    input logic [INDEX_W-1:0] promote_index,
    input logic retain_q,
    input logic [INDEX_W-1:0] push_index_q,
    input logic end_valid_q,
    input logic [INDEX_W-1:0] end_index_q,

    // entries, the lookup copy and the counts
    output kntb_trk_status_t status_q[ENTRIES],
    output kntb_trk_status_t status_l1,
    output logic [TRK_W:0] trk_regs_allocated,
    output logic [TRK_W:0] trk_regs_quarantined
);

  kntb_trk_status_t status_lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        status_q[entry] <= '{state: TRK_FREE, generation: TRK_GEN_FIRST, default: '0};
      end
    end else begin
      if (alloc_fire) begin
        status_q[alloc_index] <= alloc_status;
      end
      if (alloc_links) begin
        status_q[link_index].has_successor <= 1'b1;
        status_q[link_index].successor <= TRK_W'(alloc_index);
      end
      if (active_hit_l1 || late_hit_l1) begin
        status_q[index_l1].remaining <= remaining_next_l1;
      end
      if (active_hit_l1) begin
        status_q[index_l1].crossed <= crossed_l1;
      end
      if (hold_l1) begin
        status_q[index_l1].held <= status_l1.held + TRK_HELD_W'(!dropped_at_l1);
        status_q[index_l1].reserve_left <= reserve_after_hold_l1;
        status_q[index_l1].errored <= error_l1;
      end
      if ((done_l1 && !quarantine_l1) || late_release_l1) begin
        status_q[index_l1].state <= TRK_FREE;
      end
      if (quarantine_l1) begin
        status_q[index_l1].state <= TRK_QUARANTINE;
        status_q[index_l1].head  <= 1'b0;
        status_q[index_l1].age   <= '0;
      end
      // the successor fields may take an allocation link in the same cycle
      if (engine_status_write) begin
        status_q[engine_entry_q].state <= engine_write_status.state;
        status_q[engine_entry_q].head  <= engine_write_status.head;
        status_q[engine_entry_q].age   <= engine_write_status.age;
        status_q[engine_entry_q].held  <= engine_write_status.held;
      end
      if (sweep_release) begin
        status_q[sweep_index_q].state <= TRK_FREE;
      end
      if (dropped_valid && !(hold_l1 && dropped_at_l1)) begin
        status_q[dropped_index].held <= dropped_held_base - 1'b1;
      end
      if (promote_valid) begin
        status_q[promote_index].head <= 1'b1;
      end
      if (age_write) begin
        status_q[sweep_index_q].age <= age_next;
      end
      if (retain_q) begin
        status_q[push_index_q].state <= TRK_RETAIN;
      end
      if (end_valid_q) begin
        status_q[end_index_q].state <= TRK_FREE;
      end
    end
  end

  // entry counts for the status register, a cycle behind the entries
  logic [TRK_W:0] allocated_q;
  logic [TRK_W:0] quarantined_q;
  logic [TRK_W:0] allocated_count;
  logic [TRK_W:0] quarantined_count;

  always_comb begin
    allocated_count = '0;
    quarantined_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      allocated_count = allocated_count + (TRK_W + 1)'(status_q[entry].state inside {TRK_ACTIVE,
                                                                                    TRK_RETAIN});
      quarantined_count = quarantined_count + (TRK_W + 1)'(status_q[entry].state == TRK_QUARANTINE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      quarantined_q <= '0;
    end else begin
      allocated_q <= allocated_count;
      quarantined_q <= quarantined_count;
    end
  end

  assign trk_regs_allocated = allocated_q;
  assign trk_regs_quarantined = quarantined_q;

  // lookup read of the entry state
  // The entry is read in the accept cycle and this cycle's writes are applied to the copy, in
  // the order of the block above, so stage 1 starts its decision from a flop instead of a
  // 256-way read. The checker compares the copy with the entries.
  always_comb begin
    status_lookup = status_q[lookup_index];
    if (alloc_fire && alloc_index == lookup_index) begin
      status_lookup = alloc_status;
    end
    if (alloc_links && link_index == lookup_index) begin
      status_lookup.has_successor = 1'b1;
      status_lookup.successor = TRK_W'(alloc_index);
    end
    if (index_l1 == lookup_index) begin
      if (active_hit_l1 || late_hit_l1) begin
        status_lookup.remaining = remaining_next_l1;
      end
      if (active_hit_l1) begin
        status_lookup.crossed = crossed_l1;
      end
      if (hold_l1) begin
        status_lookup.held = status_l1.held + TRK_HELD_W'(!dropped_at_l1);
        status_lookup.reserve_left = reserve_after_hold_l1;
        status_lookup.errored = error_l1;
      end
      if ((done_l1 && !quarantine_l1) || late_release_l1) begin
        status_lookup.state = TRK_FREE;
      end
      if (quarantine_l1) begin
        status_lookup.state = TRK_QUARANTINE;
        status_lookup.head  = 1'b0;
        status_lookup.age   = '0;
      end
    end
    if (engine_status_write && engine_entry_q == lookup_index) begin
      status_lookup.state = engine_write_status.state;
      status_lookup.head  = engine_write_status.head;
      status_lookup.age   = engine_write_status.age;
      status_lookup.held  = engine_write_status.held;
    end
    if (dropped_valid && !(hold_l1 && dropped_at_l1) && dropped_index == lookup_index) begin
      status_lookup.held = dropped_held_base - 1'b1;
    end
    if (promote_valid && promote_index == lookup_index) begin
      status_lookup.head = 1'b1;
    end
    if (retain_q && push_index_q == lookup_index) begin
      status_lookup.state = TRK_RETAIN;
    end
    if (end_valid_q && end_index_q == lookup_index) begin
      status_lookup.state = TRK_FREE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_l1 <= '0;
    end else if (lookup_fire) begin
      status_l1 <= status_lookup;
    end
  end

  // the engine writes only the state, head, age and held fields of its entry
  logic unused_fields;
  assign unused_fields = ^engine_write_status;

endmodule
