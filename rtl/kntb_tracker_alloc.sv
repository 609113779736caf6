module kntb_tracker_alloc
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter  int unsigned PORT     = 0,
    parameter  int unsigned ENTRIES  = TRK_ENTRIES,
    parameter  int unsigned RESERVED = TRK_RESERVED_PER_SOURCE,
    localparam int unsigned INDEX_W  = $clog2(ENTRIES),
    localparam int unsigned PTR_W    = INDEX_W + 1,
    localparam int unsigned COUNT_W  = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // egress allocation
    output logic [NUM_PORTS-1:0] trk_egr_avail,
    output logic [NUM_PORTS-1:0] trk_egr_avail_second,
    output logic [NUM_PORTS-1:0] trk_egr_avail_third,
    output kntb_trk_tag_t trk_egr_free_tag,
    output kntb_trk_tag_t trk_egr_second_tag,
    output kntb_trk_tag_t trk_egr_third_tag,
    output logic [NUM_PORTS-1:0] trk_egr_head_next,
    input logic egr_trk_alloc_valid,
    input kntb_trk_entry_t egr_trk_alloc_entry,
    output logic trk_egr_cancel_valid,
    output kntb_port_t trk_egr_cancel_source,
    output logic [TRK_W-1:0] trk_egr_cancel_index,

    // events of the cycle from the lookup or the engine
    input logic release_valid,
    input logic [INDEX_W-1:0] release_index,
    input logic [TRK_GEN_W-1:0] release_generation,
    input logic uncharge_valid,
    input kntb_port_t uncharge_source,
    input logic [NUM_PORTS-1:0] finish_open,
    input logic [NUM_PORTS-1:0] cancel_open,
    input logic promote_valid,
    input logic [INDEX_W-1:0] promote_index,
    input logic [INDEX_W-1:0] promote_from,
    // first entry of a read, returned once the read has ended
    input logic end_valid,
    input logic [INDEX_W-1:0] end_index,
    input logic [TRK_GEN_W-1:0] end_generation,

    // entry written by the allocation, and the link from its predecessor
    output logic [INDEX_W-1:0] issue_index,
    output logic alloc_valid_q,
    output kntb_trk_tag_t alloc_tag_q,
    output logic [INDEX_W-1:0] alloc_index,
    output logic [INDEX_W-1:0] alloc_first,
    output kntb_trk_status_t alloc_status,
    output logic alloc_links,
    output logic [INDEX_W-1:0] link_index,
    output logic [TRK_RESERVE_W-1:0] cancelled_cells,

    // static fields
    output logic static_write_q,
    output logic [INDEX_W-1:0] static_index_q,
    output kntb_trk_static_t static_write_data,

    // chains being issued, for the purge
    output logic [NUM_PORTS-1:0] open_chain,
    output logic [NUM_PORTS-1:0] open_head_next_q,
    output kntb_trk_static_t open_static_q[NUM_PORTS],
    output logic [INDEX_W-1:0] open_head_q[NUM_PORTS],
    output logic [INDEX_W-1:0] open_first_q[NUM_PORTS],

    // counts and free list
    output logic uncharge_valid_q,
    output kntb_port_t uncharge_source_q,
    output kntb_trk_tag_t free_fifo_q[ENTRIES],
    output logic [PTR_W-1:0] free_rd_ptr_q,
    output logic [PTR_W-1:0] free_wr_ptr_q,
    output logic [COUNT_W-1:0] source_used_q[NUM_PORTS],
    output logic [COUNT_W-1:0] shared_used_q,

    // reads that can leave a completion tail
    input  logic [NUM_PORTS-1:0] tail_sources,
    input  logic [  COUNT_W-1:0] tail_cap,
    output logic [  COUNT_W-1:0] tail_used_q
);

  localparam int unsigned SOURCES = NUM_PORTS - 1;
  localparam int unsigned SHARED = ENTRIES - SOURCES * RESERVED;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PTR_W-1:0] pointer_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic [NUM_PORTS-1:0] avail_q;
  logic [NUM_PORTS-1:0] head_next_seen_q;
  logic [NUM_PORTS-1:0] head_next_granted_q;
  logic [NUM_PORTS-1:0] open_valid_q;
  logic [NUM_PORTS-1:0] open_cancelled_q;
  index_t open_tail_q[NUM_PORTS];
  logic [BC_W-1:0] open_offset_q[NUM_PORTS];

  // allocation, taken from the free FIFO at issue and written one cycle later
  kntb_trk_tag_t issue_tag;
  logic issue_fire;
  kntb_trk_entry_t alloc_entry_q;
  logic alloc_unreserved_q;
  logic alloc_fire;
  logic [NUM_PORTS-1:0] alloc_pending;
  kntb_port_t alloc_source;
  logic alloc_continues;
  logic alloc_cancelled;
  logic alloc_head;
  logic charge_valid;
  logic [BC_W-1:0] alloc_offset;
  logic [TRK_RESERVE_W-1:0] alloc_reserve;

  assign issue_tag = free_fifo_q[free_rd_ptr_q[INDEX_W-1:0]];
  assign trk_egr_second_tag = free_fifo_q[free_rd_ptr_q[INDEX_W-1:0]+index_t'(1)];
  assign trk_egr_third_tag = free_fifo_q[free_rd_ptr_q[INDEX_W-1:0]+index_t'(2)];
  assign issue_index = issue_tag.index[INDEX_W-1:0];
  assign issue_fire = egr_trk_alloc_valid;

  // The egress registers trk_egr_head_next and grants a sub-request one cycle before its
  // allocation arrives, masking the flag with its two allocations still in flight. The same
  // reservation decision is taken here from two registered copies of the flag. The stage is
  // reset, because every lookup compares its index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_next_seen_q <= '0;
      head_next_granted_q <= '0;
      alloc_valid_q <= 1'b0;
      alloc_tag_q <= '0;
      alloc_entry_q <= '0;
      alloc_unreserved_q <= 1'b0;
    end else begin
      head_next_seen_q <= trk_egr_head_next;
      head_next_granted_q <= head_next_seen_q & ~alloc_pending;
      alloc_valid_q <= issue_fire;
      if (issue_fire) begin
        alloc_tag_q <= issue_tag;
        alloc_entry_q <= egr_trk_alloc_entry;
        alloc_unreserved_q <= head_next_granted_q[egr_trk_alloc_entry.source] &&
            !alloc_pending[egr_trk_alloc_entry.source];
      end
    end
  end

  assign alloc_index = alloc_tag_q.index[INDEX_W-1:0];
  assign alloc_fire = alloc_valid_q;
  assign alloc_source = alloc_entry_q.source;
  assign alloc_continues = !alloc_entry_q.chain_first;
  assign alloc_first = alloc_continues ? open_first_q[alloc_source] : alloc_index;

  always_comb begin
    alloc_pending = '0;
    alloc_pending[alloc_source] = alloc_fire;
  end

  // a later sub-request of an ended read is issued already, so it waits out its completions
  assign alloc_cancelled = alloc_continues &&
      (open_cancelled_q[alloc_source] || cancel_open[alloc_source]);
  assign alloc_head = !alloc_continues ||
      open_head_next_q[alloc_source] || finish_open[alloc_source];
  assign alloc_links = alloc_fire && !alloc_cancelled && !alloc_head;
  // a sub-request put in quarantine at once is charged until it leaves quarantine like any other
  assign charge_valid = alloc_fire;
  // A sub-request that starts as the head never holds a completion, so the egress issues it
  // without a reservation while its predecessors are all finished.
  assign trk_egr_head_next = open_valid_q & ~open_cancelled_q & open_head_next_q & ~alloc_pending;
  assign alloc_reserve = (alloc_continues && !alloc_unreserved_q) ?
      trk_reserve_cells(alloc_entry_q.sub_bytes) : '0;
  assign alloc_offset = alloc_continues ? open_offset_q[alloc_source] : '0;

  assign trk_egr_free_tag = issue_tag;

  // static fields, written one cycle after the allocation
  kntb_trk_entry_t static_entry_q;
  logic [BC_W-1:0] static_offset_q;
  index_t static_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      static_write_q  <= 1'b0;
      static_index_q  <= '0;
      static_entry_q  <= '0;
      static_offset_q <= '0;
      static_first_q  <= '0;
    end else begin
      static_write_q <= alloc_fire;
      if (alloc_fire) begin
        static_index_q  <= alloc_index;
        static_entry_q  <= alloc_entry_q;
        static_offset_q <= alloc_offset;
        static_first_q  <= alloc_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (static_write_q) begin
      open_static_q[static_entry_q.source] <= static_write_data;
    end
  end

  always_comb begin
    static_write_data.requester_id = static_entry_q.requester_id;
    static_write_data.tag = static_entry_q.tag;
    static_write_data.start_lower_addr = static_entry_q.lower_addr;
    static_write_data.end_lower_addr = static_entry_q.lower_addr +
        static_entry_q.byte_count[LA_W-1:0];
    static_write_data.bytes_after = static_entry_q.byte_count - static_offset_q -
        static_entry_q.sub_bytes;
    static_write_data.attr = static_entry_q.attr;
    static_write_data.tc = static_entry_q.tc;
    static_write_data.first = TRK_W'(static_first_q);
  end


  // The counts drop one cycle after an entry stops being active, to keep the lookup's decision
  // off the count and availability path. Availability is then late by a cycle, never early.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncharge_valid_q <= 1'b0;
      uncharge_source_q <= '0;
    end else begin
      uncharge_valid_q <= uncharge_valid;
      uncharge_source_q <= uncharge_source;
    end
  end

  assign alloc_status = '{
          state: alloc_cancelled ? TRK_QUARANTINE : TRK_ACTIVE,
          generation: alloc_tag_q.generation,
          source: alloc_source,
          remaining: alloc_entry_q.sub_bytes,
          reserve_left: alloc_reserve,
          head: alloc_head && !alloc_cancelled,
          chain_last: alloc_entry_q.chain_last,
          crossed: alloc_continues,
          default: '0
      };

  // chains being issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head_next_q <= '0;
      open_cancelled_q <= '0;
      open_valid_q <= '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        open_tail_q[source]   <= '0;
        open_first_q[source]  <= '0;
        open_head_q[source]   <= '0;
        open_offset_q[source] <= '0;
      end
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        // the head of the chain being issued moves with every promotion
        if (promote_valid && promote_from == open_head_q[source]) begin
          open_head_q[source] <= promote_index;
        end
        if (alloc_fire && alloc_source == kntb_port_t'(source) && alloc_head && !alloc_cancelled) begin
          open_head_q[source] <= alloc_index;
        end
        if (alloc_fire && alloc_source == kntb_port_t'(source)) begin
          open_tail_q[source] <= alloc_index;
          open_valid_q[source] <= !alloc_entry_q.chain_last;
          open_offset_q[source] <= alloc_offset + alloc_entry_q.sub_bytes;
          open_head_next_q[source] <= 1'b0;
          if (alloc_continues) begin
            open_cancelled_q[source] <= alloc_cancelled;
          end else begin
            open_first_q[source] <= alloc_index;
            open_cancelled_q[source] <= 1'b0;
          end
        end else begin
          if (finish_open[source]) begin
            open_head_next_q[source] <= 1'b1;
          end
          if (cancel_open[source]) begin
            open_cancelled_q[source] <= 1'b1;
          end
        end
      end
    end
  end

  // cancel toward the egress
  logic cancel_valid_q;
  kntb_port_t cancel_source_q;
  index_t cancel_index_q;
  kntb_port_t cancel_source;

  always_comb begin
    cancel_source = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (cancel_open[source]) cancel_source = kntb_port_t'(source);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q  <= 1'b0;
      cancel_source_q <= '0;
      cancel_index_q  <= '0;
    end else begin
      cancel_valid_q <= |cancel_open;
      if (|cancel_open) begin
        cancel_source_q <= cancel_source;
        cancel_index_q  <= open_first_q[cancel_source];
      end
    end
  end

  assign trk_egr_cancel_valid  = cancel_valid_q;
  assign trk_egr_cancel_source = cancel_source_q;
  assign trk_egr_cancel_index  = TRK_W'(cancel_index_q);

  // free fifo
  index_t free_end_ptr;

  assign free_end_ptr = free_wr_ptr_q[INDEX_W-1:0] + index_t'(release_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        free_fifo_q[entry] <= '{generation: TRK_GEN_FIRST, index: TRK_W'(entry)};
      end
      free_rd_ptr_q <= '0;
      free_wr_ptr_q <= pointer_t'(ENTRIES);
    end else begin
      if (issue_fire) begin
        free_rd_ptr_q <= free_rd_ptr_q + 1'b1;
      end
      // the first entry of an ended read follows the release of the cycle
      if (release_valid) begin
        free_fifo_q[free_wr_ptr_q[INDEX_W-1:0]] <= '{
            generation: trk_next_generation(release_generation),
            index: TRK_W'(release_index)
        };
      end
      if (end_valid) begin
        free_fifo_q[free_end_ptr] <= '{
            generation: trk_next_generation(end_generation),
            index: TRK_W'(end_index)
        };
      end
      free_wr_ptr_q <= free_wr_ptr_q + pointer_t'(release_valid) + pointer_t'(end_valid);
    end
  end

  // reservations
  // Every comparison is made on registered counts against constants, and the allocation and
  // release of the cycle only select among them, to keep the counter adders off the avail path.
  logic [NUM_PORTS-1:0] source_inc;
  logic [NUM_PORTS-1:0] source_dec;
  logic [NUM_PORTS-1:0] source_below_next;
  logic [NUM_PORTS-1:0] source_above;
  logic [NUM_PORTS-1:0] source_at_or_above;
  logic shared_inc;
  logic shared_dec;
  logic shared_below_next;
  logic [NUM_PORTS-1:0] source_below_two_next;
  logic shared_below_two_next;
  logic [NUM_PORTS-1:0] avail_two_q;
  logic [NUM_PORTS-1:0] source_below_three_next;
  logic shared_below_three_next;
  logic [NUM_PORTS-1:0] avail_pair_q;
  logic [NUM_PORTS-1:0] avail_three_q;
  logic [NUM_PORTS-1:0] source_below_four_next;
  logic shared_below_four_next;
  logic [NUM_PORTS-1:0] avail_triple_q;
  logic [NUM_PORTS-1:0] avail_four_q;
  logic tail_inc;
  logic tail_dec;
  logic tail_below_next;
  logic tail_below_two_next;
  logic tail_below_three_next;
  logic tail_below_four_next;
  count_t tail_used_next;
  count_t tail_sum;
  count_t tail_sum_up;
  count_t tail_sum_down;
  count_t tail_cap_less_one_q;
  count_t tail_cap_less_two_q;
  count_t tail_cap_less_three_q;
  count_t tail_cap_less_four_q;
  pointer_t free_count;
  logic free_nonempty_next;
  logic free_pair_next;
  logic free_triple_next;

  assign free_count = free_wr_ptr_q - free_rd_ptr_q;
  assign free_nonempty_next = release_valid || end_valid || free_count > pointer_t'(issue_fire);
  assign free_pair_next = int'(free_count) + int'(release_valid) + int'(end_valid) >=
      2 + int'(issue_fire);
  assign free_triple_next = int'(free_count) + int'(release_valid) + int'(end_valid) >=
      3 + int'(issue_fire);

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      source_inc[source] = charge_valid && alloc_source == kntb_port_t'(source) &&
          !(uncharge_valid_q && uncharge_source_q == kntb_port_t'(source));
      source_dec[source] = uncharge_valid_q && uncharge_source_q == kntb_port_t'(source) &&
          !(charge_valid && alloc_source == kntb_port_t'(source));
      source_above[source] = source_used_q[source] > count_t'(RESERVED);
      source_at_or_above[source] = source_used_q[source] >= count_t'(RESERVED);
      if (source_inc[source]) begin
        source_below_next[source] = source_used_q[source] < count_t'(RESERVED) - 1'b1 &&
            source_used_q[source] < count_t'(RESERVED);
        source_below_two_next[source] = int'(source_used_q[source]) + 2 < int'(RESERVED);
        source_below_three_next[source] = int'(source_used_q[source]) + 3 < int'(RESERVED);
        source_below_four_next[source] = int'(source_used_q[source]) + 4 < int'(RESERVED);
      end else if (source_dec[source]) begin
        source_below_next[source] = source_used_q[source] <= count_t'(RESERVED);
        source_below_two_next[source] = source_used_q[source] < count_t'(RESERVED);
        source_below_three_next[source] = int'(source_used_q[source]) + 1 < int'(RESERVED);
        source_below_four_next[source] = int'(source_used_q[source]) + 2 < int'(RESERVED);
      end else begin
        source_below_next[source] = source_used_q[source] < count_t'(RESERVED);
        source_below_two_next[source] = int'(source_used_q[source]) + 1 < int'(RESERVED);
        source_below_three_next[source] = int'(source_used_q[source]) + 2 < int'(RESERVED);
        source_below_four_next[source] = int'(source_used_q[source]) + 3 < int'(RESERVED);
      end
    end
    shared_inc = |(source_inc & source_at_or_above);
    shared_dec = |(source_dec & source_above);
    // The tail count is the sum of the counts of the capped sources, so that a change of a
    // boundary setting never leaves it stale. Its compares follow the shared ones.
    tail_inc = alloc_fire && tail_sources[alloc_source] &&
        !(uncharge_valid_q && uncharge_source_q == alloc_source);
    tail_dec = uncharge_valid_q && tail_sources[uncharge_source_q] &&
        !(alloc_fire && uncharge_source_q == alloc_source);
    if (tail_inc && !tail_dec) begin
      tail_below_next = tail_used_q < tail_cap_less_one_q && tail_used_q < tail_cap;
      tail_below_two_next = tail_used_q < tail_cap_less_two_q && tail_used_q < tail_cap_less_one_q &&
          tail_used_q < tail_cap;
      tail_below_three_next = tail_used_q < tail_cap_less_three_q &&
          tail_used_q < tail_cap_less_two_q && tail_used_q < tail_cap_less_one_q &&
          tail_used_q < tail_cap;
      tail_below_four_next = tail_used_q < tail_cap_less_four_q &&
          tail_used_q < tail_cap_less_three_q && tail_used_q < tail_cap_less_two_q &&
          tail_used_q < tail_cap_less_one_q && tail_used_q < tail_cap;
    end else if (tail_dec && !tail_inc) begin
      tail_below_next = tail_used_q <= tail_cap;
      tail_below_two_next = tail_used_q < tail_cap;
      tail_below_three_next = tail_used_q < tail_cap_less_one_q && tail_used_q < tail_cap;
      tail_below_four_next = tail_used_q < tail_cap_less_two_q &&
          tail_used_q < tail_cap_less_one_q && tail_used_q < tail_cap;
    end else begin
      tail_below_next = tail_used_q < tail_cap;
      tail_below_two_next = tail_used_q < tail_cap_less_one_q && tail_used_q < tail_cap;
      tail_below_three_next = tail_used_q < tail_cap_less_two_q &&
          tail_used_q < tail_cap_less_one_q && tail_used_q < tail_cap;
      tail_below_four_next = tail_used_q < tail_cap_less_three_q &&
          tail_used_q < tail_cap_less_two_q && tail_used_q < tail_cap_less_one_q &&
          tail_used_q < tail_cap;
    end
    // the charge and release of the cycle, which arrive late, only pick among sums of flops
    tail_sum = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (tail_sources[source]) tail_sum = tail_sum + source_used_q[source];
    end
    tail_sum_up = tail_sum + count_t'(1);
    tail_sum_down = tail_sum - count_t'(1);
    if (tail_inc && !tail_dec) begin
      tail_used_next = tail_sum_up;
    end else if (tail_dec && !tail_inc) begin
      tail_used_next = tail_sum_down;
    end else begin
      tail_used_next = tail_sum;
    end
    if (shared_inc && !shared_dec) begin
      shared_below_next = shared_used_q < count_t'(SHARED) - 1'b1 &&
          shared_used_q < count_t'(SHARED);
      shared_below_two_next = int'(shared_used_q) + 2 < int'(SHARED);
      shared_below_three_next = int'(shared_used_q) + 3 < int'(SHARED);
      shared_below_four_next = int'(shared_used_q) + 4 < int'(SHARED);
    end else if (shared_dec && !shared_inc) begin
      shared_below_next = shared_used_q <= count_t'(SHARED);
      shared_below_two_next = shared_used_q < count_t'(SHARED);
      shared_below_three_next = int'(shared_used_q) + 1 < int'(SHARED);
      shared_below_four_next = int'(shared_used_q) + 2 < int'(SHARED);
    end else begin
      shared_below_next = shared_used_q < count_t'(SHARED);
      shared_below_two_next = int'(shared_used_q) + 1 < int'(SHARED);
      shared_below_three_next = int'(shared_used_q) + 2 < int'(SHARED);
      shared_below_four_next = int'(shared_used_q) + 3 < int'(SHARED);
    end
  end

  // An allocation written in this cycle is not in the counts yet, so the egress then needs room
  // for two. The second and third forms leave room and FIFO entries for one and two more
  // allocations, which the egress has granted but the tracker has not seen yet.
  assign trk_egr_avail = alloc_fire ? avail_two_q : avail_q;
  assign trk_egr_avail_second = alloc_fire ? avail_three_q : avail_pair_q;
  assign trk_egr_avail_third = alloc_fire ? avail_four_q : avail_triple_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        source_used_q[source] <= '0;
      end
      shared_used_q <= '0;
      tail_used_q <= '0;
      tail_cap_less_one_q <= '0;
      tail_cap_less_two_q <= '0;
      tail_cap_less_three_q <= '0;
      avail_q <= '0;
      avail_two_q <= '0;
      avail_pair_q <= '0;
      avail_three_q <= '0;
      avail_triple_q <= '0;
      avail_four_q <= '0;
      tail_cap_less_four_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (source_inc[source]) begin
          source_used_q[source] <= source_used_q[source] + 1'b1;
        end else if (source_dec[source]) begin
          source_used_q[source] <= source_used_q[source] - 1'b1;
        end
        avail_q[source] <= source != PORT && free_nonempty_next &&
            (source_below_next[source] || shared_below_next) &&
            (!tail_sources[source] || tail_below_next);
        avail_two_q[source] <= source != PORT && free_nonempty_next &&
            (source_below_two_next[source] || shared_below_two_next) &&
            (!tail_sources[source] || tail_below_two_next);
        avail_pair_q[source] <= source != PORT && free_pair_next &&
            (source_below_two_next[source] || shared_below_two_next) &&
            (!tail_sources[source] || tail_below_two_next);
        avail_three_q[source] <= source != PORT && free_pair_next &&
            (source_below_three_next[source] || shared_below_three_next) &&
            (!tail_sources[source] || tail_below_three_next);
        avail_triple_q[source] <= source != PORT && free_triple_next &&
            (source_below_three_next[source] || shared_below_three_next) &&
            (!tail_sources[source] || tail_below_three_next);
        avail_four_q[source] <= source != PORT && free_triple_next &&
            (source_below_four_next[source] || shared_below_four_next) &&
            (!tail_sources[source] || tail_below_four_next);
      end
      tail_used_q <= tail_used_next;
      tail_cap_less_one_q <= tail_cap - count_t'(1);
      tail_cap_less_two_q <= tail_cap - count_t'(2);
      tail_cap_less_three_q <= tail_cap - count_t'(3);
      tail_cap_less_four_q <= tail_cap - count_t'(4);
      if (shared_inc && !shared_dec) begin
        shared_used_q <= shared_used_q + 1'b1;
      end else if (shared_dec && !shared_inc) begin
        shared_used_q <= shared_used_q - 1'b1;
      end
    end
  end


  assign link_index = open_tail_q[alloc_source];
  assign open_chain = open_valid_q & ~open_cancelled_q;
  assign cancelled_cells = (alloc_fire && alloc_cancelled) ? alloc_reserve : '0;

  // the source and chain flags of the static entry are kept in the entry state
  logic unused_fields;
  assign unused_fields = ^{static_entry_q.source, static_entry_q.chain_first,
                           static_entry_q.chain_last};

endmodule
