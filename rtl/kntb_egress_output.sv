module kntb_egress_output
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_egr_port_cfg,
  input logic [STALL_WEIGHT_W-1:0] regs_output_stall_weight,
  input logic [STALL_SCORE_W-1:0] regs_output_stall_threshold,

  // granted piece, or the rest of a purged head
  input logic sched_output_valid,
  input kntb_port_t sched_output_source,
  input kntb_class_e sched_output_class,
  input logic sched_output_internal,
  input kntb_desc_t head_output_desc,
  input kntb_desc_idx_t head_output_idx,
  input kntb_reseg_piece_t head_output_piece,
  input kntb_internal_tlp_t local_output_tlp,
  input kntb_trk_tag_t alloc_output_tag,
  input logic purge_output_discard_valid,
  input kntb_port_t purge_output_discard_source,
  input kntb_class_e purge_output_discard_class,
  input kntb_desc_t purge_output_discard_desc,
  input kntb_desc_idx_t purge_output_discard_idx,
  input kntb_reseg_piece_t purge_output_discard_piece,
  output logic output_sched_ready,
  output logic [NUM_PORTS-1:0] output_reseg_part_busy,

  // marks of the transmit stop
  input logic ctn_output_fenced,
  input logic ctl_output_restart,
  input logic local_output_read,
  input logic msix_output_pop,

  // stall score
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_output_credit_stall,
  input logic ctn_output_stall_clear,

  // source buffers
  output logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
  output kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
  output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
  output logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
  input logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
  input logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
  input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
  input kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
  input logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,
  output logic [NUM_PORTS-1:0] output_purge_free_valid,
  output kntb_desc_idx_t [NUM_PORTS-1:0] output_purge_free_idx,
  output logic [NUM_PORTS-1:0] output_purge_free_answer,
  output logic [NUM_PORTS-1:0] output_purge_free_cells,
  output logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] output_purge_free_lead,

  // controller transmit
  output logic ntb_ctl_tx_valid,
  output kntb_beat_t ntb_ctl_tx_data,
  output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic ctl_ntb_tx_ready,
  output kntb_credit_refund_t [NUM_CLASSES-1:0] output_sched_refund,

  // containment, statistics and errors
  output logic egr_ctn_stall,
  output logic egr_stats_valid,
  output kntb_port_t egr_stats_source,
  output logic [STATS_BYTES_W-1:0] egr_stats_bytes,
  output logic [NUM_PORTS-1:0] egr_stats_stall,
  output kntb_err_event_t egr_regs_err,
  output logic [NUM_SLOTS-1:0] egr_regs_read_drop,
  output logic [NUM_SLOTS-1:0] egr_regs_msix_drop
);

  logic issue_load_valid;
  kntb_port_t issue_load_source;
  kntb_class_e issue_load_class;
  kntb_desc_t issue_load_desc;
  kntb_desc_idx_t issue_load_idx;
  kntb_reseg_piece_t issue_load_piece;
  logic issue_ready;
  logic issue_valid;
  kntb_piece_t issue_piece;
  logic xmit_ready;
  logic piece_taken;
  logic [STATS_BYTES_W-1:0] piece_bytes;
  logic [NUM_CLASSES-1:0] class_stall;

  logic xmit_tx_valid;
  kntb_beat_t xmit_tx_data;
  logic [NUM_SLOTS-1:0] xmit_tx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] xmit_tx_hdr;
  logic xmit_tx_ready;
  logic [NUM_PORTS-1:0] xmit_free_valid;
  logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] xmit_free_lead;
  logic [NUM_PORTS-1:0] part_done;

  // final header, of the granted piece or the rest of a purged head, which
  // like a grant is offered only while the issue stage has room
  assign issue_load_valid = sched_output_valid || (purge_output_discard_valid && issue_ready);

  always_comb begin
    if (purge_output_discard_valid) begin
      issue_load_source = purge_output_discard_source;
      issue_load_class = purge_output_discard_class;
      issue_load_desc = purge_output_discard_desc;
      issue_load_idx = purge_output_discard_idx;
      issue_load_piece = purge_output_discard_piece;
    end else begin
      issue_load_source = sched_output_source;
      issue_load_class = sched_output_class;
      issue_load_desc = head_output_desc;
      issue_load_idx = head_output_idx;
      issue_load_piece = head_output_piece;
    end
  end

  assign output_sched_ready = issue_ready;

  kntb_reseg_issue u_issue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_issue_port_cfg  (ctl_egr_port_cfg),
    .sched_issue_valid   (issue_load_valid),
    .sched_issue_source  (issue_load_source),
    .sched_issue_class   (issue_load_class),
    .sched_issue_internal(sched_output_internal),
    .head_issue_desc     (issue_load_desc),
    .head_issue_idx      (issue_load_idx),
    .head_issue_piece    (issue_load_piece),
    .local_issue_tlp     (local_output_tlp),
    .trk_issue_tag       (alloc_output_tag),
    .issue_sched_ready   (issue_ready),
    .issue_xmit_valid    (issue_valid),
    .issue_xmit_piece    (issue_piece),
    .xmit_issue_ready    (xmit_ready),
    .xmit_issue_part_done(part_done),
    .issue_reseg_part_busy(output_reseg_part_busy)
  );

  // data side
  kntb_egress_xmit #(
      .PORT(PORT)
  ) u_xmit (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_xmit_valid           (issue_valid),
    .sched_xmit_piece           (issue_piece),
    .xmit_sched_ready           (xmit_ready),
    .egr_cbuf_rd_valid          (egr_cbuf_rd_valid),
    .egr_cbuf_rd_ptr            (egr_cbuf_rd_ptr),
    .egr_cbuf_rd_tag            (egr_cbuf_rd_tag),
    .egr_cbuf_rd_keep           (egr_cbuf_rd_keep),
    .cbuf_egr_rd_credit         (cbuf_egr_rd_credit),
    .cbuf_egr_rd_valid          (cbuf_egr_rd_valid),
    .cbuf_egr_rd_tag            (cbuf_egr_rd_tag),
    .cbuf_egr_rd_data           (cbuf_egr_rd_data),
    .cbuf_egr_rd_uncorrectable  (cbuf_egr_rd_uncorrectable),
    .egr_cbuf_free_valid        (xmit_free_valid),
    .egr_cbuf_free_idx          (output_purge_free_idx),
    .egr_cbuf_free_answer       (output_purge_free_answer),
    .egr_cbuf_free_cells        (output_purge_free_cells),
    .egr_cbuf_free_lead         (xmit_free_lead),
    .ntb_ctl_tx_valid           (xmit_tx_valid),
    .ntb_ctl_tx_data            (xmit_tx_data),
    .ntb_ctl_tx_sop             (xmit_tx_sop),
    .ntb_ctl_tx_hdr             (xmit_tx_hdr),
    .ctl_ntb_tx_ready           (xmit_tx_ready),
    .xmit_regs_err              (egr_regs_err)
  );

  assign output_purge_free_valid = xmit_free_valid;
  assign output_purge_free_lead = xmit_free_lead;

  // a partial free leaves the data side toward the purge flop in this cycle
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      part_done[source] = xmit_free_valid[source] && (xmit_free_lead[source] != '0);
    end
  end

  // transmit stop, discarded pieces and statistics
  assign piece_taken = issue_valid && xmit_ready;
  assign piece_bytes = tlp_has_data(issue_piece.hdr.tlp_type) ?
      STATS_BYTES_W'({length_dws(issue_piece.hdr.length), 2'b00}) : '0;

  kntb_egress_stop u_stop (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctn_stop_fenced    (ctn_output_fenced),
    .ctl_stop_restart   (ctl_output_restart),
    .issue_stop_load    (issue_load_valid && issue_ready),
    .issue_stop_discard (purge_output_discard_valid),
    .issue_stop_read    (local_output_read),
    .issue_stop_msix    (msix_output_pop),
    .issue_stop_take    (piece_taken),
    .issue_stop_source  (issue_piece.source),
    .issue_stop_bytes   (piece_bytes),
    .xmit_tx_valid      (xmit_tx_valid),
    .xmit_tx_data       (xmit_tx_data),
    .xmit_tx_sop        (xmit_tx_sop),
    .xmit_tx_hdr        (xmit_tx_hdr),
    .xmit_tx_ready      (xmit_tx_ready),
    .ntb_ctl_tx_valid   (ntb_ctl_tx_valid),
    .ntb_ctl_tx_data    (ntb_ctl_tx_data),
    .ntb_ctl_tx_sop     (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr     (ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready   (ctl_ntb_tx_ready),
    .stop_regs_read_drop(egr_regs_read_drop),
    .stop_regs_msix_drop(egr_regs_msix_drop),
    .stop_sched_refund  (output_sched_refund),
    .stop_stats_valid   (egr_stats_valid),
    .stop_stats_source  (egr_stats_source),
    .stop_stats_bytes   (egr_stats_bytes)
  );

  // stall score per class
  always_comb begin
    class_stall = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      class_stall = class_stall | sched_output_credit_stall[source];
    end
  end

  kntb_sched_stall u_stall (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_stall_weight   (regs_output_stall_weight),
    .regs_stall_threshold(regs_output_stall_threshold),
    .sched_stall_held    (class_stall),
    .ctn_stall_clear     (ctn_output_stall_clear),
    .ntb_ctl_tx_valid    (ntb_ctl_tx_valid),
    .ctl_ntb_tx_ready    (ctl_ntb_tx_ready),
    .ntb_ctl_tx_sop      (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr      (ntb_ctl_tx_hdr),
    .egr_ctn_stall       (egr_ctn_stall)
  );

  // credit stalls of every source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_stats_stall <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        egr_stats_stall[source] <= |sched_output_credit_stall[source];
      end
    end
  end

endmodule
