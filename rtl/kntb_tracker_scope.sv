module kntb_tracker_scope
  import kntb_pkg::*;
#(
    parameter  int unsigned PORT = 0,
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // pulses and the engine's steps
    input logic [NUM_PORTS-1:0] purge_request,
    input logic [NUM_PORTS-1:0] purge_fence,
    input logic purge_take,
    input logic walk_exit,
    input logic purge_source_advance,
    input logic purge_done_next,

    // reads of the own port's purge left for want of room, and room for one of them
    input logic own_left,
    input logic own_again,

    // reads of the own port's fence held on the lists of requesters without room
    input logic own_listed,

    // scopes
    output logic [NUM_PORTS-1:0] purge_pending_q,
    output logic [NUM_PORTS-1:0] walk_scope_q,
    output logic [NUM_PORTS-1:0] open_scope_q,
    output logic [NUM_PORTS-1:0] purged_source,
    output logic walk_fence,
    output logic walk_block,
    output logic open_own,
    output logic own_join,

    // walk position
    output logic [NUM_PORTS-1:0] walk_last,
    output logic [INDEX_W-1:0] purge_index_q,
    output kntb_port_t purge_source_q,
    output logic [INDEX_W-1:0] block_walk_start,

    output logic [NUM_PORTS-1:0] purge_done,
    output logic [NUM_PORTS-1:0] purge_frozen
);

  typedef logic [INDEX_W-1:0] index_t;

  logic [NUM_PORTS-1:0] pending_fence_q;
  logic [NUM_PORTS-1:0] purge_fence_q;
  logic [NUM_PORTS-1:0][1:0] purge_owed_q;
  logic [NUM_PORTS-1:0] purge_busy;
  logic [NUM_PORTS-1:0] purge_repeat;
  index_t walk_start_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] pending_freeze;
  logic [NUM_PORTS-1:0] purge_freeze;
  logic [NUM_PORTS-1:0] walk_finish;
  logic [NUM_PORTS-1:0] purge_done_q;
  logic open_start;
  logic own_wait_q;
  logic own_stays;
  logic own_settled;
  logic [NUM_PORTS-1:0] own_again_mask;

  // The fence of a pending purge is kept apart from that of the purge being worked on, because
  // the fence of the own port can arrive while its block walk is still open. A block of the own
  // port freezes no lookup.
  always_comb begin
    pending_freeze = '1;
    pending_freeze[PORT] = pending_fence_q[PORT];
    purge_freeze = '1;
    purge_freeze[PORT] = purge_fence_q[PORT];
  end

  assign purged_source = walk_scope_q | open_scope_q | purge_pending_q;
  assign walk_fence = walk_scope_q[PORT] && purge_fence_q[PORT];
  assign walk_block = walk_scope_q[PORT] && !purge_fence_q[PORT];
  assign open_own = open_scope_q[PORT];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      walk_last[port] = walk_scope_q[port] && walk_start_q[port] == purge_index_q + 1'b1;
      walk_finish[port] = walk_exit && walk_last[port];
    end
  end

  // ports answered by the next pass over the open chains
  assign open_start = walk_exit && walk_finish != '0;

  // An own-port purge that left reads for want of room is not answered. It waits, off the walk,
  // until one of the requesters it left has room or has been given up, and then takes a new
  // pass from wherever the walk stands. Reads that a fence put on the lists need no new pass,
  // so the purge is answered once every list is empty and nothing was left.
  assign own_stays = purge_done_next && open_scope_q[PORT] && (own_left || own_listed);
  assign own_settled = own_wait_q && !own_left && !own_listed;
  assign own_again_mask = NUM_PORTS'(own_again && own_wait_q) << PORT;
  assign own_join = (purge_take || walk_exit) && purge_pending_q[PORT];

  // scopes and walk position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_pending_q <= '0;
      pending_fence_q <= '0;
      purge_fence_q <= '0;
      purge_owed_q <= '0;
      walk_scope_q <= '0;
      open_scope_q <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        walk_start_q[port] <= '0;
      end
      purge_source_q <= '0;
      purge_index_q <= '0;
      purge_done_q <= '0;
      own_wait_q <= 1'b0;
    end else begin
      // purge requests wait for the engine to be idle or between two walk steps
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (purge_request[port]) begin
          pending_fence_q[port] <= purge_fence[port];
        end else if (own_again_mask[port]) begin
          pending_fence_q[port] <= purge_fence_q[port];
        end
        if ((purge_take || walk_exit) && purge_pending_q[port]) begin
          purge_fence_q[port] <= pending_fence_q[port];
          walk_start_q[port] <= walk_exit ? purge_index_q + 1'b1 : purge_index_q;
        end
        purge_owed_q[port] <= purge_owed_q[port] + 2'(purge_request[port]) - 2'(purge_done_q[port]);
      end
      if (purge_take || walk_exit) begin
        purge_pending_q <= purge_request | own_again_mask;
        walk_scope_q <= (walk_scope_q & ~walk_finish) | purge_pending_q;
      end else begin
        purge_pending_q <= purge_pending_q | purge_request | own_again_mask;
      end
      if (own_stays && !purge_request[PORT]) begin
        own_wait_q <= 1'b1;
      end else if (purge_request[PORT] || own_again_mask[PORT] || own_join || own_settled) begin
        own_wait_q <= 1'b0;
      end
      if (open_start) begin
        open_scope_q <= walk_finish;
        purge_source_q <= '0;
      end else if (purge_done_next) begin
        open_scope_q <= '0;
      end
      if (walk_exit) begin
        purge_index_q <= purge_index_q + 1'b1;
      end
      if (purge_source_advance) begin
        purge_source_q <= purge_source_q + 1'b1;
      end
      purge_done_q <= (purge_done_next ? open_scope_q & ~(NUM_PORTS'(own_stays) << PORT) : '0) |
          (NUM_PORTS'(own_settled) << PORT) | purge_repeat;
    end
  end

  // A pulse that arrives while a purge of its port is pending or in the walk joins that purge,
  // and its answer follows the first one once nothing of the port is left open.
  assign purge_busy = purge_pending_q | walk_scope_q | open_scope_q | purge_request |
      (NUM_PORTS'(own_wait_q || own_listed) << PORT);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_repeat[port] = !purge_busy[port] && purge_owed_q[port] != {1'b0, purge_done_q[port]};
    end
  end

  assign purge_done = purge_done_q;
  assign purge_frozen = ((walk_scope_q | open_scope_q) & purge_freeze) |
      (purge_pending_q & pending_freeze) |
      (NUM_PORTS'((own_wait_q && purge_fence_q[PORT]) || own_listed) << PORT);
  assign block_walk_start = walk_start_q[PORT];

endmodule
