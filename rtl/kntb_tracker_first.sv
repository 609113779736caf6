module kntb_tracker_first
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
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
    input logic [ENTRIES-1:0] retained,

    output logic retain,
    output logic end_valid_q,
    output logic [INDEX_W-1:0] end_index_q,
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

  // a held first entry goes back to the free FIFO in the cycle after its read ends
  localparam int unsigned CANDIDATES = 3;
  localparam int unsigned BY_RELEASE = 0;
  localparam int unsigned BY_LEAVE = 1;
  localparam int unsigned BY_CANCEL = 2;

  index_t cancel_first;
  index_t candidate[CANDIDATES];
  logic [NUM_PORTS-1:0] open_after;
  logic [CANDIDATES-1:0] alive;
  logic end_by_leave;
  logic end_by_cancel;

  always_comb begin
    cancel_first = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (cancel_open[source]) cancel_first = open_first[source];
    end
  end

  // A read stays alive while one of its entries is active or it is still being issued, both
  // taken after the events of this cycle.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      open_after[source] = open_chain[source] && !cancel_open[source] &&
          !(alloc_fire && alloc_source == kntb_port_t'(source) && alloc_last);
    end
    candidate[BY_RELEASE] = release_index;
    candidate[BY_LEAVE]   = leave_first;
    candidate[BY_CANCEL]  = cancel_first;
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

  // A cancel can come in the cycle after the last entry of the read stopped being active, so an
  // entry returned in this cycle is not taken again.
  assign end_by_leave = leave_valid && retained[leave_first] && !alive[BY_LEAVE] &&
      !(end_valid_q && end_index_q == leave_first);
  assign end_by_cancel = |(cancel_open & open_chain) && retained[cancel_first] &&
      !alive[BY_CANCEL] && !(end_valid_q && end_index_q == cancel_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
      end_index_q <= '0;
    end else begin
      end_valid_q <= end_by_leave || end_by_cancel;
      end_index_q <= end_by_leave ? leave_first : cancel_first;
    end
  end

endmodule
