// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_prefetch_internal_checker
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  input logic local_egr_stand_in,
  input logic egr_local_pop,
  input logic msix_egr_valid,
  input kntb_internal_tlp_t msix_egr_tlp,
  input logic egr_msix_pop
);

  // queue classes
  a_local_is_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_egr_valid |-> tlp_class(local_egr_tlp.hdr.tlp_type) == CLS_CPL);

  a_msix_is_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_egr_valid |-> tlp_class(msix_egr_tlp.hdr.tlp_type) == CLS_P);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(egr_local_pop && egr_msix_pop));

  a_pop_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (egr_local_pop |-> local_egr_valid) and (egr_msix_pop |-> msix_egr_valid));

  // only a stand-in CA is taken while an interrupt write waits
  a_completion_behind_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_local_pop && !local_egr_stand_in |-> !$past(msix_egr_valid));

endmodule

bind kntb_egress_prefetch_internal kntb_egress_prefetch_internal_checker u_prefetch_internal_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .local_egr_valid   (local_egr_valid),
  .local_egr_tlp     (local_egr_tlp),
  .local_egr_stand_in(local_egr_stand_in),
  .egr_local_pop     (egr_local_pop),
  .msix_egr_valid    (msix_egr_valid),
  .msix_egr_tlp      (msix_egr_tlp),
  .egr_msix_pop      (egr_msix_pop)
);
