module kntb_tracker_first
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned RETURN_COUNT_W = $clog2(TRK_RETURN_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // allocation written in this cycle
    input logic alloc_fire,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [INDEX_W-1:0] alloc_first,
    input logic alloc_active,

    // entry that stops being active in this cycle, from the lookup or the engine
    input logic leave_valid,
    input logic leave_by_lookup,
    input logic [INDEX_W-1:0] lookup_index,
    input logic [INDEX_W-1:0] engine_index,

    // chains being issued
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [  INDEX_W-1:0] open_first [NUM_PORTS],
    input logic [NUM_PORTS-1:0] cancel_open,

    // release and uncharge of the cycle, and the entries held for their reads
    input logic release_valid,
    input logic [INDEX_W-1:0] release_index,
    input logic [TRK_GEN_W-1:0] release_generation,
    input logic [ENTRIES-1:0] retained,
    input logic uncharge_valid,
    input kntb_port_t uncharge_source,
    input kntb_port_t end_source,

    // release registered on entry, and the decision taken on it
    output logic stage_valid_q,
    output logic [INDEX_W-1:0] stage_index_q,
    output logic stage_uncharge_valid_q,
    output kntb_port_t stage_uncharge_source_q,
    output logic retain,
    output logic retain_q,

    // returns to the free FIFO, all from flops
    output logic push_valid_q,
    output logic [INDEX_W-1:0] push_index_q,
    output logic [TRK_GEN_W-1:0] push_generation_q,
    output logic end_valid_q,
    output logic [INDEX_W-1:0] end_index_q,
    output logic [RETURN_COUNT_W-1:0] return_count_q,
    output logic [ENTRIES-1:0] return_listed,
    output logic [ENTRIES-1:0] ending,
    output logic [ENTRIES-1:0] retain_charged_q,
    output logic [TRK_W:0] end_uncharge_q[NUM_PORTS],

    // uncharge toward the counts
    output logic charge_uncharge_valid,
    output kntb_port_t charge_uncharge_source,

    output logic [INDEX_W-1:0] entry_first_q[ENTRIES],
    output logic [TRK_LIVE_W-1:0] live_q[ENTRIES],
    output logic [ENTRIES-1:0] live_pending
);

  typedef logic [INDEX_W-1:0] index_t;

  // active entries of every read, counted at the entry of its first sub-request
  // An allocation and a leave are added to the count from their registers, a cycle late, to keep
  // the lookup's decision off the 256 counts (a cancel in the allocation cycle decides whether
  // the new entry is active). Every reader below adds the allocation and subtracts the leave
  // still pending.
  logic [ENTRIES-1:0] live_inc;
  logic [ENTRIES-1:0] live_dec;
  index_t leave_first;
  logic leave_valid_q;
  index_t leave_first_q;
  logic alloc_live_q;
  index_t alloc_first_q;

  // both indexes are flops, so only the choice between their reads waits for the decision
  assign leave_first = leave_by_lookup ? entry_first_q[lookup_index] : entry_first_q[engine_index];

  always_comb begin
    live_inc = '0;
    live_dec = '0;
    if (alloc_live_q) live_inc[alloc_first_q] = 1'b1;
    if (leave_valid_q) live_dec[leave_first_q] = 1'b1;
  end

  assign live_pending = live_inc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        live_q[entry] <= '0;
        entry_first_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (live_inc[entry] && !live_dec[entry]) begin
          live_q[entry] <= live_q[entry] + 1'b1;
        end else if (live_dec[entry] && !live_inc[entry]) begin
          live_q[entry] <= live_q[entry] - 1'b1;
        end
      end
      if (alloc_fire) begin
        entry_first_q[alloc_index] <= alloc_first;
      end
    end
  end

  // Releases, uncharges, leaves and cancels are registered on entry, and every decision below is
  // taken on the flops in the next cycle from the counts and chains as they stand, so that nothing
  // indexes the 256 counts behind the lookup's decision. A read that ends in the cycle of such a
  // decision sends its own end event, so a first entry retained for it is still returned.
  localparam int unsigned ENDS = 1 + NUM_PORTS;
  localparam int unsigned CANDIDATES = ENDS + 1;
  localparam int unsigned BY_LEAVE = 0;
  localparam int unsigned BY_RELEASE = ENDS;
  // the queue never lists an entry twice, so a small tracker needs no more slots than entries
  localparam int unsigned RETURN_DEPTH = (ENTRIES < TRK_RETURN_DEPTH) ? ENTRIES : TRK_RETURN_DEPTH;
  localparam int unsigned RETURN_PTR_W = $clog2(RETURN_DEPTH) + 1;

  typedef logic [RETURN_PTR_W-1:0] return_ptr_t;

  logic [TRK_GEN_W-1:0] stage_generation_q;
  logic [NUM_PORTS-1:0] cancel_q;
  index_t cancel_first_q[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_index_q <= '0;
      stage_generation_q <= '0;
      stage_uncharge_valid_q <= 1'b0;
      stage_uncharge_source_q <= '0;
      leave_valid_q <= 1'b0;
      leave_first_q <= '0;
      alloc_live_q <= 1'b0;
      alloc_first_q <= '0;
      cancel_q <= '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        cancel_first_q[source] <= '0;
      end
    end else begin
      stage_valid_q <= release_valid;
      if (release_valid) begin
        stage_index_q <= release_index;
        stage_generation_q <= release_generation;
      end
      stage_uncharge_valid_q <= uncharge_valid;
      if (uncharge_valid) begin
        stage_uncharge_source_q <= uncharge_source;
      end
      leave_valid_q <= leave_valid;
      if (leave_valid) begin
        leave_first_q <= leave_first;
      end
      alloc_live_q <= alloc_fire && alloc_active;
      if (alloc_fire) begin
        alloc_first_q <= alloc_first;
      end
      cancel_q <= cancel_open & open_chain;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (cancel_open[source]) cancel_first_q[source] <= open_first[source];
      end
    end
  end

  // A read is alive while one of its entries is active or it is still being issued.
  index_t candidate[CANDIDATES];
  logic [CANDIDATES-1:0] candidate_valid;
  logic [CANDIDATES-1:0] alive;
  logic [ENDS-1:0] ends;

  always_comb begin
    candidate[BY_LEAVE] = leave_first_q;
    candidate_valid[BY_LEAVE] = leave_valid_q;
    for (int source = 0; source < NUM_PORTS; source++) begin
      candidate[1+source] = cancel_first_q[source];
      candidate_valid[1+source] = cancel_q[source];
    end
    candidate[BY_RELEASE] = stage_index_q;
    candidate_valid[BY_RELEASE] = stage_valid_q;
    // A cancelled chain is closed by now and no other chain starts at its first entry, so only
    // the leave and the release are checked against the open chains. A pending allocation keeps
    // its read alive whatever leaves in the same cycle, because the leaving entry was counted.
    for (int k = 0; k < CANDIDATES; k++) begin
      alive[k] = (live_q[candidate[k]] != '0 && !(leave_valid_q && leave_first_q == candidate[k] &&
                                                   live_q[candidate[k]] == TRK_LIVE_W'(1))) ||
          (alloc_live_q && alloc_first_q == candidate[k]);
      if (k == BY_LEAVE || k == BY_RELEASE) begin
        for (int source = 0; source < NUM_PORTS; source++) begin
          if (open_chain[source] && open_first[source] == candidate[k]) alive[k] = 1'b1;
        end
      end
    end
  end

  // the first entry of a read that is still alive is held instead of released
  assign retain = stage_valid_q && entry_first_q[stage_index_q] == stage_index_q &&
      alive[BY_RELEASE];

  // The release goes to the free FIFO, or to the retained state, from these flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
      retain_q <= 1'b0;
      push_index_q <= '0;
      push_generation_q <= '0;
    end else begin
      push_valid_q <= stage_valid_q && !retain;
      retain_q <= retain;
      if (stage_valid_q) begin
        push_index_q <= stage_index_q;
        push_generation_q <= stage_generation_q;
      end
    end
  end

  // return queue
  // A leave and the cancels of a cycle can end several reads at once, while the free FIFO
  // takes one of them per cycle, so the ended first entries wait here. An entry is listed until
  // the cycle in which it leaves the queue, so no later event of its read returns it again.
  // The ends are registered before they reach the slots, and the first of them leaves from that
  // register when the slots are empty, so the return is as early as a direct write would give.
  // The listed entries, the head slot and the charge of every slot are kept in flops, so that
  // neither the ends nor the uncharge decode the slots behind the read pointer.
  index_t return_slot_q[RETURN_DEPTH];
  logic [RETURN_DEPTH-1:0] return_charged_q;
  logic [ENTRIES-1:0] return_listed_q;
  return_ptr_t return_rd_ptr_q;
  return_ptr_t return_wr_ptr_q;
  return_ptr_t return_count;
  logic [ENDS-1:0] ended_valid_q;
  index_t ended_index_q[ENDS];
  logic [ENDS-1:0] ended_charged_q;
  logic [ENDS-1:0] ended_before;

  always_comb begin
    return_listed = return_listed_q;
    for (int k = 0; k < ENDS; k++) begin
      if (ended_valid_q[k]) return_listed[ended_index_q[k]] = 1'b1;
    end
  end

  // an entry retained in the cycle before is not marked in the entry state yet
  always_comb begin
    ending = '0;
    for (int k = 0; k < ENDS; k++) begin
      ended_before[k] = 1'b0;
      for (int held = 0; held < ENDS; held++) begin
        if (ended_valid_q[held] && ended_index_q[held] == candidate[k]) ended_before[k] = 1'b1;
      end
      ends[k] = candidate_valid[k] && !alive[k] && !return_listed_q[candidate[k]] &&
          !ended_before[k] &&
          (retained[candidate[k]] || (retain_q && push_index_q == candidate[k]));
      for (int earlier = 0; earlier < k; earlier++) begin
        if (ends[earlier] && candidate[earlier] == candidate[k]) ends[k] = 1'b0;
      end
      if (candidate_valid[k]) ending[candidate[k]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_valid_q <= '0;
      ended_charged_q <= '0;
      for (int k = 0; k < ENDS; k++) begin
        ended_index_q[k] <= '0;
      end
    end else begin
      ended_valid_q <= ends;
      for (int k = 0; k < ENDS; k++) begin
        ended_index_q[k] <= candidate[k];
        ended_charged_q[k] <= retain_charged_q[candidate[k]];
      end
    end
  end

  // head of the queue, from the slots or from the first registered end
  index_t head_index_q;
  logic head_charged_q;
  logic queue_valid;
  logic [ENDS-1:0] ended_first;
  logic [ENDS-1:0] ended_written;
  index_t first_index;
  logic first_charged;
  logic [$clog2(ENDS+1)-1:0] ended_count;

  always_comb begin
    ended_first = '0;
    first_index = ended_index_q[0];
    first_charged = ended_charged_q[0];
    ended_count = '0;
    for (int k = ENDS - 1; k >= 0; k--) begin
      if (ended_valid_q[k]) begin
        ended_first = ENDS'(1) << k;
        first_index = ended_index_q[k];
        first_charged = ended_charged_q[k];
      end
    end
    for (int k = 0; k < ENDS; k++) begin
      ended_count = ended_count + ($clog2(ENDS + 1))'(ended_valid_q[k]);
    end
  end

  assign return_count = return_wr_ptr_q - return_rd_ptr_q;
  // queue_valid_q is a kept copy of a count above zero, to keep the pointers off the select of
  // the returned entry
  (* keep *) logic queue_valid_q;
  return_ptr_t queue_count_next;

  assign queue_valid = queue_valid_q;
  assign ended_written = queue_valid ? ended_valid_q : ended_valid_q & ~ended_first;
  assign return_count_q = RETURN_COUNT_W'(return_count) + RETURN_COUNT_W'(ended_count);
  assign end_valid_q = queue_valid || ended_valid_q != '0;
  assign end_index_q = queue_valid ? head_index_q : first_index;

  // the head of the next cycle is the slot after the head or, when that is empty, the first
  // end written in this cycle
  index_t head_index_next;
  logic head_charged_next;
  logic [RETURN_PTR_W-2:0] head_next_slot;

  always_comb begin
    queue_count_next = return_count - return_ptr_t'(queue_valid);
    for (int k = 0; k < ENDS; k++) begin
      queue_count_next = queue_count_next + return_ptr_t'(ended_written[k]);
    end
    head_next_slot = return_rd_ptr_q[RETURN_PTR_W-2:0] + (RETURN_PTR_W - 1)'(queue_valid);
    head_index_next = return_slot_q[head_next_slot];
    head_charged_next = return_charged_q[head_next_slot];
    if (return_count == return_ptr_t'(queue_valid)) begin
      for (int k = ENDS - 1; k >= 0; k--) begin
        if (ended_written[k]) begin
          head_index_next = ended_index_q[k];
          head_charged_next = ended_charged_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < RETURN_DEPTH; slot++) begin
        return_slot_q[slot] <= '0;
      end
      return_charged_q <= '0;
      return_listed_q <= '0;
      head_index_q <= '0;
      head_charged_q <= 1'b0;
      queue_valid_q <= 1'b0;
      return_rd_ptr_q <= '0;
      return_wr_ptr_q <= '0;
    end else begin
      return_ptr_t write_ptr;
      write_ptr = return_wr_ptr_q;
      // the entry at the head is listed, so it never ends in the cycle it leaves
      if (queue_valid) begin
        return_rd_ptr_q <= return_rd_ptr_q + 1'b1;
        return_listed_q[head_index_q] <= 1'b0;
      end
      for (int k = 0; k < ENDS; k++) begin
        if (ended_written[k]) begin
          return_slot_q[write_ptr[RETURN_PTR_W-2:0]] <= ended_index_q[k];
          return_charged_q[write_ptr[RETURN_PTR_W-2:0]] <= ended_charged_q[k];
          return_listed_q[ended_index_q[k]] <= 1'b1;
          write_ptr = write_ptr + 1'b1;
        end
      end
      return_wr_ptr_q <= write_ptr;
      queue_valid_q <= queue_count_next != '0;
      head_index_q <= head_index_next;
      head_charged_q <= head_charged_next;
    end
  end

  // charge of held first entries
  // A first entry that stops being active keeps its charge while it is held, so that a source's
  // held entries come out of its own reservation and the shared pool. The uncharge of a returned
  // entry is owed to its source. While anything is owed, one owed uncharge is applied in every
  // cycle, the sources taken in turn, and an uncharge staged meanwhile joins what its source is
  // owed. Each owed uncharge then waits at most one turn of the sources for every uncharge of its
  // source ahead of it, and availability is late, never early.
  logic [NUM_PORTS-1:0] end_uncharge_pending;
  logic end_uncharge_take;
  kntb_port_t end_uncharge_source;
  kntb_port_t owed_turn_q;
  logic end_charged;
  logic stage_uncharge;
  // Every count is kept with three neighbours of it in flops, so that the events of the cycle
  // select the next values among registered sums. The selection sits after the late release
  // decision, where a shared adder would add a carry chain.
  localparam int unsigned LADDER = 7;
  localparam int unsigned LADDER_ZERO = 2;

  typedef logic [TRK_W:0] owed_t;

  owed_t owed_plus_one_q[NUM_PORTS];
  owed_t owed_plus_two_q[NUM_PORTS];
  owed_t owed_less_one_q[NUM_PORTS];
  owed_t owed_ladder[NUM_PORTS][LADDER];

  assign end_charged = queue_valid ? head_charged_q : ended_valid_q != '0 && first_charged;
  assign stage_uncharge = stage_uncharge_valid_q && !retain;

  // round robin from the source after the one served last
  always_comb begin
    end_uncharge_source = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      end_uncharge_pending[source] = end_uncharge_q[source] != '0;
    end
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      kntb_port_t turn;
      turn = owed_turn_q + kntb_port_t'(offset);
      if (end_uncharge_pending[turn]) end_uncharge_source = turn;
    end
  end

  assign end_uncharge_take = |end_uncharge_pending;
  assign charge_uncharge_valid = stage_uncharge || end_uncharge_take;
  assign charge_uncharge_source = end_uncharge_take ? end_uncharge_source : stage_uncharge_source_q;

  // counts from two below to four above the owed count
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      owed_ladder[source][0] = owed_less_one_q[source] - 1'b1;
      owed_ladder[source][1] = owed_less_one_q[source];
      owed_ladder[source][2] = end_uncharge_q[source];
      owed_ladder[source][3] = owed_plus_one_q[source];
      owed_ladder[source][4] = owed_plus_two_q[source];
      owed_ladder[source][5] = owed_plus_two_q[source] + 1'b1;
      owed_ladder[source][6] = owed_plus_two_q[source] + owed_t'(2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retain_charged_q <= '0;
      owed_turn_q <= '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        end_uncharge_q[source] <= '0;
        owed_plus_one_q[source] <= owed_t'(1);
        owed_plus_two_q[source] <= owed_t'(2);
        owed_less_one_q[source] <= '1;
      end
    end else begin
      if (retain) begin
        retain_charged_q[stage_index_q] <= stage_uncharge_valid_q;
      end
      if (end_uncharge_take) begin
        owed_turn_q <= end_uncharge_source + 1'b1;
      end
      // The release decision and the source of the returned entry arrive late, the source
      // through the tracker, so they only select among four sets of counts formed without them.
      for (int source = 0; source < NUM_PORTS; source++) begin
        logic owed_here;
        logic taken;
        logic staged;
        logic end_here;
        int unsigned step;
        owed_t next_owed[4];
        owed_here = stage_uncharge_valid_q && end_uncharge_take &&
            stage_uncharge_source_q == kntb_port_t'(source);
        taken = end_uncharge_take && end_uncharge_source == kntb_port_t'(source);
        staged = owed_here && !retain;
        end_here = end_charged && end_source == kntb_port_t'(source);
        for (int neighbour = 0; neighbour < 4; neighbour++) begin
          step = taken ? LADDER_ZERO - 1 : LADDER_ZERO;
          case ({staged, end_here})
            2'b11: next_owed[neighbour] = owed_ladder[source][step+neighbour+1];
            2'b00: next_owed[neighbour] = owed_ladder[source][step+neighbour-1];
            default: next_owed[neighbour] = owed_ladder[source][step+neighbour];
          endcase
        end
        owed_less_one_q[source] <= next_owed[0];
        end_uncharge_q[source] <= next_owed[1];
        owed_plus_one_q[source] <= next_owed[2];
        owed_plus_two_q[source] <= next_owed[3];
      end
    end
  end

endmodule
