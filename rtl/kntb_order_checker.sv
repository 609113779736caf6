// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_order_checker
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0,
  parameter int unsigned SEQ_BITS = SEQ_W
) (
  input logic clk,
  input logic rst_n,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] ing_order_enq_seq,
  input logic [NUM_PORTS-1:0] sched_order_retire,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_valid_next,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] head_order_stamp_next,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_free_next,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_sched_met,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_q
);

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] stamp_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] free_q;

  // unmet while inside the outstanding window
  function automatic logic in_window(input logic [SEQ_BITS-1:0] stamp,
                                     input logic [SEQ_BITS-1:0] retired,
                                     input logic [SEQ_BITS-1:0] enqueued);
    return ((stamp - retired) != '0) && ((stamp - retired) <= (enqueued - retired));
  endfunction

  always_ff @(posedge clk) begin
    stamp_q <= head_order_stamp_next;
    free_q  <= head_order_free_next;
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    a_retire_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_order_retire[source] |-> ing_order_enq_seq[source] != retired_q[source]);

    for (genvar cls = 1; cls < NUM_CLASSES; cls++) begin : g_class
      // a head reported met is outside the current window
      a_met_outside_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          order_sched_met[source][cls] && !free_q[source][cls] |->
          !in_window(
          stamp_q[source][cls], retired_q[source], ing_order_enq_seq[source]
      ));

      // with nothing outstanding every stamp is met, whatever its value
      a_wrap_never_hangs :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_order_valid_next[source][cls] &&
          (ing_order_enq_seq[source] == retired_q[source]) |=> order_sched_met[source][cls]);
    end
  end

  a_own_port_never_retires :
  assert property (@(posedge clk) disable iff (!rst_n) !sched_order_retire[PORT]);

endmodule

bind kntb_order kntb_order_checker #(
  .PORT    (PORT),
  .SEQ_BITS(SEQ_BITS)
) u_order_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .ing_order_enq_seq    (ing_order_enq_seq),
  .sched_order_retire   (sched_order_retire),
  .head_order_valid_next(head_order_valid_next),
  .head_order_stamp_next(head_order_stamp_next),
  .head_order_free_next (head_order_free_next),
  .order_sched_met      (order_sched_met),
  .retired_q            (retired_q)
);
