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

  // posted writes whose last piece was granted, and posted writes purged
  input logic [NUM_PORTS-1:0] sched_order_retire,
  input logic [NUM_PORTS-1:0] cbuf_order_purged,

  // peer heads and their successors
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_valid_next,
  input kntb_sched_pkg::kntb_head_select_e [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_select,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] head_order_stamp,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_free,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] second_order_stamp,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_order_free,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] return_order_stamp,
  input logic [NUM_PORTS-1:0] return_order_free,

  // internal source, completions of the local unit and msi-x writes
  input logic local_order_valid,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] local_order_stamp,
  input logic sched_order_local_pop,
  input logic msix_order_valid,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] msix_order_stamp,
  input logic sched_order_msix_pop,

  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_sched_met,
  output logic order_sched_local_met,
  output logic order_sched_msix_met,

  // retire counts for the purge marks of the local unit and of the egress
  output logic [NUM_PORTS-1:0][SEQ_BITS-1:0] order_local_retired,
  output logic [NUM_PORTS-1:0][SEQ_BITS-1:0] order_purge_retired
);

  logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_q;
  // copy for the internal source, which sits in another part of the chip
  (* keep *) logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_port_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] met_d;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] met_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] keep_met;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_met;
  logic [NUM_PORTS-1:0] return_met;
  logic [NUM_PORTS-1:0] local_peer_met;
  logic local_met_d;
  logic local_met_q;
  logic [NUM_PORTS-1:0] msix_peer_met;
  logic msix_met_d;
  logic msix_met_q;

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
  logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_purged;
  logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_granted;

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      retired_purged[source]  = retired_q[source] + SEQ_BITS'(cbuf_order_purged[source]);
      retired_granted[source] = retired_q[source] + SEQ_BITS'(cbuf_order_purged[source]) +
          SEQ_BITS'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
      retired_port_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (sched_order_retire[source] || cbuf_order_purged[source]) begin
          retired_q[source] <= sched_order_retire[source] ? retired_granted[source] :
              retired_purged[source];
          retired_port_q[source] <= sched_order_retire[source] ? retired_granted[source] :
              retired_purged[source];
        end
      end
    end
  end

  // peer heads
  // a retirement is seen one cycle late, which can only delay a head
  always_comb begin
    met_d = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      return_met[source] = return_order_free[source] ||
          window_met(return_order_stamp[source], retired_q[source], ing_order_enq_seq[source]);
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        // a met head stays met, because its stamp can wrap back into the window once enough later
        // posted writes have retired
        keep_met[source][cls] = head_order_free[source][cls] || met_q[source][cls] ||
            window_met(head_order_stamp[source][cls], retired_q[source], ing_order_enq_seq[source]);
        second_met[source][cls] = second_order_free[source][cls] || window_met(
            second_order_stamp[source][cls], retired_q[source], ing_order_enq_seq[source]);
        if (cls == int'(CLS_P)) begin
          met_d[source][cls] = head_order_valid_next[source][cls];
        end else begin
          // and-or rather than a case, so that synthesis does not share one window check behind
          // the select
          met_d[source][cls] = head_order_valid_next[source][cls] &&
              ((head_order_select[source][cls] == kntb_sched_pkg::HEAD_SECOND &&
                second_met[source][cls]) ||
               (head_order_select[source][cls] == kntb_sched_pkg::HEAD_RETURN &&
                return_met[source]) ||
               (head_order_select[source][cls] == kntb_sched_pkg::HEAD_KEEP &&
                keep_met[source][cls]));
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
      msix_peer_met[source] = (source == PORT) ||
          window_met(msix_order_stamp[source], retired_q[source], ing_order_enq_seq[source]);
    end
    local_met_d = local_order_valid && !sched_order_local_pop && (&local_peer_met);
    msix_met_d = msix_order_valid && !sched_order_msix_pop && (&msix_peer_met);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_met_q <= 1'b0;
      msix_met_q <= 1'b0;
    end else begin
      local_met_q <= local_met_d;
      msix_met_q <= msix_met_d;
    end
  end

  assign order_sched_met = met_q;
  assign order_sched_local_met = local_met_q;
  assign order_sched_msix_met = msix_met_q;
  assign order_local_retired = retired_port_q;
  assign order_purge_retired = retired_q;

endmodule
