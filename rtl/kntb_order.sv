module kntb_order
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0,
  parameter int unsigned SEQ_BITS = SEQ_W
) (
  input logic clk,
  input logic rst_n,

  // posted enqueue counts of every source toward this port
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] ing_order_enq_seq,

  // posted writes whose last piece was granted
  input logic [NUM_PORTS-1:0] sched_order_retire,

  // peer heads as they will be in the next cycle
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_valid_next,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] head_order_stamp_next,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_free_next,

  // internal source
  input logic local_order_valid,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] local_order_stamp,
  input logic sched_order_local_pop,

  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_sched_met,
  output logic order_sched_local_met
);

  logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] met_d;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] met_q;
  logic [NUM_PORTS-1:0] local_peer_met;
  logic local_met_d;
  logic local_met_q;

  function automatic logic window_met(input logic [SEQ_BITS-1:0] stamp,
                                      input logic [SEQ_BITS-1:0] retired,
                                      input logic [SEQ_BITS-1:0] enqueued);
    logic [SEQ_BITS-1:0] ahead;
    logic [SEQ_BITS-1:0] window;
    ahead  = stamp - retired;
    window = enqueued - retired;
    return (ahead == '0) || (ahead > window);
  endfunction

  // retire counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (sched_order_retire[source]) begin
          retired_q[source] <= retired_q[source] + SEQ_BITS'(1);
        end
      end
    end
  end

  // peer heads
  // The check uses this cycle's retire count for next cycle's head. A retirement
  // in this cycle is seen one cycle later, which can only delay a head.
  always_comb begin
    met_d = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (cls == int'(CLS_P)) begin
          met_d[source][cls] = head_order_valid_next[source][cls];
        end else begin
          met_d[source][cls] = head_order_valid_next[source][cls] &&
              (head_order_free_next[source][cls] ||
               window_met(head_order_stamp_next[source][cls], retired_q[source],
                          ing_order_enq_seq[source]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_q <= '0;
    end else begin
      met_q <= met_d;
    end
  end

  // internal source waits on every peer
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      local_peer_met[source] = (source == PORT) ||
          window_met(local_order_stamp[source], retired_q[source], ing_order_enq_seq[source]);
    end
    local_met_d = local_order_valid && !sched_order_local_pop && (&local_peer_met);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_met_q <= 1'b0;
    end else begin
      local_met_q <= local_met_d;
    end
  end

  assign order_sched_met = met_q;
  assign order_sched_local_met = local_met_q;

endmodule
