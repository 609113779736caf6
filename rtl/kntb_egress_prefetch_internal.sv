module kntb_egress_prefetch_internal
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  input logic sched_prefetch_pop,
  input logic order_prefetch_met,

  output kntb_sched_cand_t [NUM_CLASSES-1:0] prefetch_sched_cand
);

  // The candidate is built from the tlp one cycle after it appears and is
  // dropped for the cycle after a pop, so the scheduler only ever compares
  // registered fields. The local unit holds valid and the tlp stable until
  // popped, so a registered valid is enough.
  logic seen_q;
  kntb_class_e class_q;
  logic [DATA_NEED_W-1:0] data_need_q;
  logic [COST_W-1:0] cost_q;
  logic has_data;

  assign has_data = tlp_has_data(local_egr_tlp.hdr.tlp_type);

  logic unused_tlp_fields;
  assign unused_tlp_fields = ^local_egr_tlp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      class_q <= CLS_P;
      data_need_q <= '0;
      cost_q <= '0;
    end else begin
      seen_q <= local_egr_valid && !sched_prefetch_pop;
      class_q <= tlp_class(local_egr_tlp.hdr.tlp_type);
      data_need_q <= has_data ? data_credits(local_egr_tlp.hdr.length) : '0;
      cost_q <= has_data ? COST_W'({length_dws(
          local_egr_tlp.hdr.length
      ), 2'b00}) : HEADER_ONLY_COST;
    end
  end

  always_comb begin
    prefetch_sched_cand = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (class_q == kntb_class_e'(cls)) begin
        prefetch_sched_cand[cls].valid = seen_q;
        prefetch_sched_cand[cls].met = order_prefetch_met;
        prefetch_sched_cand[cls].needs_tag = 1'b0;
        prefetch_sched_cand[cls].data_need = data_need_q;
        prefetch_sched_cand[cls].cost = cost_q;
      end
    end
  end

endmodule
