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
    input kntb_port_t alloc_source,
    input logic alloc_last,

    // entry that stops being active in this cycle
    input logic leave_valid,
    input logic [INDEX_W-1:0] leave_index,

    // chains being issued
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [  INDEX_W-1:0] open_first [NUM_PORTS],
    input logic [NUM_PORTS-1:0] cancel_open,

    // release of the cycle, and the entries held for their reads
    input logic release_valid,
    input logic [INDEX_W-1:0] release_index,
    input logic [TRK_GEN_W-1:0] release_generation,
    input logic [ENTRIES-1:0] retained,
    input logic uncharge_valid,
    input kntb_port_t uncharge_source,
    input kntb_port_t end_source,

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
    output logic [ENTRIES-1:0] retain_charged_q,
    output logic [TRK_W:0] end_uncharge_q[NUM_PORTS],

    // uncharge toward the counts
    output logic charge_uncharge_valid,
    output kntb_port_t charge_uncharge_source,

    output logic [INDEX_W-1:0] entry_first_q[ENTRIES],
    output logic [TRK_LIVE_W-1:0] live_q[ENTRIES]
);

  typedef logic [INDEX_W-1:0] index_t;

  // active entries of every read, counted at the entry of its first sub-request
  logic [ENTRIES-1:0] live_inc;
  logic [ENTRIES-1:0] live_dec;
  index_t leave_first;

  assign leave_first = entry_first_q[leave_index];

  always_comb begin
    live_inc = '0;
    live_dec = '0;
    if (alloc_fire && alloc_active) live_inc[alloc_first] = 1'b1;
    if (leave_valid) live_dec[leave_first] = 1'b1;
  end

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

  // A read stays alive while one of its entries is active or it is still being issued, both
  // taken after the events of this cycle.
  localparam int unsigned ENDS = 1 + NUM_PORTS;
  localparam int unsigned CANDIDATES = ENDS + 1;
  localparam int unsigned BY_LEAVE = 0;
  localparam int unsigned BY_RELEASE = ENDS;
  // the queue never lists an entry twice, so a small tracker needs no more slots than entries
  localparam int unsigned RETURN_DEPTH = (ENTRIES < TRK_RETURN_DEPTH) ? ENTRIES : TRK_RETURN_DEPTH;
  localparam int unsigned RETURN_PTR_W = $clog2(RETURN_DEPTH) + 1;

  typedef logic [RETURN_PTR_W-1:0] return_ptr_t;

  logic [NUM_PORTS-1:0] open_after;
  index_t candidate[CANDIDATES];
  logic [CANDIDATES-1:0] candidate_valid;
  logic [CANDIDATES-1:0] alive;
  logic [ENDS-1:0] ends;

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      open_after[source] = open_chain[source] && !cancel_open[source] &&
          !(alloc_fire && alloc_source == kntb_port_t'(source) && alloc_last);
    end
    candidate[BY_LEAVE] = leave_first;
    candidate_valid[BY_LEAVE] = leave_valid;
    for (int source = 0; source < NUM_PORTS; source++) begin
      candidate[1+source] = open_first[source];
      candidate_valid[1+source] = cancel_open[source] && open_chain[source];
    end
    candidate[BY_RELEASE] = release_index;
    candidate_valid[BY_RELEASE] = release_valid;
    for (int k = 0; k < CANDIDATES; k++) begin
      logic [TRK_LIVE_W:0] count;
      count = (TRK_LIVE_W + 1)'(live_q[candidate[k]]) + (TRK_LIVE_W + 1)'(live_inc[candidate[k]]) -
          (TRK_LIVE_W + 1)'(live_dec[candidate[k]]);
      alive[k] = count != '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (open_after[source] && open_first[source] == candidate[k]) alive[k] = 1'b1;
      end
    end
  end

  // the first entry of a read that is still alive is held instead of released
  assign retain = release_valid && entry_first_q[release_index] == release_index &&
      alive[BY_RELEASE];

  // Every release reaches the free FIFO, or the retained state, a cycle later from these flops, so
  // that the retain decision ends here and not in the FIFO pointers or the entry state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
      retain_q <= 1'b0;
      push_index_q <= '0;
      push_generation_q <= '0;
    end else begin
      push_valid_q <= release_valid && !retain;
      retain_q <= retain;
      if (release_valid) begin
        push_index_q <= release_index;
        push_generation_q <= release_generation;
      end
    end
  end

  // return queue
  // A leave and the cancels of the cycle can end several reads at once, while the free FIFO
  // takes one of them per cycle, so the ended first entries wait here. An entry is listed until
  // the cycle in which it leaves the queue, so no later event of its read returns it again.
  index_t return_slot_q[RETURN_DEPTH];
  return_ptr_t return_rd_ptr_q;
  return_ptr_t return_wr_ptr_q;
  return_ptr_t return_count;
  logic [RETURN_DEPTH-1:0] slot_listed;

  always_comb begin
    return_listed = '0;
    for (int slot = 0; slot < RETURN_DEPTH; slot++) begin
      return_ptr_t offset;
      offset = return_ptr_t'(slot) - return_rd_ptr_q;
      slot_listed[slot] = (offset & return_ptr_t'(RETURN_DEPTH - 1)) < return_count;
      if (slot_listed[slot]) return_listed[return_slot_q[slot]] = 1'b1;
    end
  end

  // an entry retained in the cycle before is not marked in the entry state yet
  always_comb begin
    for (int k = 0; k < ENDS; k++) begin
      ends[k] = candidate_valid[k] && !alive[k] && !return_listed[candidate[k]] &&
          (retained[candidate[k]] || (retain_q && push_index_q == candidate[k]));
      for (int earlier = 0; earlier < k; earlier++) begin
        if (ends[earlier] && candidate[earlier] == candidate[k]) ends[k] = 1'b0;
      end
    end
  end

  assign return_count = return_wr_ptr_q - return_rd_ptr_q;
  assign return_count_q = RETURN_COUNT_W'(return_count);
  assign end_valid_q = return_count != '0;
  assign end_index_q = return_slot_q[return_rd_ptr_q[RETURN_PTR_W-2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < RETURN_DEPTH; slot++) begin
        return_slot_q[slot] <= '0;
      end
      return_rd_ptr_q <= '0;
      return_wr_ptr_q <= '0;
    end else begin
      return_ptr_t write_ptr;
      write_ptr = return_wr_ptr_q;
      for (int k = 0; k < ENDS; k++) begin
        if (ends[k]) begin
          return_slot_q[write_ptr[RETURN_PTR_W-2:0]] <= candidate[k];
          write_ptr = write_ptr + 1'b1;
        end
      end
      return_wr_ptr_q <= write_ptr;
      if (end_valid_q) begin
        return_rd_ptr_q <= return_rd_ptr_q + 1'b1;
      end
    end
  end

  // charge of held first entries
  // A first entry that stops being active keeps its charge while it is held, so that a source's
  // held entries come out of its own reservation and the shared pool. The uncharge of a returned
  // entry waits for a cycle without another uncharge, which only makes availability late.
  logic [NUM_PORTS-1:0] end_uncharge_pending;
  logic end_uncharge_take;
  kntb_port_t end_uncharge_source;
  logic end_charged;

  assign end_charged = end_valid_q && retain_charged_q[end_index_q];

  always_comb begin
    end_uncharge_source = '0;
    for (int source = NUM_PORTS - 1; source >= 0; source--) begin
      end_uncharge_pending[source] = end_uncharge_q[source] != '0;
      if (end_uncharge_pending[source]) end_uncharge_source = kntb_port_t'(source);
    end
  end

  assign end_uncharge_take = !(uncharge_valid && !retain) && |end_uncharge_pending;
  assign charge_uncharge_valid = (uncharge_valid && !retain) || end_uncharge_take;
  assign charge_uncharge_source = end_uncharge_take ? end_uncharge_source : uncharge_source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retain_charged_q <= '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        end_uncharge_q[source] <= '0;
      end
    end else begin
      if (retain) begin
        retain_charged_q[release_index] <= uncharge_valid;
      end
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (end_charged && end_source == kntb_port_t'(source) &&
            !(end_uncharge_take && end_uncharge_source == kntb_port_t'(source))) begin
          end_uncharge_q[source] <= end_uncharge_q[source] + 1'b1;
        end else if (!(end_charged && end_source == kntb_port_t'(source)) &&
                     end_uncharge_take && end_uncharge_source == kntb_port_t'(source)) begin
          end_uncharge_q[source] <= end_uncharge_q[source] - 1'b1;
        end
      end
    end
  end

endmodule
