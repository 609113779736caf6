module kntb_cellbuf_lists
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
    parameter int unsigned QUEUE_SLOTS = 16,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_W = $clog2(NUM_QUEUES),
    localparam int unsigned POP_COUNT_W = $clog2(CBUF_POP_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // client pops
    input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
    output logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    output logic [NUM_PORTS-1:0][POP_COUNT_W-1:0] pop_held,
    output logic [NUM_PORTS-1:0] pop_grant,

    // store reads served ahead of the clients
    input logic walk_valid,
    input logic [QUEUE_SLOTS-1:0] walk_hit,
    input kntb_desc_idx_t walk_idx,
    input logic side_read,
    input logic cells_read,
    input logic pop_hold,

    // store read of this cycle
    output logic pop_valid,
    output kntb_port_t pop_client,
    output kntb_class_e pop_class,
    output logic pop_read,
    output logic client_read,
    output logic [QUEUE_W-1:0] pop_queue,
    output kntb_desc_idx_t pop_idx,

    // appends, detaches and joins
    input logic link_valid,
    input logic [QUEUE_W-1:0] link_queue,
    input kntb_desc_idx_t link_idx,
    input logic [QUEUE_SLOTS-1:0] detach,
    input logic join_append,
    input kntb_desc_idx_t join_tail,

    // link reads of the purge walk
    input kntb_desc_idx_t walk_link_idx,
    input logic walk_link_read,
    output kntb_desc_idx_t walk_link,
    output logic link_error,

    // queue state
    output logic [QUEUE_SLOTS-1:0] queue_nonempty,
    output kntb_desc_idx_t queue_head[NUM_QUEUES],
    output kntb_desc_idx_t queue_tail[NUM_QUEUES]
);

  typedef logic [QUEUE_W-1:0] queue_t;

  // pop requests, one queue per client
  logic [NUM_PORTS-1:0] pop_head_valid;
  kntb_class_e [NUM_PORTS-1:0] pop_head_class;

  for (genvar client = 0; client < NUM_PORTS; client++) begin : gen_pop_queue
    logic [1:0] head_class;
    // the pop queues keep the input register as their head
    logic unused_follow_valid;
    logic [1:0] unused_follow_class;

    kntb_cellbuf_request_queue #(
        .WIDTH(2),
        .DEPTH(CBUF_POP_SLOTS)
    ) u_pop_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .request_valid(egr_cbuf_pop_valid[client]),
        .request_data (egr_cbuf_pop_class[client]),
        .head_valid   (pop_head_valid[client]),
        .head_data    (head_class),
        .head_take    (pop_grant[client]),
        .follow_valid (unused_follow_valid),
        .follow_data  (unused_follow_class),
        .slot_credit  (cbuf_egr_pop_credit[client]),
        .held_count   (pop_held[client])
    );

    assign pop_head_class[client] = kntb_class_e'(head_class);
  end

  // linked lists; every link carries a parity bit. The link after the head is
  // kept in flops and refilled in the cycle after a pop, so a pop reads no
  // link. A second pop of the same queue in that cycle takes the refill value.
  logic [QUEUE_SLOTS-1:0] nonempty_q;
  kntb_desc_idx_t head_q[NUM_QUEUES];
  kntb_desc_idx_t head_next_q[NUM_QUEUES];
  kntb_desc_idx_t tail_q[NUM_QUEUES];
  kntb_desc_idx_t next_q[NUM_DESCS];
  logic next_parity_q[NUM_DESCS];

  logic refill_valid_q;
  queue_t refill_queue_q;
  kntb_desc_idx_t refill_idx_q;
  kntb_desc_idx_t refill_link;
  kntb_desc_idx_t refill_tail;
  logic refill_write;

  // the tail is selected by compare, because the queue index can name a slot past the last queue
  always_comb begin
    refill_tail = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      refill_tail = refill_tail | (tail_q[queue] & {DESC_W{refill_queue_q == queue_t'(queue)}});
    end
  end

  assign refill_link  = next_q[refill_idx_q];
  assign refill_write = refill_valid_q && refill_idx_q != refill_tail;

  // what a pop of each queue would do, from registered state only, so the
  // arbiter only selects
  kntb_desc_idx_t queue_new_head[NUM_QUEUES];
  logic [QUEUE_SLOTS-1:0] queue_last;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_new_head[queue] = (refill_valid_q && refill_queue_q == queue_t'(queue)) ? refill_link
          : head_next_q[queue];
      queue_last[queue] = head_q[queue] == tail_q[queue];
    end
    queue_last[QUEUE_SLOTS-1:NUM_QUEUES] = '0;
  end

  // pop arbitration: the walk first, then the cell reads of an enqueue free and
  // of a client free, then the clients round robin. A request for an empty
  // queue is answered empty.
  logic [PORT_W-1:0] pop_first_q;
  logic [QUEUE_SLOTS-1:0] pop_hit;
  kntb_desc_idx_t pop_new_head;
  logic pop_last;

  always_comb begin
    pop_valid  = 1'b0;
    pop_client = '0;
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      if (pop_head_valid[PORT_W'(pop_first_q+PORT_W'(offset))]) begin
        pop_valid  = 1'b1;
        pop_client = PORT_W'(pop_first_q + PORT_W'(offset));
      end
    end
    pop_valid = pop_valid && !walk_valid && !side_read && !cells_read && !pop_hold;
    pop_grant = '0;
    pop_grant[pop_client] = pop_valid;
    pop_class = pop_head_class[pop_client];
  end

  // the popped queue as a one-hot vector, so the queue state is updated
  // without a decode of the arbiter result
  always_comb begin
    pop_hit = '0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        pop_hit[client*NUM_CLASSES+cls] = pop_grant[client]
            && pop_head_class[client] == kntb_class_e'(cls)
            && nonempty_q[client*NUM_CLASSES+cls];
      end
    end
    client_read = pop_hit != '0;
    pop_read = client_read || walk_valid;
    pop_queue = '0;
    pop_idx = '0;
    pop_new_head = '0;
    pop_last = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      pop_queue = pop_queue | (queue_t'(queue) & {QUEUE_W{pop_hit[queue] || walk_hit[queue]}});
      pop_idx = pop_idx | (head_q[queue] & {DESC_W{pop_hit[queue]}});
      pop_new_head = pop_new_head | (queue_new_head[queue] & {DESC_W{pop_hit[queue]}});
      pop_last = pop_last | (queue_last[queue] && pop_hit[queue]);
    end
    pop_idx = pop_idx | (walk_idx & {DESC_W{walk_valid}});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_first_q <= '0;
    end else if (pop_valid) begin
      pop_first_q <= pop_client + PORT_W'(1);
    end
  end

  // appends; a link written behind a tail that is popped in the same cycle
  // is never read, so the link write does not wait for the pop
  logic link_append;
  logic link_second;
  kntb_desc_idx_t link_tail;

  assign link_append = nonempty_q[link_queue] && !(pop_hit[link_queue] && queue_last[link_queue]);
  // the appended entry becomes the link after the head
  assign link_second = link_append && queue_last[link_queue] && !pop_hit[link_queue];

  always_comb begin
    link_tail = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      link_tail = link_tail | (tail_q[queue] & {DESC_W{link_queue == queue_t'(queue)}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      refill_valid_q <= 1'b0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (pop_hit[queue] && queue_last[queue]) begin
          nonempty_q[queue] <= 1'b0;
        end
      end
      if (link_valid) begin
        nonempty_q[link_queue] <= 1'b1;
      end
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (detach[queue]) begin
          nonempty_q[queue] <= 1'b0;
        end
      end
      refill_valid_q <= client_read && !pop_last;
    end
  end

  always_ff @(posedge clk) begin
    if (client_read && !pop_last) begin
      refill_queue_q <= pop_queue;
      refill_idx_q   <= pop_new_head;
    end
    if (refill_write) begin
      head_next_q[refill_queue_q] <= refill_link;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (pop_hit[queue] && !queue_last[queue]) begin
        head_q[queue] <= queue_new_head[queue];
      end
    end
    if (link_valid) begin
      tail_q[link_queue] <= link_idx;
      if (nonempty_q[link_queue]) begin
        next_q[link_tail] <= link_idx;
        next_parity_q[link_tail] <= ^link_idx;
      end
      if (link_second) begin
        head_next_q[link_queue] <= link_idx;
      end
      if (!link_append) begin
        head_q[link_queue] <= link_idx;
      end
    end else if (join_append) begin
      next_q[join_tail] <= link_idx;
      next_parity_q[join_tail] <= ^link_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbuf_egr_voq_nonempty <= '0;
    end else begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          cbuf_egr_voq_nonempty[dest][cls] <= nonempty_q[dest*NUM_CLASSES+cls];
        end
      end
    end
  end

  // link reads and parity
  assign walk_link = next_q[walk_link_idx];
  assign link_error = (refill_write && (^refill_link != next_parity_q[refill_idx_q]))
      || (walk_link_read && (^walk_link != next_parity_q[walk_link_idx]));

  assign queue_nonempty = nonempty_q;
  assign queue_head = head_q;
  assign queue_tail = tail_q;

endmodule
