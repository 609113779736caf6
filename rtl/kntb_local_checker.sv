// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_local_checker
  import kntb_pkg::*;
  import kntb_local_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic local_cbuf_pop_valid,
    input logic pop_issue,
    input logic credit_q,
    input logic [$clog2(CBUF_POP_SLOTS+1)-1:0] slots_q,
    input logic desc_valid_q,
    input logic free_fire,
    input logic local_cbuf_free_valid,
    input logic local_regs_req_valid,
    input logic regs_local_req_ready,
    input kntb_bar0_req_t local_regs_req,
    input logic regs_local_rsp_valid,
    input logic local_egr_valid,
    input kntb_internal_tlp_t local_egr_tlp,
    input logic egr_local_pop,
    input logic [LOCAL_INFLIGHT_W-1:0] inflight_q
);

  // pops sent and not yet answered, reads sent and not yet answered
  int returns_owed_q;
  int reads_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returns_owed_q <= 0;
      reads_owed_q   <= 0;
    end else begin
      returns_owed_q <= returns_owed_q + int'(pop_issue) - int'(desc_valid_q);
      reads_owed_q <= reads_owed_q +
          int'(local_regs_req_valid && regs_local_req_ready && !local_regs_req.write) -
          int'(regs_local_rsp_valid);
    end
  end

  a_inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight_q) <= int'(LOCAL_INFLIGHT));

  a_no_pop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_issue |-> int'(inflight_q) < int'(LOCAL_INFLIGHT));

  a_pop_registered :
  assert property (@(posedge clk) disable iff (!rst_n) pop_issue |=> local_cbuf_pop_valid);

  // pop slots at the buffer
  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slots_q) <= CBUF_POP_SLOTS);

  a_slots_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q |-> int'(slots_q) < CBUF_POP_SLOTS);

  a_pop_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop_issue |-> slots_q != '0 || credit_q);

  a_return_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid_q |-> returns_owed_q > 0);

  a_response_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) regs_local_rsp_valid |-> reads_owed_q > 0);

  a_free_was_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_fire |-> inflight_q != '0);

  a_free_registered :
  assert property (@(posedge clk) disable iff (!rst_n) free_fire |=> local_cbuf_free_valid);

  // handshakes
  a_regs_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_regs_req_valid && !regs_local_req_ready |=>
          local_regs_req_valid && $stable(
      local_regs_req
  ));

  a_internal_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_egr_valid && !egr_local_pop |=> local_egr_valid && $stable(
      local_egr_tlp
  ));

  a_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) egr_local_pop |-> local_egr_valid);

endmodule

bind kntb_local kntb_local_checker u_local_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .local_cbuf_pop_valid      (local_cbuf_pop_valid),
    .pop_issue                 (pop_issue),
    .credit_q                  (credit_q),
    .slots_q                   (slots_q),
    .desc_valid_q              (desc_valid_q),
    .free_fire                 (free_fire),
    .local_cbuf_free_valid     (local_cbuf_free_valid),
    .local_regs_req_valid      (local_regs_req_valid),
    .regs_local_req_ready      (regs_local_req_ready),
    .local_regs_req            (local_regs_req),
    .regs_local_rsp_valid      (regs_local_rsp_valid),
    .local_egr_valid           (local_egr_valid),
    .local_egr_tlp             (local_egr_tlp),
    .egr_local_pop             (egr_local_pop),
    .inflight_q                (inflight_q)
);
