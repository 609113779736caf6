// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_prefetch_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic egr_cbuf_desc_rd_req,
  input logic cbuf_egr_desc_rd_gnt,
  input logic [NUM_CLASSES-1:0] sched_prefetch_pop,
  input logic [NUM_CLASSES-1:0][PREFETCH_DEPTH-1:0] valid_q,
  input logic [NUM_CLASSES-1:0] class_return,
  input logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] occupancy_q
);

  function automatic int held(input logic [PREFETCH_DEPTH-1:0] valid);
    int count;
    count = 0;
    for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      count += int'(valid[slot]);
    end
    return count;
  endfunction

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_egr_desc_rd_gnt |-> egr_cbuf_desc_rd_req);

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_prefetch_pop[cls] |-> valid_q[cls][0]);

    a_return_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_return[cls] |-> int'(occupancy_q[cls]) > held(
        valid_q[cls]
    ));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(occupancy_q[cls]) <= PREFETCH_DEPTH && held(
        valid_q[cls]
    ) <= int'(occupancy_q[cls]));

    // entries fill from the head without gaps
    for (genvar slot = 1; slot < PREFETCH_DEPTH; slot++) begin : g_slot
      a_no_gap :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[cls][slot] |-> valid_q[cls][slot-1]);
    end
  end

endmodule

bind kntb_egress_prefetch kntb_egress_prefetch_checker u_prefetch_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .egr_cbuf_desc_rd_req(egr_cbuf_desc_rd_req),
  .cbuf_egr_desc_rd_gnt(cbuf_egr_desc_rd_gnt),
  .sched_prefetch_pop  (sched_prefetch_pop),
  .valid_q             (valid_q),
  .class_return        (class_return),
  .occupancy_q         (occupancy_q)
);
