module kntb_cellbuf_purge
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned QUEUE_SLOTS = 16,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // from the containment sequencer
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    output logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,

    // registered by the queues
    input logic [NUM_PORTS-1:0] port_unavail,

    // live queue state and the link of this cycle
    input logic [QUEUE_SLOTS-1:0] queue_nonempty,
    input kntb_desc_idx_t queue_head[NUM_QUEUES],
    input kntb_desc_idx_t queue_tail[NUM_QUEUES],
    input logic link_valid,
    input logic [QUEUE_SLOTS-1:0] link_hit,
    input kntb_desc_idx_t link_idx,
    input logic list_free,
    input logic internal_busy,
    // links toward each port still in the enqueue port and stages, registered
    input logic [NUM_PORTS-1:0] enq_pending,

    // queues of ports still unavailable after their purge began; a link into
    // one of them joins its detached list, or starts one, and never the live queue
    output logic [QUEUE_SLOTS-1:0] closed,
    input logic [QUEUE_SLOTS-1:0] join_hit,
    input kntb_desc_idx_t join_idx,
    output logic join_append,
    output kntb_desc_idx_t join_tail,
    // a read that would join a live list of the other outcome waits until that list is walked
    output logic [QUEUE_SLOTS-1:0] join_wait,

    // queues taken over by the walk in this cycle; the live queues are empty
    // from the next cycle on
    output logic [QUEUE_SLOTS-1:0] detach,
    // no client pop in a cycle that may detach, from a flop of its own
    output logic pop_hold,

    // one descriptor per cycle at most, ahead of every client pop
    output logic walk_valid,
    output logic [QUEUE_SLOTS-1:0] walk_hit,
    output kntb_desc_idx_t walk_idx,
    // a walked read toward another port is answered, every other descriptor freed
    output logic walk_answer_reads,

    // link after the descriptor walked in the cycle before
    output kntb_desc_idx_t walk_link_idx,
    output logic walk_link_read,
    input kntb_desc_idx_t walk_link,

    // the local queue is detached by the fence purge of this port
    output logic local_closed,

    output logic busy
);

  localparam logic [QUEUE_SLOTS-1:0] FIRST_QUEUE = QUEUE_SLOTS'(1);
  localparam int unsigned LOCAL_QUEUE = PORT * NUM_CLASSES + int'(LOCAL_QUEUE_CLASS);

  logic [NUM_PORTS-1:0] purge_q;
  logic [NUM_PORTS-1:0] fence_q;
  logic pop_hold_q;
  // one-hot, so the walked queue is found without a decode
  logic [QUEUE_SLOTS-1:0] cursor_q;
  logic [NUM_PORTS-1:0] done_q;
  logic local_closed_q;
  logic [NUM_PORTS-1:0] closed_port_q;

  // detached lists
  logic [QUEUE_SLOTS-1:0] list_live_q;
  logic [QUEUE_SLOTS-1:0] list_answer_q;
  kntb_desc_idx_t list_head_q[NUM_QUEUES];
  kntb_desc_idx_t list_tail_q[NUM_QUEUES];
  logic step_q;
  logic step_more_q;
  kntb_desc_idx_t step_idx_q;

  // purges in progress
  logic [NUM_PORTS-1:0][QUEUE_SLOTS-1:0] port_lists_q;
  logic [NUM_PORTS-1:0] port_walk_q;
  logic [NUM_PORTS-1:0] port_drain_q;
  logic [NUM_PORTS-1:0] port_walked;
  logic [NUM_PORTS-1:0] port_rejoined;
  logic [NUM_PORTS-1:0][1:0] port_owed_q;
  logic [NUM_PORTS-1:0] port_repeat;
  logic drain_hold;

  logic [NUM_PORTS-1:0][QUEUE_SLOTS-1:0] join_target;
  logic [QUEUE_SLOTS-1:0] answer_target;
  logic [QUEUE_SLOTS-1:0] free_target;
  logic [QUEUE_SLOTS-1:0] closed_answer;
  logic [QUEUE_SLOTS-1:0] closed_free;
  logic [QUEUE_SLOTS-1:0] join_start;
  logic [QUEUE_SLOTS-1:0] read_queues;
  logic join_cursor;
  logic cursor_live;
  logic cursor_last;
  kntb_desc_idx_t cursor_tail;
  logic walk_last;

  // registered on entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
      fence_q <= '0;
      pop_hold_q <= 1'b0;
    end else begin
      purge_q <= ctn_purge;
      fence_q <= ctn_purge_fence;
      pop_hold_q <= ctn_purge != '0;
    end
  end

  // queues of a purged port in every other buffer; in the port's own buffer,
  // its non-posted queues, and for an event also its posted queues and the
  // local queue
  always_comb begin
    join_target = '0;
    answer_target = '0;
    free_target = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (port != PORT) begin
            join_target[port][dest*NUM_CLASSES+cls] = purge_q[port] && dest == port;
          end else begin
            join_target[port][dest*NUM_CLASSES+cls] = purge_q[port] && (
                (dest != PORT && cls == int'(CLS_NP))
                || (fence_q[port] && dest != PORT && cls == int'(CLS_P))
                || (fence_q[port] && dest == PORT && cls == int'(LOCAL_QUEUE_CLASS)));
          end
        end
      end
      if (port != PORT) begin
        answer_target = answer_target | join_target[port];
      end else begin
        free_target = join_target[port];
      end
    end
  end

  // A TLP whose enqueue was decided before its port became unavailable can
  // reach the links after the purge detached its queue. Such a port stays
  // closed until it is available again, so the walk takes every late link.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_port_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!port_unavail[port]) begin
          closed_port_q[port] <= 1'b0;
        end else if (join_target[port] != '0) begin
          closed_port_q[port] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    closed_answer = '0;
    closed_free   = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != PORT) begin
        closed_answer = closed_answer | (closed_port_q[port] ? port_lists_q[port] : '0);
      end else begin
        closed_free = closed_port_q[port] ? port_lists_q[port] : '0;
      end
    end
  end

  assign closed = closed_answer | closed_free;

  always_comb begin
    read_queues = '0;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      read_queues[dest*NUM_CLASSES+int'(CLS_NP)] = 1'b1;
    end
  end

  // Whether a read is answered or freed is kept per list, but a queue closed by a purge of this
  // port stays closed by the purge of its destination after this port is released. A read that
  // links then must be answered, so it may not join a list of freed reads that the walk has not
  // finished.
  assign join_wait = closed & read_queues & list_live_q
      & (list_answer_q ^ (closed_answer & ~closed_free));
  assign join_start = join_hit & ~list_live_q & ~detach;
  assign join_append = (join_hit & list_live_q) != '0;
  assign join_cursor = (join_hit & cursor_q) != '0;

  always_comb begin
    join_tail = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      join_tail = join_tail | (list_tail_q[queue] & {DESC_W{join_hit[queue]}});
    end
  end

  // A queue that an earlier purge still holds detached is shared, not taken
  // again. Its live queue is empty, because both ports are unavailable.
  assign detach = (answer_target | free_target) & ~list_live_q;
  assign pop_hold = pop_hold_q;

  // a link into a queue in the cycle it is detached joins the detached list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_live_q <= '0;
      list_answer_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (detach[queue]) begin
          list_live_q[queue] <= queue_nonempty[queue] || (link_valid && link_hit[queue]);
        end else if (join_start[queue]) begin
          list_live_q[queue] <= 1'b1;
        end else if (walk_valid && cursor_q[queue] && walk_last) begin
          list_live_q[queue] <= 1'b0;
        end
      end

      // reads of a port that is itself fenced are freed, not answered, also
      // when a later purge of their destination detaches the queue again
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (free_target[queue]) begin
          list_answer_q[queue] <= 1'b0;
        end else if (detach[queue]) begin
          list_answer_q[queue] <= answer_target[queue] && !closed_free[queue];
        end else if (join_start[queue]) begin
          list_answer_q[queue] <= closed_answer[queue] && !closed_free[queue];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_head_q <= '{default: '0};
      list_tail_q <= '{default: '0};
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (detach[queue]) begin
          list_head_q[queue] <= queue_nonempty[queue] ? queue_head[queue] : link_idx;
          list_tail_q[queue] <= (link_valid && link_hit[queue]) ? link_idx : queue_tail[queue];
        end else begin
          if (join_start[queue]) begin
            list_head_q[queue] <= join_idx;
          end else if (step_more_q && cursor_q[queue]) begin
            list_head_q[queue] <= walk_link;
          end
          if (join_hit[queue]) begin
            list_tail_q[queue] <= join_idx;
          end
        end
      end
    end
  end

  // the head of the walked list moves in the cycle after the step, when its
  // link has been read; the walk takes no step in that cycle, nor in a cycle
  // that appends to the walked list
  always_comb begin
    walk_idx = '0;
    cursor_tail = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      walk_idx = walk_idx | (list_head_q[queue] & {DESC_W{cursor_q[queue]}});
      cursor_tail = cursor_tail | (list_tail_q[queue] & {DESC_W{cursor_q[queue]}});
    end
    walk_last = walk_idx == cursor_tail;
  end

  assign cursor_live = (cursor_q & list_live_q) != '0;
  assign cursor_last = cursor_q[NUM_QUEUES-1];
  assign walk_valid = cursor_live && list_free && !step_q && !drain_hold && !join_cursor;
  assign walk_hit = walk_valid ? cursor_q : '0;
  assign walk_answer_reads = (cursor_q & list_answer_q) != '0;
  assign walk_link_idx = step_idx_q;
  assign walk_link_read = step_more_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
      step_more_q <= 1'b0;
    end else begin
      step_q <= walk_valid;
      step_more_q <= walk_valid && !walk_last;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid) begin
      step_idx_q <= walk_idx;
    end
  end

  // the cursor goes round the queues without stopping, so a port that joins
  // a walk in progress is covered by one pass from where the cursor stands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= FIRST_QUEUE;
    end else if (!cursor_live && !step_q) begin
      cursor_q <= cursor_last ? FIRST_QUEUE : cursor_q << 1;
    end
  end

  // A port is walked once none of its lists is live and no link toward it
  // waits in the enqueue stages, because the queues of the port reopen after
  // its release. A block of this port leaves the local queue open, and its
  // host may still send toward it, so links toward it do not hold the block.
  // A port is answered when the descriptors and cells in flight have drained.
  // The walk takes no step while a port drains, so the drain ends whatever
  // other purges are open. A late link that makes one of its lists live again
  // sends the port back to the walk.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_walked[port] = port_walk_q[port] && (port_lists_q[port] & list_live_q) == '0
          && !(enq_pending[port] && (port != PORT || port_lists_q[port][LOCAL_QUEUE]));
      port_rejoined[port] = port_drain_q[port]
          && (port_lists_q[port] & (list_live_q | join_hit)) != '0;
    end
  end

  assign drain_hold = port_drain_q != '0;

  // A fence pulse that arrives while the block purge of its port is walked
  // takes the walk over, and both pulses are answered after it.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_repeat[port] = !purge_q[port] && !port_walk_q[port] && !port_drain_q[port] &&
          port_owed_q[port] != {1'b0, done_q[port]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_lists_q <= '0;
      port_walk_q <= '0;
      port_drain_q <= '0;
      port_owed_q <= '0;
      done_q <= '0;
    end else begin
      done_q <= port_repeat;
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_owed_q[port] <= port_owed_q[port] + 2'(purge_q[port]) - 2'(done_q[port]);
        if (purge_q[port]) begin
          port_lists_q[port] <= join_target[port];
          port_walk_q[port] <= 1'b1;
        end else if (port_walked[port]) begin
          port_walk_q[port] <= 1'b0;
          port_drain_q[port] <= 1'b1;
        end else if (port_rejoined[port]) begin
          port_walk_q[port]  <= 1'b1;
          port_drain_q[port] <= 1'b0;
        end else if (port_drain_q[port] && !step_q && !internal_busy) begin
          port_drain_q[port] <= 1'b0;
          done_q[port] <= 1'b1;
        end
      end
    end
  end

  // Answers toward the fenced port are freed until the port is available
  // again, because a peer egress can still answer reads of the host from
  // before its reset after this purge was answered. The answer to a block
  // purge that drains under the fence leaves it closed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_closed_q <= 1'b0;
    end else if (purge_q[PORT] && fence_q[PORT]) begin
      local_closed_q <= 1'b1;
    end else if (!port_unavail[PORT] && (port_owed_q[PORT] == '0
        || (done_q[PORT] && port_owed_q[PORT] == 2'd1))) begin
      local_closed_q <= 1'b0;
    end
  end

  assign local_closed = local_closed_q;
  assign cbuf_ctn_purge_done = done_q;
  assign busy = list_live_q != '0 || port_walk_q != '0 || port_drain_q != '0;

endmodule
