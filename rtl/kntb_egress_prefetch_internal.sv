module kntb_egress_prefetch_internal
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // completion queue of the local unit
  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  input logic local_egr_stand_in,
  output logic egr_local_pop,

  // posted queue, msi-x writes
  input logic msix_egr_valid,
  input kntb_internal_tlp_t msix_egr_tlp,
  output logic egr_msix_pop,

  // offered heads, the completion in its class and the write in the posted class
  output logic prefetch_local_valid,
  output logic prefetch_msix_valid,
  input logic [NUM_CLASSES-1:0] sched_prefetch_grant,
  input logic order_prefetch_local_met,
  input logic order_prefetch_msix_met,
  output kntb_internal_tlp_t prefetch_internal_tlp,

  output kntb_sched_cand_t [NUM_CLASSES-1:0] prefetch_sched_cand
);

  // offered heads
  // A completion waits while an interrupt write waits, because it must not pass one queued
  // before it. A stand-in CA follows only the posted writes of its unavailable peer, as that
  // peer's own answer would, so it is offered beside the write.
  assign prefetch_msix_valid = msix_egr_valid;
  assign prefetch_local_valid = local_egr_valid && (local_egr_stand_in || !msix_egr_valid);
  assign egr_msix_pop = sched_prefetch_grant[CLS_P];
  assign egr_local_pop = sched_prefetch_grant[CLS_CPL];
  assign prefetch_internal_tlp = sched_prefetch_grant[CLS_P] ? msix_egr_tlp : local_egr_tlp;

  // candidates
  // The met bit of each head is registered from its valid and its pop, so it also drops the
  // candidate for the cycle after a pop and serves as the valid. The scheduler compares
  // registered fields only.
  logic [DATA_NEED_W-1:0] msix_data_need_q;
  logic [DATA_NEED_W-1:0] local_data_need_q;
  logic [COST_W-1:0] msix_cost_q;
  logic [COST_W-1:0] local_cost_q;
  logic local_has_data;

  assign local_has_data = tlp_has_data(local_egr_tlp.hdr.tlp_type);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_data_need_q <= '0;
      local_data_need_q <= '0;
      msix_cost_q <= '0;
      local_cost_q <= '0;
    end else begin
      msix_data_need_q <= DATA_NEED_W'(data_credits(msix_egr_tlp.hdr.length));
      msix_cost_q <= COST_W'({length_dws(msix_egr_tlp.hdr.length), 2'b00});
      local_data_need_q <= local_has_data ?
          DATA_NEED_W'(data_credits(local_egr_tlp.hdr.length)) : '0;
      local_cost_q <= local_has_data ? COST_W'({length_dws(
          local_egr_tlp.hdr.length
      ), 2'b00}) : HEADER_ONLY_COST;
    end
  end

  always_comb begin
    prefetch_sched_cand = '0;
    prefetch_sched_cand[CLS_P].valid = order_prefetch_msix_met;
    prefetch_sched_cand[CLS_P].met = order_prefetch_msix_met;
    prefetch_sched_cand[CLS_P].data_need = msix_data_need_q;
    prefetch_sched_cand[CLS_P].cost = msix_cost_q;
    prefetch_sched_cand[CLS_CPL].valid = order_prefetch_local_met;
    prefetch_sched_cand[CLS_CPL].met = order_prefetch_local_met;
    prefetch_sched_cand[CLS_CPL].data_need = local_data_need_q;
    prefetch_sched_cand[CLS_CPL].cost = local_cost_q;
  end

  logic unused_grant;
  assign unused_grant = sched_prefetch_grant[CLS_NP];

endmodule
