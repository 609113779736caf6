// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_msix_checker
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic regs_msix_req_valid,
  input logic msix_regs_credit,
  input logic msix_egr_valid,
  input kntb_internal_tlp_t msix_egr_tlp,
  input logic egr_msix_pop,
  input logic fenced_q,
  input logic queue_pop,
  input logic head_mark,
  input logic req_valid_q,
  input logic [MSIX_SLOTS-1:0] slot_valid_q,
  input logic [$clog2(MSIX_SLOTS)-1:0] wr_ptr_q
);

  // slots held by requests that arrived and whose credit has not left yet
  int slots_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_held_q <= 0;
    end else begin
      slots_held_q <= slots_held_q + int'(regs_msix_req_valid) - int'(msix_regs_credit);
    end
  end

  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_held_q >= 0 && slots_held_q <= int'(MSIX_SLOTS));

  a_credit_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |=> msix_regs_credit);

  a_credit_only_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) msix_regs_credit |-> $past(queue_pop));

  a_tlp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_egr_valid && !egr_msix_pop |=> fenced_q || head_mark || msix_egr_valid && $stable(
    msix_egr_tlp
  ));

  a_fenced_nothing_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_q |-> !msix_egr_valid);

  a_marked_nothing_offered :
  assert property (@(posedge clk) disable iff (!rst_n) head_mark |-> !msix_egr_valid);

  a_push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_q |-> !slot_valid_q[wr_ptr_q]);

  a_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) egr_msix_pop |-> msix_egr_valid);

  a_one_dw_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_egr_valid |-> msix_egr_tlp.hdr.tlp_type == TLP_MWR && msix_egr_tlp.hdr.length == LEN_W'(1));

endmodule

bind kntb_msix kntb_msix_checker u_msix_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .regs_msix_req_valid(regs_msix_req_valid),
  .msix_regs_credit   (msix_regs_credit),
  .msix_egr_valid     (msix_egr_valid),
  .msix_egr_tlp       (msix_egr_tlp),
  .egr_msix_pop       (egr_msix_pop),
  .fenced_q           (fenced_q),
  .queue_pop          (queue_pop),
  .head_mark          (head_mark),
  .req_valid_q        (req_valid_q),
  .slot_valid_q       (slot_valid_q),
  .wr_ptr_q           (wr_ptr_q)
);
