module kntb_egress_prefetch_internal
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // completion queue of the local unit
  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  output logic egr_local_pop,

  // posted queue, msi-x writes
  input logic msix_egr_valid,
  input kntb_internal_tlp_t msix_egr_tlp,
  output logic egr_msix_pop,

  // offered internal tlp
  output logic prefetch_internal_valid,
  output kntb_internal_tlp_t prefetch_internal_tlp,
  input logic sched_prefetch_pop,
  input logic order_prefetch_met,

  output kntb_sched_cand_t [NUM_CLASSES-1:0] prefetch_sched_cand
);

  // offered queue
  // a waiting msi-x write takes the place of an ungranted completion, so a completion held by
  // credits never blocks posted traffic
  logic offer_msix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_msix_q <= 1'b0;
    end else begin
      offer_msix_q <= msix_egr_valid;
    end
  end

  assign prefetch_internal_valid = offer_msix_q ? msix_egr_valid : local_egr_valid && !msix_egr_valid;
  assign prefetch_internal_tlp = offer_msix_q ? msix_egr_tlp : local_egr_tlp;
  assign egr_msix_pop = sched_prefetch_pop && offer_msix_q;
  assign egr_local_pop = sched_prefetch_pop && !offer_msix_q;

  // candidate
  // the candidate is dropped for the cycle after a pop or a change of the offer, so the scheduler
  // compares registered fields only
  logic seen_q;
  kntb_class_e class_q;
  logic [DATA_NEED_W-1:0] data_need_q;
  logic [COST_W-1:0] cost_q;
  logic has_data;

  assign has_data = tlp_has_data(prefetch_internal_tlp.hdr.tlp_type);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      class_q <= CLS_P;
      data_need_q <= '0;
      cost_q <= '0;
    end else begin
      seen_q <= prefetch_internal_valid && !sched_prefetch_pop && (msix_egr_valid == offer_msix_q);
      class_q <= tlp_class(prefetch_internal_tlp.hdr.tlp_type);
      data_need_q <= has_data ? DATA_NEED_W'(data_credits(prefetch_internal_tlp.hdr.length)) : '0;
      cost_q <= has_data ? COST_W'({length_dws(
          prefetch_internal_tlp.hdr.length
      ), 2'b00}) : HEADER_ONLY_COST;
    end
  end

  // only the valid is decoded from the class, to keep the decode off the cost's path to the
  // deficit compare
  always_comb begin
    prefetch_sched_cand = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      prefetch_sched_cand[cls].valid = seen_q && (class_q == kntb_class_e'(cls));
      prefetch_sched_cand[cls].met = order_prefetch_met;
      prefetch_sched_cand[cls].needs_tag = 1'b0;
      prefetch_sched_cand[cls].data_need = data_need_q;
      prefetch_sched_cand[cls].cost = cost_q;
    end
  end

endmodule
