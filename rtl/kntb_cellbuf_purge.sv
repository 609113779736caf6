module kntb_cellbuf_purge
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned QUEUE_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    // from the containment sequencer
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic ctn_purge_fence,
    output logic cbuf_ctn_purge_done,

    // queue state
    input logic [QUEUE_SLOTS-1:0] queue_nonempty,
    input logic list_free,
    input logic internal_busy,

    // one descriptor per cycle, ahead of every client pop
    output logic walk_valid,
    output logic [QUEUE_SLOTS-1:0] walk_hit,
    // a walked read toward another port is answered, every other descriptor freed
    output logic walk_answer_reads,

    output logic busy
);

  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam logic [QUEUE_SLOTS-1:0] FIRST_QUEUE = QUEUE_SLOTS'(1);

  typedef enum logic [1:0] {
    PURGE_IDLE,
    PURGE_WALK,
    PURGE_DRAIN
  } purge_state_e;

  purge_state_e state_q;
  logic [NUM_PORTS-1:0] purge_q;
  logic fence_q;
  logic [QUEUE_SLOTS-1:0] target_q;
  // one-hot, so the walked queue is found without a decode
  logic [QUEUE_SLOTS-1:0] cursor_q;
  logic answer_reads_q;
  logic done_q;

  logic start;
  kntb_port_t start_port;
  logic [QUEUE_SLOTS-1:0] start_target;
  logic cursor_live;
  logic cursor_last;

  // registered on entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
      fence_q <= 1'b0;
    end else begin
      purge_q <= ctn_purge;
      fence_q <= ctn_purge_fence;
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

  assign cursor_live = (cursor_q & target_q & queue_nonempty) != '0;
  assign cursor_last = cursor_q[NUM_QUEUES-1];
  assign walk_valid = state_q == PURGE_WALK && cursor_live && list_free;
  assign walk_hit = walk_valid ? cursor_q : '0;
  assign walk_answer_reads = answer_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PURGE_IDLE;
      target_q <= '0;
      cursor_q <= FIRST_QUEUE;
      answer_reads_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        PURGE_IDLE: begin
          if (start) begin
            state_q <= PURGE_WALK;
            target_q <= start_target;
            cursor_q <= FIRST_QUEUE;
            answer_reads_q <= start_port != kntb_port_t'(PORT);
          end
        end
        PURGE_WALK: begin
          if (!cursor_live) begin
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
