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
  input logic [NUM_CLASSES-1:0] head_valid_q,
  input logic [NUM_CLASSES-1:0] second_valid_q,
  input logic [NUM_CLASSES-1:0] class_return,
  input logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] inflight_q
);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_egr_desc_rd_gnt |-> egr_cbuf_desc_rd_req);

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_prefetch_pop[cls] |-> head_valid_q[cls]);

    a_return_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_return[cls] |-> inflight_q[cls] != '0);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(head_valid_q[cls]) + 32'(second_valid_q[cls]) + 32'(inflight_q[cls]) <= PREFETCH_DEPTH);

    a_head_first :
    assert property (@(posedge clk) disable iff (!rst_n) second_valid_q[cls] |-> head_valid_q[cls]);
  end

endmodule

bind kntb_egress_prefetch kntb_egress_prefetch_checker u_prefetch_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .egr_cbuf_desc_rd_req(egr_cbuf_desc_rd_req),
  .cbuf_egr_desc_rd_gnt(cbuf_egr_desc_rd_gnt),
  .sched_prefetch_pop  (sched_prefetch_pop),
  .head_valid_q        (head_valid_q),
  .second_valid_q      (second_valid_q),
  .class_return        (class_return),
  .inflight_q          (inflight_q)
);
