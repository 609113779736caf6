module order_harness
  import kntb_pkg::*;
(
  input logic clk,
  input logic enqueue_req,
  input logic retire_req,
  input logic load_req,
  input logic grant_req,
  input logic order_free
);

  localparam int unsigned SEQ_BITS = 3;
  localparam int unsigned GHOST_W = 5;
  localparam int unsigned SOURCE = 1;
  localparam int unsigned AGE_LIMIT = 12;

  logic [1:0] reset_count = '0;
  logic rst_n;
  logic [SEQ_BITS-1:0] enq_q;
  logic [GHOST_W-1:0] ghost_enq_q;
  logic [GHOST_W-1:0] ghost_retired_q;
  logic [GHOST_W-1:0] outstanding;
  logic head_valid_q;
  logic head_valid_d;
  logic [SEQ_BITS-1:0] head_stamp_q;
  logic [SEQ_BITS-1:0] head_stamp_d;
  logic head_free_q;
  logic head_free_d;
  logic [GHOST_W-1:0] head_ghost_q;
  logic [GHOST_W-1:0] head_ghost_d;
  logic second_valid_q;
  logic second_valid_d;
  logic [SEQ_BITS-1:0] second_stamp_q;
  logic second_free_q;
  logic [GHOST_W-1:0] second_ghost_q;
  logic second_load;
  kntb_sched_pkg::kntb_head_select_e select;
  logic enqueue;
  logic retire;
  logic grant;
  logic met;
  logic drained_q;
  logic truly_met_q;

  logic [NUM_PORTS-1:0][SEQ_BITS-1:0] enq_seq;
  logic [NUM_PORTS-1:0] retire_vec;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] valid_next;
  kntb_sched_pkg::kntb_head_select_e [NUM_PORTS-1:0][NUM_CLASSES-1:0] select_vec;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] head_stamp_vec;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_free_vec;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] second_stamp_vec;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_free_vec;
  logic [NUM_PORTS-1:0][SEQ_BITS-1:0] return_stamp_vec;
  logic [NUM_PORTS-1:0] return_free_vec;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] met_vec;
  logic local_met;
  logic msix_met;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end
  assign rst_n = (reset_count == 2'd3);

  // posted writes of one pair, fewer outstanding than the counter range
  assign outstanding = ghost_enq_q - ghost_retired_q;
  assign enqueue = enqueue_req && (outstanding < GHOST_W'((1 << SEQ_BITS) - 1)) &&
      !(head_valid_q && ((ghost_enq_q - head_ghost_q) >= GHOST_W'(AGE_LIMIT))) &&
      !(second_valid_q && ((ghost_enq_q - second_ghost_q) >= GHOST_W'(AGE_LIMIT)));
  assign retire = retire_req && (outstanding != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_q <= '0;
      ghost_enq_q <= '0;
      ghost_retired_q <= '0;
    end else begin
      if (enqueue) begin
        enq_q <= enq_q + 1'b1;
        ghost_enq_q <= ghost_enq_q + 1'b1;
      end
      if (retire) begin
        ghost_retired_q <= ghost_retired_q + 1'b1;
      end
    end
  end

  // a read head and one entry behind it, stamped with the enqueue count when
  // they arrive; a new read goes behind the head or straight to the head
  assign grant = head_valid_q && met && grant_req;

  always_comb begin
    head_valid_d = head_valid_q;
    head_stamp_d = head_stamp_q;
    head_free_d = head_free_q;
    head_ghost_d = head_ghost_q;
    second_valid_d = second_valid_q;
    second_load = 1'b0;
    select = kntb_sched_pkg::HEAD_KEEP;
    if (grant && second_valid_q) begin
      select = kntb_sched_pkg::HEAD_SECOND;
      head_stamp_d = second_stamp_q;
      head_free_d = second_free_q;
      head_ghost_d = second_ghost_q;
      second_valid_d = load_req;
      second_load = load_req;
    end else if (grant || !head_valid_q) begin
      select = kntb_sched_pkg::HEAD_RETURN;
      head_valid_d = load_req;
      head_stamp_d = enq_q;
      head_free_d = order_free;
      head_ghost_d = ghost_enq_q;
    end else if (!second_valid_q && load_req) begin
      second_valid_d = 1'b1;
      second_load = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_stamp_q <= '0;
      head_free_q <= 1'b0;
      head_ghost_q <= '0;
      second_valid_q <= 1'b0;
      second_stamp_q <= '0;
      second_free_q <= 1'b0;
      second_ghost_q <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      head_stamp_q <= head_stamp_d;
      head_free_q <= head_free_d;
      head_ghost_q <= head_ghost_d;
      second_valid_q <= second_valid_d;
      if (second_load) begin
        second_stamp_q <= enq_q;
        second_free_q  <= order_free;
        second_ghost_q <= ghost_enq_q;
      end
    end
  end

  always_comb begin
    enq_seq = '0;
    enq_seq[SOURCE] = enq_q;
    retire_vec = '0;
    retire_vec[SOURCE] = retire;
    valid_next = '0;
    valid_next[SOURCE][CLS_NP] = head_valid_d;
    select_vec = '0;
    select_vec[SOURCE][CLS_NP] = select;
    head_stamp_vec = '0;
    head_stamp_vec[SOURCE][CLS_NP] = head_stamp_q;
    head_free_vec = '0;
    head_free_vec[SOURCE][CLS_NP] = head_free_q;
    second_stamp_vec = '0;
    second_stamp_vec[SOURCE][CLS_NP] = second_stamp_q;
    second_free_vec = '0;
    second_free_vec[SOURCE][CLS_NP] = second_free_q;
    return_stamp_vec = '0;
    return_stamp_vec[SOURCE] = enq_q;
    return_free_vec = '0;
    return_free_vec[SOURCE] = order_free;
  end

  kntb_order #(
      .PORT    (0),
      .SEQ_BITS(SEQ_BITS)
  ) u_order (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ing_order_enq_seq    (enq_seq),
    .sched_order_retire   (retire_vec),
    .cbuf_order_purged    ('0),
    .head_order_valid_next(valid_next),
    .head_order_select    (select_vec),
    .head_order_stamp     (head_stamp_vec),
    .head_order_free      (head_free_vec),
    .second_order_stamp   (second_stamp_vec),
    .second_order_free    (second_free_vec),
    .return_order_stamp   (return_stamp_vec),
    .return_order_free    (return_free_vec),
    .local_order_valid    (1'b0),
    .local_order_stamp    ('0),
    .sched_order_local_pop(1'b0),
    .msix_order_valid     (1'b0),
    .msix_order_stamp     ('0),
    .sched_order_msix_pop (1'b0),
    .order_sched_met      (met_vec),
    .order_sched_local_met(local_met),
    .order_sched_msix_met (msix_met)
  );

  assign met = met_vec[SOURCE][CLS_NP];

  // conditions one cycle back, when the met bit was computed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_q   <= 1'b0;
      truly_met_q <= 1'b0;
    end else begin
      drained_q <= head_valid_d && (ghost_enq_q == ghost_retired_q) && !retire;
      truly_met_q <= head_valid_d && !retire &&
          ((ghost_retired_q - head_ghost_d) <= (ghost_enq_q - head_ghost_d)) &&
          ((ghost_enq_q - head_ghost_d) < GHOST_W'(1 << SEQ_BITS));
    end
  end

  always_comb begin
    if (rst_n) begin
      // never granted ahead of a posted write it must not pass
      if (grant && !head_free_q) begin
        assert ((head_ghost_q - ghost_retired_q) == '0 ||
                (head_ghost_q - ghost_retired_q) > GHOST_W'(1 << (GHOST_W - 1)));
      end

      // with nothing outstanding the head is met, whatever its stamp
      if (drained_q) begin
        assert (met);
      end

      // a stamp whose writes have retired stays met across counter wrap
      if (truly_met_q) begin
        assert (met);
      end
    end
  end

endmodule
