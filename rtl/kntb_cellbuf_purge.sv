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
    input logic ctn_purge_fence,
    output logic cbuf_ctn_purge_done,

    // live queue state and the link of this cycle
    input logic [QUEUE_SLOTS-1:0] queue_nonempty,
    input kntb_desc_idx_t queue_head[NUM_QUEUES],
    input kntb_desc_idx_t queue_tail[NUM_QUEUES],
    input logic link_valid,
    input logic [QUEUE_SLOTS-1:0] link_hit,
    input kntb_desc_idx_t link_idx,
    input logic list_free,
    input logic internal_busy,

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

    output logic busy
);

  localparam logic [QUEUE_SLOTS-1:0] FIRST_QUEUE = QUEUE_SLOTS'(1);

  typedef enum logic [1:0] {
    PURGE_IDLE,
    PURGE_WALK,
    PURGE_DRAIN
  } purge_state_e;

  purge_state_e state_q;
  logic [NUM_PORTS-1:0] purge_q;
  logic fence_q;
  logic pop_hold_q;
  // one-hot, so the walked queue is found without a decode
  logic [QUEUE_SLOTS-1:0] cursor_q;
  logic answer_reads_q;
  logic done_q;

  // detached lists
  logic [QUEUE_SLOTS-1:0] list_live_q;
  kntb_desc_idx_t list_head_q[NUM_QUEUES];
  kntb_desc_idx_t list_tail_q[NUM_QUEUES];
  logic step_q;
  logic step_more_q;
  kntb_desc_idx_t step_idx_q;

  logic start;
  kntb_port_t start_port;
  logic [QUEUE_SLOTS-1:0] start_target;
  logic cursor_live;
  logic cursor_last;
  kntb_desc_idx_t cursor_tail;
  logic walk_last;

  // registered on entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
      fence_q <= 1'b0;
      pop_hold_q <= 1'b0;
    end else begin
      purge_q <= ctn_purge;
      fence_q <= ctn_purge_fence;
      pop_hold_q <= ctn_purge != '0;
    end
  end

  // queues of the port in every other buffer; in the port's own buffer, for
  // an event, its posted and non-posted queues and the local queue
  always_comb begin
    start = purge_q != '0 && state_q == PURGE_IDLE;
    start_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (purge_q[port]) begin
        start_port = kntb_port_t'(port);
      end
    end
    start_target = '0;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (start_port != kntb_port_t'(PORT)) begin
          start_target[dest*NUM_CLASSES+cls] = dest == int'(start_port);
        end else if (fence_q) begin
          start_target[dest*NUM_CLASSES+cls] = (dest != PORT && cls != int'(CLS_CPL))
              || (dest == PORT && cls == int'(LOCAL_QUEUE_CLASS));
        end
      end
    end
  end

  assign detach   = start ? start_target : '0;
  assign pop_hold = pop_hold_q;

  // a link into a queue in the cycle it is detached joins the detached list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_live_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (detach[queue]) begin
          list_live_q[queue] <= queue_nonempty[queue] || (link_valid && link_hit[queue]);
        end else if (walk_valid && cursor_q[queue] && walk_last) begin
          list_live_q[queue] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (detach[queue]) begin
        list_head_q[queue] <= queue_nonempty[queue] ? queue_head[queue] : link_idx;
        list_tail_q[queue] <= (link_valid && link_hit[queue]) ? link_idx : queue_tail[queue];
      end else if (step_more_q && cursor_q[queue]) begin
        list_head_q[queue] <= walk_link;
      end
    end
  end

  // the head of the walked list moves in the cycle after the step, when its
  // link has been read; the walk takes no step in that cycle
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
  assign walk_valid = state_q == PURGE_WALK && cursor_live && list_free && !step_q;
  assign walk_hit = walk_valid ? cursor_q : '0;
  assign walk_answer_reads = answer_reads_q;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PURGE_IDLE;
      cursor_q <= FIRST_QUEUE;
      answer_reads_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        PURGE_IDLE: begin
          if (start) begin
            state_q <= PURGE_WALK;
            cursor_q <= FIRST_QUEUE;
            answer_reads_q <= start_port != kntb_port_t'(PORT);
          end
        end
        PURGE_WALK: begin
          if (!cursor_live && !step_q) begin
            if (cursor_last) begin
              state_q <= PURGE_DRAIN;
            end else begin
              cursor_q <= cursor_q << 1;
            end
          end
        end
        PURGE_DRAIN: begin
          if (!internal_busy) begin
            state_q <= PURGE_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= PURGE_IDLE;
      endcase
    end
  end

  assign cbuf_ctn_purge_done = done_q;
  assign busy = state_q != PURGE_IDLE;

endmodule
