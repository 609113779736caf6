module kntb_port_slice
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
    output kntb_credit_inc_t [NUM_CLASSES-1:0] ntb_ctl_rx_credit,

    // controller transmit
    output logic ntb_ctl_tx_valid,
    output kntb_beat_t ntb_ctl_tx_data,
    output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
    output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
    input logic ctl_ntb_tx_ready,
    input kntb_credit_inc_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit,
    input kntb_credit_infinite_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,
    input logic ctl_ntb_link_up,
    input logic ctl_ntb_hot_reset,

    // controller configuration
    input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ntb_port_cfg,
    input logic [NUM_PORTS-1:0] ctl_trk_rcb_128,

    // cell buffer, one entry per client
    input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
    output logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    output kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    output kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx,
    output kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    output kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,

    // egress and local unit, one entry per buffer
    output logic [NUM_PORTS-1:0] egr_pop_valid,
    output kntb_class_e [NUM_PORTS-1:0] egr_pop_class,
    input logic [NUM_PORTS-1:0] egr_pop_credit,
    input logic [NUM_PORTS-1:0] egr_desc_valid,
    input logic [NUM_PORTS-1:0] egr_desc_empty,
    input kntb_class_e [NUM_PORTS-1:0] egr_desc_class,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_desc_idx,
    input kntb_desc_t [NUM_PORTS-1:0] egr_desc,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egr_voq_nonempty,
    output logic [NUM_PORTS-1:0] egr_rd_valid,
    output kntb_cell_ptr_t [NUM_PORTS-1:0] egr_rd_ptr,
    output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_rd_tag,
    output logic [NUM_PORTS-1:0] egr_rd_keep,
    input logic [NUM_PORTS-1:0] egr_rd_credit,
    input logic [NUM_PORTS-1:0] egr_ret_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_ret_tag,
    input kntb_beat_t [NUM_PORTS-1:0] egr_ret_data,
    input logic [NUM_PORTS-1:0] egr_ret_uncorrectable,
    output logic [NUM_PORTS-1:0] egr_free_valid,
    output kntb_desc_idx_t [NUM_PORTS-1:0] egr_free_idx,
    output logic [NUM_PORTS-1:0] egr_free_answer,
    output logic [NUM_PORTS-1:0] egr_free_cells,
    output logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_free_lead,
    input logic [NUM_PORTS-1:0] egr_purged_posted,
    output logic local_pop_valid,
    output kntb_class_e local_pop_class,
    output logic local_free_valid,
    output kntb_desc_idx_t local_free_idx,
    output logic local_free_answer,

    // posted sequence counters
    output kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
    input  kntb_seq_t [NUM_PORTS-1:0] egr_posted_enq_seq,

    // containment epoch of this ingress, and of every ingress for the egress
    output logic ing_egr_contain_epoch,
    input logic [NUM_PORTS-1:0] ing_egr_contain_epochs,

    // purge marks of the buffer
    output logic [NUM_PORTS-1:0] cbuf_egr_purged_posted,

    // statistics
    output logic egr_stats_valid,
    output kntb_port_t egr_stats_source,
    output logic [STATS_BYTES_W-1:0] egr_stats_bytes,
    output logic [NUM_PORTS-1:0] egr_stats_stall,

    // register file
    input kntb_cfg_t regs_cfg,
    input kntb_fw_entry_t [FW_ENTRIES-1:0] regs_ing_fw_table,
    input kntb_table_wr_t regs_ing_seg_wr,
    input logic regs_ing_seg_rd_req,
    input logic [SEG_W-1:0] regs_ing_seg_rd_index,
    output logic ing_regs_seg_rd_valid,
    output logic [63:0] ing_regs_seg_rd_data,
    input logic regs_ing_lookup_commit,
    output logic local_regs_req_valid,
    input logic regs_local_req_credit,
    output kntb_bar0_req_t local_regs_req,
    input logic regs_local_rsp_valid,
    input kntb_bar0_rsp_t regs_local_rsp,
    output kntb_err_event_t ing_regs_err,
    output kntb_err_event_t cbuf_regs_err,
    output kntb_err_event_t egr_regs_err,
    output logic [NUM_SLOTS-1:0] egr_regs_read_drop,
    output logic [NUM_SLOTS-1:0] egr_regs_msix_drop,
    output logic [NUM_PORTS-1:0] egr_regs_stale_drop,
    output kntb_err_event_t trk_regs_err,
    input logic regs_msix_req_valid,
    input kntb_msix_req_t regs_msix_req,
    output logic msix_regs_credit,
    output logic [NUM_PORTS-1:0] cbuf_regs_cell_corrected,
    input kntb_ecc_inject_t regs_cbuf_ecc_inject,
    output logic cbuf_regs_ecc_inject_done,
    output logic [TRK_COUNT_W-1:0] trk_regs_allocated,
    output logic [TRK_COUNT_W-1:0] trk_regs_quarantined,
    output logic trk_regs_unanswered,
    output logic local_regs_bar0_drop,
    output logic cbuf_regs_bar0_drop,
    output logic local_regs_read_drop,
    output logic msix_regs_write_drop,
    output kntb_ing_drops_t ing_regs_drops,

    // containment
    input logic ctn_fenced,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    input logic ctn_blocked,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic [NUM_PORTS-1:0] ctn_stale_drop,
    output logic egr_ctn_stall,
    output logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    output logic ing_ctn_enq_busy,
    output logic cbuf_ctn_enq_busy,
    output logic [NUM_PORTS-1:0] egr_ctn_purge_done,
    output logic [NUM_PORTS-1:0] egr_ctn_marks_held,
    output logic [NUM_PORTS-1:0] trk_ctn_purge_done,
    output logic [NUM_PORTS-1:0] local_ctn_purge_done
);

  // ingress to cell buffer
  kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr;
  logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid;
  logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid;
  kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data;
  logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid;
  kntb_class_e [NUM_SLOTS-1:0] ing_cbuf_arrival_class;
  logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits;
  logic ing_cbuf_enq_valid;
  logic cbuf_ing_enq_ready;
  kntb_port_t ing_cbuf_enq_dest;
  kntb_class_e ing_cbuf_enq_class;
  kntb_desc_t ing_cbuf_enq_desc;
  kntb_enq_op_e ing_cbuf_enq_op;
  kntb_desc_idx_t ing_cbuf_enq_link_idx;
  kntb_desc_idx_t cbuf_ing_enq_idx;
  logic cbuf_ing_synth_ready;
  logic ing_cbuf_drop_valid;
  logic cbuf_ing_drop_ready;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells;
  logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells;
  logic ing_cbuf_drop_cells_only;

  // tracker
  logic [NUM_PORTS-1:0] trk_egr_avail;
  logic [NUM_PORTS-1:0] trk_egr_avail_second;
  logic [NUM_PORTS-1:0] trk_egr_avail_third;
  kntb_trk_tag_t trk_egr_free_tag;
  kntb_trk_tag_t trk_egr_second_tag;
  kntb_trk_tag_t trk_egr_third_tag;
  logic [NUM_PORTS-1:0] trk_egr_head_next;
  logic egr_trk_alloc_valid;
  kntb_trk_entry_t egr_trk_alloc_entry;
  logic ing_trk_lookup_valid;
  logic trk_ing_lookup_ready;
  kntb_tlp_hdr_t ing_trk_lookup_hdr;
  logic trk_ing_result_valid;
  kntb_trk_result_t trk_ing_result;
  logic ing_trk_op_credit;
  logic [NUM_PORTS-1:0] ing_trk_synth_skip;
  logic [NUM_PORTS:0] cbuf_trk_synth_release;
  kntb_port_t [NUM_PORTS:0] cbuf_trk_synth_dest;
  logic [NUM_PORTS-1:0] cbuf_trk_synth_discard;

  // the tracker shares out exactly the buffer's built-completion descriptors
  if (kntb_tracker_pkg::TRK_SYNTH_DESCS != kntb_cellbuf_pkg::SYNTH_DESCS) begin : g_synth_check
    $error("kntb_port_slice: the tracker counts %0d built-completion descriptors, the buffer keeps %0d",
           kntb_tracker_pkg::TRK_SYNTH_DESCS, kntb_cellbuf_pkg::SYNTH_DESCS);
  end
  logic ing_trk_held_valid;
  logic ing_trk_held_dropped;
  logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells;
  logic [TRK_W-1:0] ing_trk_held_entry;
  kntb_desc_idx_t ing_trk_held_desc;
  logic ing_trk_lookup_idle;
  logic trk_egr_cancel_valid;
  kntb_port_t trk_egr_cancel_source;
  logic [TRK_W-1:0] trk_egr_cancel_index;

  // split-read pool
  logic [CELL_CNT_W-1:0] cbuf_egr_split_room;
  logic egr_cbuf_split_take_valid;
  logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells;
  logic trk_cbuf_split_return_valid;
  logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells;

  // internal sources
  logic local_egr_valid;
  kntb_internal_tlp_t local_egr_tlp;
  logic local_egr_read;
  logic local_egr_stand_in;
  logic egr_local_pop;
  kntb_seq_t [NUM_PORTS-1:0] egr_local_retired_seq;
  logic msix_egr_valid;
  kntb_internal_tlp_t msix_egr_tlp;
  logic egr_msix_pop;

  // register file values enter the slice through a flop
  kntb_cfg_t slice_cfg;
  kntb_fw_entry_t [FW_ENTRIES-1:0] slice_fw_table;
  kntb_table_wr_t slice_seg_wr;
  logic slice_seg_rd_req;
  logic [SEG_W-1:0] slice_seg_rd_index;
  logic slice_lookup_commit;

  kntb_regs_slice #(
      .PORT(PORT)
  ) u_regs_slice (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (regs_cfg),
      .regs_ing_fw_table     (regs_ing_fw_table),
      .regs_ing_seg_wr       (regs_ing_seg_wr),
      .regs_ing_seg_rd_req   (regs_ing_seg_rd_req),
      .regs_ing_seg_rd_index (regs_ing_seg_rd_index),
      .regs_ing_lookup_commit(regs_ing_lookup_commit),
      .slice_cfg             (slice_cfg),
      .slice_fw_table        (slice_fw_table),
      .slice_seg_wr          (slice_seg_wr),
      .slice_seg_rd_req      (slice_seg_rd_req),
      .slice_seg_rd_index    (slice_seg_rd_index),
      .slice_lookup_commit   (slice_lookup_commit)
  );

  kntb_ingress #(
      .PORT(PORT)
  ) u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctl_ntb_rx_valid             (ctl_ntb_rx_valid),
      .ctl_ntb_rx_data              (ctl_ntb_rx_data),
      .ctl_ntb_rx_sop               (ctl_ntb_rx_sop),
      .ctl_ntb_rx_hdr               (ctl_ntb_rx_hdr),
      .ctl_ntb_rx_bar_hit           (ctl_ntb_rx_bar_hit),
      .ctl_ing_port_cfg             (ctl_ntb_port_cfg),
      .regs_ing_cfg                 (slice_cfg),
      .regs_ing_fw_table            (slice_fw_table),
      .regs_ing_seg_wr              (slice_seg_wr),
      .regs_ing_seg_rd_req          (slice_seg_rd_req),
      .regs_ing_seg_rd_index        (slice_seg_rd_index),
      .ing_regs_seg_rd_valid        (ing_regs_seg_rd_valid),
      .ing_regs_seg_rd_data         (ing_regs_seg_rd_data),
      .regs_ing_lookup_commit       (slice_lookup_commit),
      .cbuf_ing_cell_alloc_ptr      (cbuf_ing_cell_alloc_ptr),
      .cbuf_ing_cell_alloc_valid    (cbuf_ing_cell_alloc_valid),
      .ing_cbuf_cell_wr_valid       (ing_cbuf_cell_wr_valid),
      .ing_cbuf_cell_wr_data        (ing_cbuf_cell_wr_data),
      .ing_cbuf_arrival_valid       (ing_cbuf_arrival_valid),
      .ing_cbuf_arrival_class       (ing_cbuf_arrival_class),
      .ing_cbuf_arrival_data_credits(ing_cbuf_arrival_data_credits),
      .ing_cbuf_enq_valid           (ing_cbuf_enq_valid),
      .cbuf_ing_enq_ready           (cbuf_ing_enq_ready),
      .ing_cbuf_enq_dest            (ing_cbuf_enq_dest),
      .ing_cbuf_enq_class           (ing_cbuf_enq_class),
      .ing_cbuf_enq_desc            (ing_cbuf_enq_desc),
      .ing_cbuf_enq_op              (ing_cbuf_enq_op),
      .ing_cbuf_enq_link_idx        (ing_cbuf_enq_link_idx),
      .cbuf_ing_enq_idx             (cbuf_ing_enq_idx),
      .cbuf_ing_synth_ready         (cbuf_ing_synth_ready),
      .ing_cbuf_drop_valid          (ing_cbuf_drop_valid),
      .cbuf_ing_drop_ready          (cbuf_ing_drop_ready),
      .ing_cbuf_drop_cells          (ing_cbuf_drop_cells),
      .ing_cbuf_drop_num_cells      (ing_cbuf_drop_num_cells),
      .ing_cbuf_drop_cells_only     (ing_cbuf_drop_cells_only),
      .ing_trk_lookup_valid         (ing_trk_lookup_valid),
      .trk_ing_lookup_ready         (trk_ing_lookup_ready),
      .ing_trk_lookup_hdr           (ing_trk_lookup_hdr),
      .trk_ing_result_valid         (trk_ing_result_valid),
      .trk_ing_result               (trk_ing_result),
      .ctn_ing_fenced               (ctn_fenced),
      .ctn_ing_unavail              (ctn_unavail),
      .ctn_ing_blocked              (ctn_blocked),
      .ing_regs_drops               (ing_regs_drops),
      .ing_trk_op_credit            (ing_trk_op_credit),
      .ing_trk_held_valid           (ing_trk_held_valid),
      .ing_trk_held_dropped         (ing_trk_held_dropped),
      .ing_trk_held_cells           (ing_trk_held_cells),
      .ing_trk_held_entry           (ing_trk_held_entry),
      .ing_trk_held_desc            (ing_trk_held_desc),
      .ing_trk_synth_skip           (ing_trk_synth_skip),
      .ing_trk_lookup_idle          (ing_trk_lookup_idle),
      .ing_egr_posted_enq_seq       (ing_egr_posted_enq_seq),
      .ing_egr_contain_epoch        (ing_egr_contain_epoch),
      .ing_regs_err                 (ing_regs_err),
      .ing_ctn_enq_busy             (ing_ctn_enq_busy)
  );

  kntb_cellbuf #(
      .PORT(PORT)
  ) u_cellbuf (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_cbuf_cfg                (slice_cfg),
      .cbuf_ing_cell_alloc_ptr      (cbuf_ing_cell_alloc_ptr),
      .cbuf_ing_cell_alloc_valid    (cbuf_ing_cell_alloc_valid),
      .ing_cbuf_cell_wr_valid       (ing_cbuf_cell_wr_valid),
      .ing_cbuf_cell_wr_data        (ing_cbuf_cell_wr_data),
      .ing_cbuf_arrival_valid       (ing_cbuf_arrival_valid),
      .ing_cbuf_arrival_class       (ing_cbuf_arrival_class),
      .ing_cbuf_arrival_data_credits(ing_cbuf_arrival_data_credits),
      .ing_cbuf_enq_valid           (ing_cbuf_enq_valid),
      .cbuf_ing_enq_ready           (cbuf_ing_enq_ready),
      .ing_cbuf_enq_op              (ing_cbuf_enq_op),
      .ing_cbuf_enq_dest            (ing_cbuf_enq_dest),
      .ing_cbuf_enq_class           (ing_cbuf_enq_class),
      .ing_cbuf_enq_desc            (ing_cbuf_enq_desc),
      .ing_cbuf_enq_link_idx        (ing_cbuf_enq_link_idx),
      .cbuf_ing_enq_idx             (cbuf_ing_enq_idx),
      .cbuf_ing_synth_ready         (cbuf_ing_synth_ready),
      .ing_cbuf_drop_valid          (ing_cbuf_drop_valid),
      .cbuf_ing_drop_ready          (cbuf_ing_drop_ready),
      .ing_cbuf_drop_cells          (ing_cbuf_drop_cells),
      .ing_cbuf_drop_num_cells      (ing_cbuf_drop_num_cells),
      .ing_cbuf_drop_cells_only     (ing_cbuf_drop_cells_only),
      .egr_cbuf_pop_valid           (egr_cbuf_pop_valid),
      .egr_cbuf_pop_class           (egr_cbuf_pop_class),
      .cbuf_egr_pop_credit          (cbuf_egr_pop_credit),
      .cbuf_egr_desc_valid          (cbuf_egr_desc_valid),
      .cbuf_egr_desc_empty          (cbuf_egr_desc_empty),
      .cbuf_egr_desc_class          (cbuf_egr_desc_class),
      .cbuf_egr_desc_idx            (cbuf_egr_desc_idx),
      .cbuf_egr_desc                (cbuf_egr_desc),
      .cbuf_egr_voq_nonempty        (cbuf_egr_voq_nonempty),
      .egr_cbuf_rd_valid            (egr_cbuf_rd_valid),
      .egr_cbuf_rd_ptr              (egr_cbuf_rd_ptr),
      .egr_cbuf_rd_tag              (egr_cbuf_rd_tag),
      .egr_cbuf_rd_keep             (egr_cbuf_rd_keep),
      .cbuf_egr_rd_credit           (cbuf_egr_rd_credit),
      .cbuf_egr_rd_valid            (cbuf_egr_rd_valid),
      .cbuf_egr_rd_tag              (cbuf_egr_rd_tag),
      .cbuf_egr_rd_data             (cbuf_egr_rd_data),
      .cbuf_egr_rd_uncorrectable    (cbuf_egr_rd_uncorrectable),
      .egr_cbuf_free_valid          (egr_cbuf_free_valid),
      .egr_cbuf_free_idx            (egr_cbuf_free_idx),
      .egr_cbuf_free_answer         (egr_cbuf_free_answer),
      .egr_cbuf_free_cells          (egr_cbuf_free_cells),
      .egr_cbuf_free_lead           (egr_cbuf_free_lead),
      .cbuf_egr_split_room          (cbuf_egr_split_room),
      .egr_cbuf_split_take_valid    (egr_cbuf_split_take_valid),
      .egr_cbuf_split_take_cells    (egr_cbuf_split_take_cells),
      .trk_cbuf_split_return_valid  (trk_cbuf_split_return_valid),
      .trk_cbuf_split_return_cells  (trk_cbuf_split_return_cells),
      .ctn_fenced                   (ctn_fenced),
      .ctn_purge                    (ctn_purge),
      .ctn_purge_fence              (ctn_purge_fence),
      .ctn_unavail                  (ctn_unavail),
      .cbuf_ctn_purge_done          (cbuf_ctn_purge_done),
      .cbuf_egr_purged_posted       (cbuf_egr_purged_posted),
      .cbuf_ctn_enq_busy            (cbuf_ctn_enq_busy),
      .cbuf_trk_synth_release       (cbuf_trk_synth_release),
      .cbuf_trk_synth_dest          (cbuf_trk_synth_dest),
      .cbuf_trk_synth_discard       (cbuf_trk_synth_discard),
      .ntb_ctl_rx_credit            (ntb_ctl_rx_credit),
      .cbuf_regs_err                (cbuf_regs_err),
      .cbuf_regs_cell_corrected     (cbuf_regs_cell_corrected),
      .cbuf_regs_bar0_drop          (cbuf_regs_bar0_drop),
      .regs_cbuf_ecc_inject         (regs_cbuf_ecc_inject),
      .cbuf_regs_ecc_inject_done    (cbuf_regs_ecc_inject_done)
  );


  kntb_egress #(
      .PORT(PORT)
  ) u_egress (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctl_egr_port_cfg          (ctl_ntb_port_cfg[PORT]),
      .regs_egr_cfg              (slice_cfg),
      .cbuf_egr_voq_nonempty     (egr_voq_nonempty),
      .egr_cbuf_pop_valid        (egr_pop_valid),
      .egr_cbuf_pop_class        (egr_pop_class),
      .cbuf_egr_pop_credit       (egr_pop_credit),
      .cbuf_egr_desc_valid       (egr_desc_valid),
      .cbuf_egr_desc_empty       (egr_desc_empty),
      .cbuf_egr_desc_class       (egr_desc_class),
      .cbuf_egr_desc_idx         (egr_desc_idx),
      .cbuf_egr_desc             (egr_desc),
      .egr_cbuf_rd_valid         (egr_rd_valid),
      .egr_cbuf_rd_ptr           (egr_rd_ptr),
      .egr_cbuf_rd_tag           (egr_rd_tag),
      .egr_cbuf_rd_keep          (egr_rd_keep),
      .cbuf_egr_rd_credit        (egr_rd_credit),
      .cbuf_egr_rd_valid         (egr_ret_valid),
      .cbuf_egr_rd_tag           (egr_ret_tag),
      .cbuf_egr_rd_data          (egr_ret_data),
      .cbuf_egr_rd_uncorrectable (egr_ret_uncorrectable),
      .egr_cbuf_free_valid       (egr_free_valid),
      .egr_cbuf_free_idx         (egr_free_idx),
      .egr_cbuf_free_answer      (egr_free_answer),
      .egr_cbuf_free_cells       (egr_free_cells),
      .egr_cbuf_free_lead        (egr_free_lead),
      .ing_egr_posted_enq_seq    (egr_posted_enq_seq),
      .ing_egr_contain_epoch     (ing_egr_contain_epochs),
      .cbuf_egr_purged_posted    (egr_purged_posted),
      .local_egr_valid           (local_egr_valid),
      .local_egr_tlp             (local_egr_tlp),
      .local_egr_read            (local_egr_read),
      .local_egr_stand_in        (local_egr_stand_in),
      .egr_local_pop             (egr_local_pop),
      .egr_local_retired_seq     (egr_local_retired_seq),
      .msix_egr_valid            (msix_egr_valid),
      .msix_egr_tlp              (msix_egr_tlp),
      .egr_msix_pop              (egr_msix_pop),
      .trk_egr_avail             (trk_egr_avail),
      .trk_egr_avail_second      (trk_egr_avail_second),
      .trk_egr_avail_third       (trk_egr_avail_third),
      .trk_egr_free_tag          (trk_egr_free_tag),
      .trk_egr_second_tag        (trk_egr_second_tag),
      .trk_egr_third_tag         (trk_egr_third_tag),
      .trk_egr_head_next         (trk_egr_head_next),
      .egr_trk_alloc_valid       (egr_trk_alloc_valid),
      .egr_trk_alloc_entry       (egr_trk_alloc_entry),
      .trk_egr_cancel_valid      (trk_egr_cancel_valid),
      .trk_egr_cancel_source     (trk_egr_cancel_source),
      .trk_egr_cancel_index      (trk_egr_cancel_index),
      .cbuf_egr_split_room       (cbuf_egr_split_room),
      .egr_cbuf_split_take_valid (egr_cbuf_split_take_valid),
      .egr_cbuf_split_take_cells (egr_cbuf_split_take_cells),
      .ntb_ctl_tx_valid          (ntb_ctl_tx_valid),
      .ntb_ctl_tx_data           (ntb_ctl_tx_data),
      .ntb_ctl_tx_sop            (ntb_ctl_tx_sop),
      .ntb_ctl_tx_hdr            (ntb_ctl_tx_hdr),
      .ctl_ntb_tx_ready          (ctl_ntb_tx_ready),
      .ctl_ntb_tx_credit         (ctl_ntb_tx_credit),
      .ctl_ntb_tx_credit_infinite(ctl_ntb_tx_credit_infinite),
      .ctl_ntb_link_up           (ctl_ntb_link_up),
      .ctl_ntb_hot_reset         (ctl_ntb_hot_reset),
      .ctn_egr_fenced            (ctn_fenced),
      .ctn_egr_unavail           (ctn_unavail),
      .ctn_egr_purge             (ctn_purge),
      .ctn_egr_purge_fence       (ctn_purge_fence),
      .ctn_egr_stale_drop        (ctn_stale_drop),
      .egr_ctn_purge_done        (egr_ctn_purge_done),
      .egr_ctn_marks_held        (egr_ctn_marks_held),
      .egr_ctn_stall             (egr_ctn_stall),
      .egr_stats_valid           (egr_stats_valid),
      .egr_stats_source          (egr_stats_source),
      .egr_stats_bytes           (egr_stats_bytes),
      .egr_stats_stall           (egr_stats_stall),
      .egr_regs_err              (egr_regs_err),
      .egr_regs_read_drop        (egr_regs_read_drop),
      .egr_regs_msix_drop        (egr_regs_msix_drop),
      .egr_regs_stale_drop       (egr_regs_stale_drop)
  );

  kntb_tracker #(
      .PORT(PORT)
  ) u_tracker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_trk_cfg               (slice_cfg),
      .ctl_trk_rcb_128            (ctl_trk_rcb_128),
      .trk_egr_avail              (trk_egr_avail),
      .trk_egr_avail_second       (trk_egr_avail_second),
      .trk_egr_avail_third        (trk_egr_avail_third),
      .trk_egr_free_tag           (trk_egr_free_tag),
      .trk_egr_second_tag         (trk_egr_second_tag),
      .trk_egr_third_tag          (trk_egr_third_tag),
      .trk_egr_head_next          (trk_egr_head_next),
      .egr_trk_alloc_valid        (egr_trk_alloc_valid),
      .egr_trk_alloc_entry        (egr_trk_alloc_entry),
      .trk_egr_cancel_valid       (trk_egr_cancel_valid),
      .trk_egr_cancel_source      (trk_egr_cancel_source),
      .trk_egr_cancel_index       (trk_egr_cancel_index),
      .ing_trk_lookup_valid       (ing_trk_lookup_valid),
      .trk_ing_lookup_ready       (trk_ing_lookup_ready),
      .ing_trk_lookup_hdr         (ing_trk_lookup_hdr),
      .trk_ing_result_valid       (trk_ing_result_valid),
      .trk_ing_result             (trk_ing_result),
      .ing_trk_op_credit          (ing_trk_op_credit),
      .ing_trk_held_valid         (ing_trk_held_valid),
      .ing_trk_held_dropped       (ing_trk_held_dropped),
      .ing_trk_held_cells         (ing_trk_held_cells),
      .ing_trk_held_entry         (ing_trk_held_entry),
      .ing_trk_held_desc          (ing_trk_held_desc),
      .ing_trk_lookup_idle        (ing_trk_lookup_idle),
      .ing_trk_synth_skip         (ing_trk_synth_skip),
      .cbuf_trk_synth_release     (cbuf_trk_synth_release),
      .cbuf_trk_synth_dest        (cbuf_trk_synth_dest),
      .cbuf_trk_synth_discard     (cbuf_trk_synth_discard),
      .ctn_purge                  (ctn_purge),
      .ctn_purge_fence            (ctn_purge_fence),
      .trk_ctn_purge_done         (trk_ctn_purge_done),
      .trk_cbuf_split_return_valid(trk_cbuf_split_return_valid),
      .trk_cbuf_split_return_cells(trk_cbuf_split_return_cells),
      .trk_regs_err               (trk_regs_err),
      .trk_regs_allocated         (trk_regs_allocated),
      .trk_regs_quarantined       (trk_regs_quarantined),
      .trk_regs_unanswered        (trk_regs_unanswered)
  );

  kntb_local #(
      .PORT(PORT)
  ) u_local (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_local_port_cfg      (ctl_ntb_port_cfg[PORT]),
      .local_cbuf_pop_valid    (local_pop_valid),
      .local_cbuf_pop_class    (local_pop_class),
      .cbuf_local_pop_credit   (egr_pop_credit[PORT]),
      .cbuf_local_voq_nonempty (egr_voq_nonempty[PORT]),
      .cbuf_local_desc_valid   (egr_desc_valid[PORT]),
      .cbuf_local_desc_empty   (egr_desc_empty[PORT]),
      .cbuf_local_desc_idx     (egr_desc_idx[PORT]),
      .cbuf_local_desc         (egr_desc[PORT]),
      .local_cbuf_free_valid   (local_free_valid),
      .local_cbuf_free_idx     (local_free_idx),
      .local_cbuf_free_answer  (local_free_answer),
      .ing_local_posted_enq_seq(egr_posted_enq_seq),
      .local_regs_req_valid    (local_regs_req_valid),
      .regs_local_req_credit   (regs_local_req_credit),
      .local_regs_req          (local_regs_req),
      .regs_local_rsp_valid    (regs_local_rsp_valid),
      .regs_local_rsp          (regs_local_rsp),
      .local_egr_valid         (local_egr_valid),
      .local_egr_tlp           (local_egr_tlp),
      .local_egr_read          (local_egr_read),
      .local_egr_stand_in      (local_egr_stand_in),
      .egr_local_pop           (egr_local_pop),
      .msix_local_waiting      (msix_egr_valid),
      .ctn_local_fenced        (ctn_fenced),
      .ctn_local_unavail       (ctn_unavail[PORT]),
      .ctn_local_purge         (ctn_purge),
      .ctn_local_purge_fence   (ctn_purge_fence),
      .egr_local_retired_seq   (egr_local_retired_seq),
      .local_ctn_purge_done    (local_ctn_purge_done),
      .local_regs_read_drop    (local_regs_read_drop),
      .local_regs_bar0_drop    (local_regs_bar0_drop)
  );

  kntb_msix #(
      .PORT(PORT)
  ) u_msix (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_msix_port_cfg      (ctl_ntb_port_cfg[PORT]),
      .regs_msix_req_valid    (regs_msix_req_valid),
      .regs_msix_req          (regs_msix_req),
      .msix_regs_credit       (msix_regs_credit),
      .ing_msix_posted_enq_seq(egr_posted_enq_seq),
      .msix_egr_valid         (msix_egr_valid),
      .msix_egr_tlp           (msix_egr_tlp),
      .egr_msix_pop           (egr_msix_pop),
      .ctn_msix_fenced        (ctn_fenced),
      .ctn_msix_unavail       (ctn_unavail[PORT]),
      .ctn_msix_purge         (ctn_purge),
      .ctn_msix_purge_fence   (ctn_purge_fence),
      .egr_msix_retired_seq   (egr_local_retired_seq),
      .msix_regs_write_drop   (msix_regs_write_drop)
  );

endmodule
