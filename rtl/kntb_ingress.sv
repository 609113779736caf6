module kntb_ingress
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // controller receive
    input logic ctl_ntb_rx_valid,
    input kntb_beat_t ctl_ntb_rx_data,
    input logic [NUM_SLOTS-1:0] ctl_ntb_rx_sop,
    input kntb_tlp_hdr_t [NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
    input kntb_bar_hit_t [NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit,

    // configuration
    input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ing_port_cfg,
    input kntb_cfg_t regs_ing_cfg,
    input kntb_fw_entry_t [FW_ENTRIES-1:0] regs_ing_fw_table,
    input kntb_table_wr_t regs_ing_seg_wr,
    input logic regs_ing_seg_rd_req,
    input logic [SEG_W-1:0] regs_ing_seg_rd_index,
    output logic ing_regs_seg_rd_valid,
    output logic [63:0] ing_regs_seg_rd_data,
    input logic regs_ing_lookup_commit,

    // cell buffer
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
    input logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
    output logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    output kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data,
    output logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
    output kntb_class_e [NUM_SLOTS-1:0] ing_cbuf_arrival_class,
    output logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits,
    output logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    output kntb_port_t ing_cbuf_enq_dest,
    output kntb_class_e ing_cbuf_enq_class,
    output kntb_desc_t ing_cbuf_enq_desc,
    output kntb_enq_op_e ing_cbuf_enq_op,
    output kntb_desc_idx_t ing_cbuf_enq_link_idx,
    input kntb_desc_idx_t cbuf_ing_enq_idx,
    input logic cbuf_ing_synth_ready,
    output logic ing_cbuf_drop_valid,
    input logic cbuf_ing_drop_ready,
    output logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
    output logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    output logic ing_cbuf_drop_cells_only,

    // tracker of the same port
    output logic ing_trk_lookup_valid,
    input logic trk_ing_lookup_ready,
    output kntb_tlp_hdr_t ing_trk_lookup_hdr,
    input logic trk_ing_result_valid,
    input kntb_trk_result_t trk_ing_result,
    output logic ing_trk_op_credit,
    output logic ing_trk_held_valid,
    output logic ing_trk_held_dropped,
    output logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells,
    output logic [TRK_W-1:0] ing_trk_held_entry,
    output kntb_desc_idx_t ing_trk_held_desc,
    output logic [NUM_PORTS-1:0] ing_trk_synth_skip,
    output logic ing_trk_lookup_idle,

    // containment
    input logic ctn_ing_fenced,
    input logic [NUM_PORTS-1:0] ctn_ing_unavail,
    input logic ctn_ing_blocked,
    output kntb_ing_drops_t ing_regs_drops,

    // ordering and errors
    output kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
    output logic ing_egr_contain_epoch,
    output kntb_err_event_t ing_regs_err,
    output logic ing_ctn_enq_busy
);

  import kntb_ingress_pkg::*;

  logic [NUM_SLOTS-1:0] rx_hq_push_valid;
  kntb_hq_entry_t [NUM_SLOTS-1:0] rx_hq_push_entry;
  logic hq_lookup_valid;
  kntb_hq_entry_t hq_lookup_entry;
  logic lookup_hq_advance;
  logic fenced_q;
  logic [NUM_PORTS-1:0] unavail_q;
  logic blocked_q;
  logic lookup_fence_drop;
  logic lookup_bar0_fence_drop;
  logic lookup_block_drop;
  logic [1:0] rx_fence_drops;

  logic [HQ_IDX_W:0] hq_occupancy;
  logic rx_idle;

  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic lookup_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lookup_busy;

  // watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  kntb_port_cfg_t [NUM_PORTS-1:0] port_cfg_unused;
  logic [NUM_SLOTS-1:0] alloc_valid_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign port_cfg_unused = ctl_ing_port_cfg;
  assign alloc_valid_unused = cbuf_ing_cell_alloc_valid;

  // containment inputs and drop counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
      unavail_q <= '0;
      blocked_q <= 1'b0;
      ing_regs_drops <= '0;
    end else begin
      fenced_q <= ctn_ing_fenced;
      unavail_q <= ctn_ing_unavail;
      blocked_q <= ctn_ing_blocked;
      ing_regs_drops.fenced <= rx_fence_drops + 2'(lookup_fence_drop);
      ing_regs_drops.bar0 <= lookup_bar0_fence_drop;
      ing_regs_drops.blocked <= lookup_block_drop;
    end
  end

  // completions queued whose lookup is not yet sent
  logic [HQ_IDX_W:0] cpl_unsent_q;
  logic [HQ_IDX_W:0] cpl_unsent_next;

  always_comb begin
    cpl_unsent_next = cpl_unsent_q;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (rx_hq_push_valid[slot] &&
          (rx_hq_push_entry[slot].hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) &&
          !rx_hq_push_entry[slot].malformed && !rx_hq_push_entry[slot].discard) begin
        cpl_unsent_next = cpl_unsent_next + 1'b1;
      end
    end
    if (ing_trk_lookup_valid && trk_ing_lookup_ready) begin
      cpl_unsent_next = cpl_unsent_next - 1'b1;
    end
  end

  // The flag rises once every completion received has had its lookup, although requests that
  // the fence drops may still wait for the drop port behind it. The fenced receive stage takes
  // nothing new, so the flag then stays high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_unsent_q <= '0;
      ing_trk_lookup_idle <= 1'b0;
    end else begin
      cpl_unsent_q <= cpl_unsent_next;
      ing_trk_lookup_idle <= rx_idle && (cpl_unsent_next == '0);
    end
  end

  // headers still on their way into the cell buffer, which hold a fence release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ctn_enq_busy <= 1'b0;
    end else begin
      ing_ctn_enq_busy <= (hq_occupancy != '0) || lookup_busy;
    end
  end

  assign rx_fence_drops = (ctl_ntb_rx_valid && fenced_q) ?
      2'(ctl_ntb_rx_sop[0]) + 2'(ctl_ntb_rx_sop[1]) : 2'd0;

  kntb_ingress_rx u_rx (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctl_ntb_rx_valid             (ctl_ntb_rx_valid),
      .ctl_ntb_rx_data              (ctl_ntb_rx_data),
      .ctl_ntb_rx_sop               (ctl_ntb_rx_sop),
      .ctl_ntb_rx_hdr               (ctl_ntb_rx_hdr),
      .ctl_ntb_rx_bar_hit           (ctl_ntb_rx_bar_hit),
      .ctn_rx_fenced                (fenced_q),
      .cbuf_ing_cell_alloc_ptr      (cbuf_ing_cell_alloc_ptr),
      .ing_cbuf_cell_wr_valid       (ing_cbuf_cell_wr_valid),
      .ing_cbuf_cell_wr_data        (ing_cbuf_cell_wr_data),
      .ing_cbuf_arrival_valid       (ing_cbuf_arrival_valid),
      .ing_cbuf_arrival_class       (ing_cbuf_arrival_class),
      .ing_cbuf_arrival_data_credits(ing_cbuf_arrival_data_credits),
      .rx_hq_push_valid             (rx_hq_push_valid),
      .rx_hq_push_entry             (rx_hq_push_entry),
      .rx_idle                      (rx_idle)
  );

  kntb_ingress_hdrq u_hdrq (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_hq_push_valid (rx_hq_push_valid),
      .rx_hq_push_entry (rx_hq_push_entry),
      .hq_lookup_valid  (hq_lookup_valid),
      .hq_lookup_entry  (hq_lookup_entry),
      .lookup_hq_advance(lookup_hq_advance),
      .hq_occupancy     (hq_occupancy)
  );

  kntb_ingress_lookup #(
      .PORT(PORT)
  ) u_lookup (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hq_lookup_valid         (hq_lookup_valid),
      .hq_lookup_entry         (hq_lookup_entry),
      .lookup_hq_advance       (lookup_hq_advance),
      .regs_ing_cfg            (regs_ing_cfg),
      .regs_ing_fw_table       (regs_ing_fw_table),
      .regs_ing_seg_wr         (regs_ing_seg_wr),
      .regs_ing_seg_rd_req     (regs_ing_seg_rd_req),
      .regs_ing_seg_rd_index   (regs_ing_seg_rd_index),
      .ing_regs_seg_rd_valid   (ing_regs_seg_rd_valid),
      .ing_regs_seg_rd_data    (ing_regs_seg_rd_data),
      .regs_ing_lookup_commit  (regs_ing_lookup_commit),
      .ing_cbuf_enq_valid      (ing_cbuf_enq_valid),
      .cbuf_ing_enq_ready      (cbuf_ing_enq_ready),
      .ing_cbuf_enq_dest       (ing_cbuf_enq_dest),
      .ing_cbuf_enq_class      (ing_cbuf_enq_class),
      .ing_cbuf_enq_desc       (ing_cbuf_enq_desc),
      .ing_cbuf_enq_op         (ing_cbuf_enq_op),
      .ing_cbuf_enq_link_idx   (ing_cbuf_enq_link_idx),
      .cbuf_ing_enq_idx        (cbuf_ing_enq_idx),
      .cbuf_ing_synth_ready    (cbuf_ing_synth_ready),
      .ing_cbuf_drop_valid     (ing_cbuf_drop_valid),
      .cbuf_ing_drop_ready     (cbuf_ing_drop_ready),
      .ing_cbuf_drop_cells     (ing_cbuf_drop_cells),
      .ing_cbuf_drop_num_cells (ing_cbuf_drop_num_cells),
      .ing_cbuf_drop_cells_only(ing_cbuf_drop_cells_only),
      .ing_trk_lookup_valid    (ing_trk_lookup_valid),
      .trk_ing_lookup_ready    (trk_ing_lookup_ready),
      .ing_trk_lookup_hdr      (ing_trk_lookup_hdr),
      .trk_ing_result_valid    (trk_ing_result_valid),
      .trk_ing_result          (trk_ing_result),
      .ctn_lookup_fenced       (fenced_q),
      .ctn_lookup_unavail      (unavail_q),
      .ctn_lookup_blocked      (blocked_q),
      .lookup_fence_drop       (lookup_fence_drop),
      .lookup_bar0_fence_drop  (lookup_bar0_fence_drop),
      .lookup_block_drop       (lookup_block_drop),
      .ing_trk_op_credit       (ing_trk_op_credit),
      .ing_trk_held_valid      (ing_trk_held_valid),
      .ing_trk_held_dropped    (ing_trk_held_dropped),
      .ing_trk_held_cells      (ing_trk_held_cells),
      .ing_trk_held_entry      (ing_trk_held_entry),
      .ing_trk_held_desc       (ing_trk_held_desc),
      .ing_trk_synth_skip      (ing_trk_synth_skip),
      .ing_egr_posted_enq_seq  (ing_egr_posted_enq_seq),
      .ing_egr_contain_epoch   (ing_egr_contain_epoch),
      .ing_regs_err            (ing_regs_err),
      .lookup_hold             (lookup_hold),
      .lookup_busy             (lookup_busy)
  );

endmodule
