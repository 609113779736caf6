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
  input logic [NUM_PORTS-1:0] cbuf_order_purged,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_valid_next,
  input kntb_sched_pkg::kntb_head_select_e [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_select,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] head_order_stamp,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_order_free,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] second_order_stamp,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] second_order_free,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] return_order_stamp,
  input logic [NUM_PORTS-1:0] return_order_free,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] order_sched_met,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] retired_q,
  input logic local_order_valid,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] local_order_stamp,
  input logic sched_order_local_pop,
  input logic order_sched_local_met,
  input logic msix_order_valid,
  input logic [NUM_PORTS-1:0][SEQ_BITS-1:0] msix_order_stamp,
  input logic sched_order_msix_pop,
  input logic order_sched_msix_met
);

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] stamp_next;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] free_next;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][SEQ_BITS-1:0] stamp_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] free_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] kept_q;

  // stamp of the next head
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        case (head_order_select[source][cls])
          kntb_sched_pkg::HEAD_SECOND: begin
            stamp_next[source][cls] = second_order_stamp[source][cls];
            free_next[source][cls]  = second_order_free[source][cls];
          end
          kntb_sched_pkg::HEAD_RETURN: begin
            stamp_next[source][cls] = return_order_stamp[source];
            free_next[source][cls]  = return_order_free[source];
          end
          default: begin
            stamp_next[source][cls] = head_order_stamp[source][cls];
            free_next[source][cls]  = head_order_free[source][cls];
          end
        endcase
      end
    end
  end

  // unmet while inside the outstanding window
  function automatic logic in_window(input logic [SEQ_BITS-1:0] stamp,
                                     input logic [SEQ_BITS-1:0] retired,
                                     input logic [SEQ_BITS-1:0] enqueued);
    return ((stamp - retired) != '0) && ((stamp - retired) <= (enqueued - retired));
  endfunction

  always_ff @(posedge clk) begin
    stamp_q <= stamp_next;
    free_q  <= free_next;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        kept_q[source][cls] <= head_order_select[source][cls] == kntb_sched_pkg::HEAD_KEEP;
      end
    end
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    a_retire_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_order_retire[source] |-> ing_order_enq_seq[source] != retired_q[source]);

    for (genvar cls = 1; cls < NUM_CLASSES; cls++) begin : g_class
      // a head that becomes met was outside the window when judged, except one that stays met,
      // whose stamp may wrap back into it
      a_met_outside_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          order_sched_met[source][cls] && !free_q[source][cls] &&
          !(kept_q[source][cls] && $past(order_sched_met[source][cls])) |->
          !in_window(
          stamp_q[source][cls], $past(retired_q[source]), $past(ing_order_enq_seq[source])
      ));

      // with nothing outstanding every stamp is met, whatever its value
      a_wrap_never_hangs :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_order_valid_next[source][cls] &&
          (ing_order_enq_seq[source] == retired_q[source]) |=> order_sched_met[source][cls]);

      // a stamp whose writes have all retired is met, also after the counters wrapped past it
      a_retired_stamp_met :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_order_valid_next[source][cls] && !sched_order_retire[source] && !cbuf_order_purged[source] &&
          !in_window(stamp_next[source][cls], retired_q[source], ing_order_enq_seq[source]) |=>
          order_sched_met[source][cls]);
    end
  end

  // internal source
  logic local_outside_window;
  logic msix_outside_window;

  always_comb begin
    local_outside_window = 1'b1;
    msix_outside_window = 1'b1;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (source != PORT) begin
        local_outside_window &= !in_window(local_order_stamp[source], retired_q[source],
                                           ing_order_enq_seq[source]);
        msix_outside_window &= !in_window(msix_order_stamp[source], retired_q[source],
                                          ing_order_enq_seq[source]);
      end
    end
  end

  a_local_met_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_sched_local_met |-> $past(local_order_valid && local_outside_window));

  // a stamp at the retire count of its peer, as a stand-in completer abort carries, is met at once
  a_local_retired_stamp_met :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_order_valid && !sched_order_local_pop && local_outside_window |=>
      order_sched_local_met);

  a_msix_met_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_sched_msix_met |-> $past(msix_order_valid && msix_outside_window));

  a_msix_met_when_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_order_valid && !sched_order_msix_pop && msix_outside_window |=> order_sched_msix_met);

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
  .cbuf_order_purged    (cbuf_order_purged),
  .head_order_valid_next(head_order_valid_next),
  .head_order_select    (head_order_select),
  .head_order_stamp     (head_order_stamp),
  .head_order_free      (head_order_free),
  .second_order_stamp   (second_order_stamp),
  .second_order_free    (second_order_free),
  .return_order_stamp   (return_order_stamp),
  .return_order_free    (return_order_free),
  .order_sched_met      (order_sched_met),
  .retired_q            (retired_q),
  .local_order_valid    (local_order_valid),
  .local_order_stamp    (local_order_stamp),
  .sched_order_local_pop(sched_order_local_pop),
  .order_sched_local_met(order_sched_local_met),
  .msix_order_valid     (msix_order_valid),
  .msix_order_stamp     (msix_order_stamp),
  .sched_order_msix_pop (sched_order_msix_pop),
  .order_sched_msix_met (order_sched_msix_met)
);
