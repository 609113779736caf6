// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_prefetch_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic egr_cbuf_pop_valid,
  input logic credit_q,
  input logic [$clog2(CBUF_POP_SLOTS+1)-1:0] slots_q,
  input logic [NUM_CLASSES-1:0] sched_prefetch_pop,
  input logic [NUM_CLASSES-1:0][PREFETCH_FLOPS-1:0] valid_q,
  input logic [NUM_CLASSES-1:0] class_answer,
  input logic [NUM_CLASSES-1:0] class_feed,
  input logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] occupancy_q,
  input logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] pending_q,
  input logic [NUM_CLASSES-1:0][$clog2(PREFETCH_TAIL+1)-1:0] tail_count_q,
  input logic out_valid_q,
  input kntb_class_e out_class_q,
  input logic tail_write,
  input kntb_class_e answer_class_q
);

  function automatic int held(input logic [PREFETCH_FLOPS-1:0] valid);
    int count;
    count = 0;
    for (int slot = 0; slot < PREFETCH_FLOPS; slot++) begin
      count += int'(valid[slot]);
    end
    return count;
  endfunction

  // pop slots at the buffer
  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(slots_q) <= CBUF_POP_SLOTS);

  a_slots_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q |-> int'(slots_q) < CBUF_POP_SLOTS);

  a_pop_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_cbuf_pop_valid |-> $past(slots_q) != '0 || $past(credit_q));

  a_out_class_legal :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q |-> int'(out_class_q) < NUM_CLASSES);

  a_write_class_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_write |-> int'(answer_class_q) < NUM_CLASSES);

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_prefetch_pop[cls] |-> valid_q[cls][0]);

    a_answer_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_answer[cls] |-> pending_q[cls] != '0);

    a_feed_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_feed[cls] |-> !valid_q[cls][PREFETCH_FLOPS-1]);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(occupancy_q[cls]) <= PREFETCH_DEPTH &&
        held(valid_q[cls]) + int'(tail_count_q[cls]) + int'(out_valid_q && out_class_q == kntb_class_e'(cls)) +
        int'(pending_q[cls]) == int'(occupancy_q[cls]));

    // the tail output always finds room
    a_out_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid_q && out_class_q == kntb_class_e'(cls) |->
        !valid_q[cls][PREFETCH_FLOPS-1] || sched_prefetch_pop[cls]);

    a_tail_write_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        tail_write && answer_class_q == kntb_class_e'(cls) |-> int'(tail_count_q[cls]) < PREFETCH_TAIL);

    a_tail_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(tail_count_q[cls]) <= PREFETCH_TAIL);

    // entries fill from the head without gaps
    for (genvar slot = 1; slot < PREFETCH_FLOPS; slot++) begin : g_slot
      a_no_gap :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[cls][slot] |-> valid_q[cls][slot-1]);
    end
  end

endmodule

bind kntb_egress_prefetch kntb_egress_prefetch_checker u_prefetch_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .egr_cbuf_pop_valid(egr_cbuf_pop_valid),
  .credit_q          (credit_q),
  .slots_q           (slots_q),
  .sched_prefetch_pop(sched_prefetch_pop),
  .valid_q           (valid_q),
  .class_answer      (class_answer),
  .class_feed        (class_feed),
  .occupancy_q       (occupancy_q),
  .pending_q         (pending_q),
  .tail_count_q      (tail_count_q),
  .out_valid_q       (out_valid_q),
  .out_class_q       (out_class_q),
  .tail_write        (tail_write),
  .answer_class_q    (answer_class_q)
);
