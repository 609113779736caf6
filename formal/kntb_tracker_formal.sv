module kntb_tracker_formal
  import kntb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kntb_cfg_t regs_trk_cfg,
    input logic egr_trk_alloc_valid,
    input kntb_trk_entry_t egr_trk_alloc_entry,
    input logic ing_trk_lookup_valid,
    input kntb_tlp_hdr_t ing_trk_lookup_hdr
);

  logic [NUM_PORTS-1:0] trk_egr_avail;
  kntb_trk_tag_t trk_egr_free_tag;
  logic trk_ing_lookup_ready;
  logic trk_ing_result_valid;
  kntb_trk_result_t trk_ing_result;
  kntb_err_event_t trk_regs_err;

  kntb_tracker #(
      .PORT    (1),
      .ENTRIES (4),
      .RESERVED(1)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_trk_cfg        (regs_trk_cfg),
      .trk_egr_avail       (trk_egr_avail),
      .trk_egr_free_tag    (trk_egr_free_tag),
      .egr_trk_alloc_valid (egr_trk_alloc_valid),
      .egr_trk_alloc_entry (egr_trk_alloc_entry),
      .ing_trk_lookup_valid(ing_trk_lookup_valid),
      .trk_ing_lookup_ready(trk_ing_lookup_ready),
      .ing_trk_lookup_hdr  (ing_trk_lookup_hdr),
      .trk_ing_result_valid(trk_ing_result_valid),
      .trk_ing_result      (trk_ing_result),
      .trk_regs_err        (trk_regs_err)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // the egress allocates only where avail allows
  always_comb begin
    if (rst_n && egr_trk_alloc_valid) begin
      assume (trk_egr_avail[egr_trk_alloc_entry.source]);
    end
  end

endmodule
