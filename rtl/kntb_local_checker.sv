// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_local_checker
  import kntb_pkg::*;
  import kntb_local_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic local_cbuf_desc_rd_req,
    input logic cbuf_local_desc_rd_gnt,
    input logic cbuf_local_desc_valid,
    input logic local_cbuf_desc_free_valid,
    input logic local_regs_req_valid,
    input logic regs_local_req_credit,
    input kntb_bar0_req_t local_regs_req,
    input logic regs_local_rsp_valid,
    input logic local_egr_valid,
    input kntb_internal_tlp_t local_egr_tlp,
    input logic egr_local_pop,
    input logic [LOCAL_INFLIGHT_W-1:0] inflight_q
);

  // descriptors granted and not yet returned, reads sent and not yet answered
  int returns_owed_q;
  int reads_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returns_owed_q <= 0;
      reads_owed_q   <= 0;
    end else begin
      returns_owed_q <= returns_owed_q + int'(local_cbuf_desc_rd_req && cbuf_local_desc_rd_gnt) -
          int'(cbuf_local_desc_valid);
      reads_owed_q <= reads_owed_q +
          int'(local_regs_req_valid && !local_regs_req.write) -
          int'(regs_local_rsp_valid);
    end
  end

  a_inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight_q) <= int'(LOCAL_INFLIGHT));

  a_no_pop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_cbuf_desc_rd_req |-> int'(inflight_q) < int'(LOCAL_INFLIGHT));

  a_return_was_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_local_desc_valid |-> returns_owed_q > 0);

  a_response_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) regs_local_rsp_valid |-> reads_owed_q > 0);

  a_free_was_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_cbuf_desc_free_valid |-> inflight_q != '0);

  // register requests sent and not yet given back by the register file
  int regs_slots_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_slots_used_q <= 0;
    end else begin
      regs_slots_used_q <= regs_slots_used_q + int'(local_regs_req_valid) - int'(regs_local_req_credit);
    end
  end

  a_regs_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_slots_used_q >= 0 && regs_slots_used_q <= int'(REGS_BAR0_SLOTS));

  // handshakes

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
    .local_cbuf_desc_rd_req    (local_cbuf_desc_rd_req),
    .cbuf_local_desc_rd_gnt    (cbuf_local_desc_rd_gnt),
    .cbuf_local_desc_valid     (cbuf_local_desc_valid),
    .local_cbuf_desc_free_valid(local_cbuf_desc_free_valid),
    .local_regs_req_valid      (local_regs_req_valid),
    .regs_local_req_credit     (regs_local_req_credit),
    .local_regs_req            (local_regs_req),
    .regs_local_rsp_valid      (regs_local_rsp_valid),
    .local_egr_valid           (local_egr_valid),
    .local_egr_tlp             (local_egr_tlp),
    .egr_local_pop             (egr_local_pop),
    .inflight_q                (inflight_q)
);
