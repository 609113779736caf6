module kntb_top
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // controller receive
  input logic [NUM_PORTS-1:0] ctl_ntb_rx_valid,
  input kntb_beat_t [NUM_PORTS-1:0] ctl_ntb_rx_data,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_sop,
  input kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
  input kntb_bar_hit_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit,
  output kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ntb_ctl_rx_credit,

  // controller transmit
  output logic [NUM_PORTS-1:0] ntb_ctl_tx_valid,
  output kntb_beat_t [NUM_PORTS-1:0] ntb_ctl_tx_data,
  output logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  output kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic [NUM_PORTS-1:0] ctl_ntb_tx_ready,
  input kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit,
  input kntb_credit_infinite_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,

  // controller configuration and port events
  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ntb_port_cfg,
  input logic [NUM_PORTS-1:0] ctl_ntb_link_up,
  input logic [NUM_PORTS-1:0] ctl_ntb_hot_reset,
  input logic [NUM_PORTS-1:0] ctl_ntb_flr,
  output logic [NUM_PORTS-1:0] ntb_ctl_flr_done,

  // management
  input logic mgmt_ntb_awvalid,
  output logic ntb_mgmt_awready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_awaddr,
  input logic [2:0] mgmt_ntb_awprot,
  input logic mgmt_ntb_wvalid,
  output logic ntb_mgmt_wready,
  input logic [AXIL_DATA_W-1:0] mgmt_ntb_wdata,
  input logic [AXIL_DATA_W/8-1:0] mgmt_ntb_wstrb,
  output logic ntb_mgmt_bvalid,
  input logic mgmt_ntb_bready,
  output logic [1:0] ntb_mgmt_bresp,
  input logic mgmt_ntb_arvalid,
  output logic ntb_mgmt_arready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_araddr,
  input logic [2:0] mgmt_ntb_arprot,
  output logic ntb_mgmt_rvalid,
  input logic mgmt_ntb_rready,
  output logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata,
  output logic [1:0] ntb_mgmt_rresp,
  output logic ntb_mgmt_irq
);

  logic rst_sync_n;

  // cell buffer clients, indexed [buffer][client]; client equal to buffer is the local unit
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_pop_valid;
  kntb_class_e [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_pop_class;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_pop_credit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_desc_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_desc_empty;
  kntb_class_e [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_desc_class;
  kntb_desc_idx_t [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_desc_idx;
  kntb_desc_t [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_desc;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_rd_valid;
  kntb_cell_ptr_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_rd_ptr;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_rd_keep;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_rd_credit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_rd_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag;
  kntb_beat_t [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_rd_data;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_free_idx;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_free_answer;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_cbuf_free_cells;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead;

  // the same client signals seen from the client side, indexed [client][buffer]
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_pop_valid;
  kntb_class_e [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_pop_class;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_pop_credit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_desc_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_desc_empty;
  kntb_class_e [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_desc_class;
  kntb_desc_idx_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_desc_idx;
  kntb_desc_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_desc;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] egr_voq_nonempty;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_rd_valid;
  kntb_cell_ptr_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_rd_ptr;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_rd_tag;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_rd_keep;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_rd_credit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ret_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_ret_tag;
  kntb_beat_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ret_data;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ret_uncorrectable;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_free_idx;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_free_answer;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_free_cells;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_free_lead;
  logic [NUM_PORTS-1:0] local_pop_valid;
  kntb_class_e [NUM_PORTS-1:0] local_pop_class;
  logic [NUM_PORTS-1:0] local_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] local_free_idx;
  logic [NUM_PORTS-1:0] local_free_answer;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_purged_posted;

  // posted sequence counters, indexed [source][destination] and transposed
  kntb_seq_t [NUM_PORTS-1:0][NUM_PORTS-1:0] ing_egr_posted_enq_seq;
  kntb_seq_t [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_posted_enq_seq;
  logic [NUM_PORTS-1:0] ing_egr_contain_epoch;

  // purge marks and statistics of each slice
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_egr_purged_posted;
  logic [NUM_PORTS-1:0] egr_stats_valid;
  kntb_port_t [NUM_PORTS-1:0] egr_stats_source;
  logic [NUM_PORTS-1:0][STATS_BYTES_W-1:0] egr_stats_bytes;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_stats_stall;
  logic [NUM_PORTS-1:0] ctl_trk_rcb_128;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      ctl_trk_rcb_128[port] = ctl_ntb_port_cfg[port].rcb_128;
    end
  end

  // register file
  kntb_cfg_t regs_cfg;
  kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] regs_ing_fw_table;
  kntb_table_wr_t [NUM_PORTS-1:0] regs_ing_seg_wr;
  logic [NUM_PORTS-1:0] regs_ing_seg_rd_req;
  logic [NUM_PORTS-1:0][SEG_W-1:0] regs_ing_seg_rd_index;
  logic [NUM_PORTS-1:0] ing_regs_seg_rd_valid;
  logic [NUM_PORTS-1:0][63:0] ing_regs_seg_rd_data;
  logic [NUM_PORTS-1:0] regs_ing_lookup_commit;
  logic [NUM_PORTS-1:0] local_regs_req_valid;
  logic [NUM_PORTS-1:0] regs_local_req_credit;
  kntb_bar0_req_t [NUM_PORTS-1:0] local_regs_req;
  logic [NUM_PORTS-1:0] regs_local_rsp_valid;
  kntb_bar0_rsp_t [NUM_PORTS-1:0] regs_local_rsp;
  kntb_err_event_t [NUM_PORTS-1:0] ing_regs_err;
  kntb_err_event_t [NUM_PORTS-1:0] cbuf_regs_err;
  kntb_err_event_t [NUM_PORTS-1:0] egr_regs_err;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_read_drop;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_msix_drop;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_regs_stale_drop;
  kntb_err_event_t [NUM_PORTS-1:0] trk_regs_err;
  logic [NUM_PORTS-1:0] regs_msix_req_valid;
  kntb_msix_req_t [NUM_PORTS-1:0] regs_msix_req;
  logic [NUM_PORTS-1:0] msix_regs_credit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_regs_cell_corrected;
  kntb_ecc_inject_t [NUM_PORTS-1:0] regs_cbuf_ecc_inject;
  logic [NUM_PORTS-1:0] cbuf_regs_ecc_inject_done;
  logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_allocated;
  logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_quarantined;
  logic [NUM_PORTS-1:0] trk_regs_unanswered;
  logic [NUM_PORTS-1:0] local_regs_bar0_drop;
  logic [NUM_PORTS-1:0] cbuf_regs_bar0_drop;

  // containment
  logic [NUM_PORTS-1:0] ctn_fenced;
  logic [NUM_PORTS-1:0] ctn_unavail;
  logic [NUM_PORTS-1:0] ctn_blocked;
  logic [NUM_PORTS-1:0] ctn_purge;
  logic [NUM_PORTS-1:0] ctn_purge_fence;
  logic [NUM_PORTS-1:0] ctn_stale_drop;
  kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status;
  logic [NUM_PORTS-1:0] ctn_regs_event;
  logic [NUM_PORTS-1:0] egr_ctn_stall;
  logic [NUM_PORTS-1:0] regs_ctn_release;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_ctn_purge_done;
  logic [NUM_PORTS-1:0] ing_ctn_enq_busy;
  logic [NUM_PORTS-1:0] cbuf_ctn_enq_busy;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_purge_done;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_marks_held;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] trk_ctn_purge_done;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] local_ctn_purge_done;
  logic [NUM_PORTS-1:0] local_regs_read_drop;
  logic [NUM_PORTS-1:0] msix_regs_write_drop;
  kntb_ing_drops_t [NUM_PORTS-1:0] ing_regs_drops;

  // statistics
  logic regs_stats_rd_valid;
  kntb_stats_rd_req_t regs_stats_rd_req;
  logic stats_regs_rd_valid;
  logic [REG_DATA_W-1:0] stats_regs_rd_data;

  kntb_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_async_n(rst_n),
    .rst_sync_n (rst_sync_n)
  );

  // client view of the buffers
  always_comb begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      for (int buffer = 0; buffer < NUM_PORTS; buffer++) begin
        egr_cbuf_pop_valid[buffer][client] = (client == buffer) ? local_pop_valid[client] :
            egr_pop_valid[client][buffer];
        egr_cbuf_pop_class[buffer][client] = (client == buffer) ? local_pop_class[client] :
            egr_pop_class[client][buffer];
        egr_pop_credit[client][buffer] = cbuf_egr_pop_credit[buffer][client];
        egr_desc_valid[client][buffer] = cbuf_egr_desc_valid[buffer][client];
        egr_desc_empty[client][buffer] = cbuf_egr_desc_empty[buffer][client];
        egr_desc_class[client][buffer] = cbuf_egr_desc_class[buffer][client];
        egr_desc_idx[client][buffer] = cbuf_egr_desc_idx[buffer][client];
        egr_desc[client][buffer] = cbuf_egr_desc[buffer][client];
        egr_voq_nonempty[client][buffer] = cbuf_egr_voq_nonempty[buffer][client];
        egr_cbuf_rd_valid[buffer][client] = (client != buffer) && egr_rd_valid[client][buffer];
        egr_cbuf_rd_ptr[buffer][client] = egr_rd_ptr[client][buffer];
        egr_cbuf_rd_tag[buffer][client] = egr_rd_tag[client][buffer];
        egr_cbuf_rd_keep[buffer][client] = egr_rd_keep[client][buffer];
        egr_rd_credit[client][buffer] = cbuf_egr_rd_credit[buffer][client];
        egr_ret_valid[client][buffer] = cbuf_egr_rd_valid[buffer][client];
        egr_ret_tag[client][buffer] = cbuf_egr_rd_tag[buffer][client];
        egr_ret_data[client][buffer] = cbuf_egr_rd_data[buffer][client];
        egr_ret_uncorrectable[client][buffer] = cbuf_egr_rd_uncorrectable[buffer][client];
        egr_cbuf_free_valid[buffer][client] = (client == buffer) ? local_free_valid[client] :
            egr_free_valid[client][buffer];
        egr_cbuf_free_idx[buffer][client] = (client == buffer) ? local_free_idx[client] :
            egr_free_idx[client][buffer];
        egr_cbuf_free_answer[buffer][client] = (client == buffer) ? local_free_answer[client] :
            egr_free_answer[client][buffer];
        egr_cbuf_free_cells[buffer][client] = (client != buffer) && egr_free_cells[client][buffer];
        egr_cbuf_free_lead[buffer][client] = (client == buffer) ? '0 : egr_free_lead[client][buffer];
        egr_posted_enq_seq[client][buffer] = ing_egr_posted_enq_seq[buffer][client];
        egr_purged_posted[client][buffer] = cbuf_egr_purged_posted[buffer][client];
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port

    kntb_port_slice #(
      .PORT(port)
    ) u_slice (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ctl_ntb_rx_valid          (ctl_ntb_rx_valid[port]),
      .ctl_ntb_rx_data           (ctl_ntb_rx_data[port]),
      .ctl_ntb_rx_sop            (ctl_ntb_rx_sop[port]),
      .ctl_ntb_rx_hdr            (ctl_ntb_rx_hdr[port]),
      .ctl_ntb_rx_bar_hit        (ctl_ntb_rx_bar_hit[port]),
      .ntb_ctl_rx_credit         (ntb_ctl_rx_credit[port]),
      .ntb_ctl_tx_valid          (ntb_ctl_tx_valid[port]),
      .ntb_ctl_tx_data           (ntb_ctl_tx_data[port]),
      .ntb_ctl_tx_sop            (ntb_ctl_tx_sop[port]),
      .ntb_ctl_tx_hdr            (ntb_ctl_tx_hdr[port]),
      .ctl_ntb_tx_ready          (ctl_ntb_tx_ready[port]),
      .ctl_ntb_tx_credit         (ctl_ntb_tx_credit[port]),
      .ctl_ntb_tx_credit_infinite(ctl_ntb_tx_credit_infinite[port]),
      .ctl_ntb_link_up           (ctl_ntb_link_up[port]),
      .ctl_ntb_hot_reset         (ctl_ntb_hot_reset[port]),
      .ctl_ntb_port_cfg          (ctl_ntb_port_cfg),
      .egr_cbuf_pop_valid        (egr_cbuf_pop_valid[port]),
      .egr_cbuf_pop_class        (egr_cbuf_pop_class[port]),
      .cbuf_egr_pop_credit       (cbuf_egr_pop_credit[port]),
      .cbuf_egr_desc_valid       (cbuf_egr_desc_valid[port]),
      .cbuf_egr_desc_empty       (cbuf_egr_desc_empty[port]),
      .cbuf_egr_desc_class       (cbuf_egr_desc_class[port]),
      .cbuf_egr_desc_idx         (cbuf_egr_desc_idx[port]),
      .cbuf_egr_desc             (cbuf_egr_desc[port]),
      .cbuf_egr_voq_nonempty     (cbuf_egr_voq_nonempty[port]),
      .egr_cbuf_rd_valid         (egr_cbuf_rd_valid[port]),
      .egr_cbuf_rd_ptr           (egr_cbuf_rd_ptr[port]),
      .egr_cbuf_rd_tag           (egr_cbuf_rd_tag[port]),
      .egr_cbuf_rd_keep          (egr_cbuf_rd_keep[port]),
      .cbuf_egr_rd_credit        (cbuf_egr_rd_credit[port]),
      .cbuf_egr_rd_valid         (cbuf_egr_rd_valid[port]),
      .cbuf_egr_rd_tag           (cbuf_egr_rd_tag[port]),
      .cbuf_egr_rd_data          (cbuf_egr_rd_data[port]),
      .cbuf_egr_rd_uncorrectable (cbuf_egr_rd_uncorrectable[port]),
      .egr_cbuf_free_valid       (egr_cbuf_free_valid[port]),
      .egr_cbuf_free_idx         (egr_cbuf_free_idx[port]),
      .egr_cbuf_free_answer      (egr_cbuf_free_answer[port]),
      .egr_cbuf_free_cells       (egr_cbuf_free_cells[port]),
      .egr_cbuf_free_lead        (egr_cbuf_free_lead[port]),
      .egr_pop_valid             (egr_pop_valid[port]),
      .egr_pop_class             (egr_pop_class[port]),
      .egr_pop_credit            (egr_pop_credit[port]),
      .egr_desc_valid            (egr_desc_valid[port]),
      .egr_desc_empty            (egr_desc_empty[port]),
      .egr_desc_class            (egr_desc_class[port]),
      .egr_desc_idx              (egr_desc_idx[port]),
      .egr_desc                  (egr_desc[port]),
      .egr_voq_nonempty          (egr_voq_nonempty[port]),
      .egr_rd_valid              (egr_rd_valid[port]),
      .egr_rd_ptr                (egr_rd_ptr[port]),
      .egr_rd_tag                (egr_rd_tag[port]),
      .egr_rd_keep               (egr_rd_keep[port]),
      .egr_rd_credit             (egr_rd_credit[port]),
      .egr_ret_valid             (egr_ret_valid[port]),
      .egr_ret_tag               (egr_ret_tag[port]),
      .egr_ret_data              (egr_ret_data[port]),
      .egr_ret_uncorrectable     (egr_ret_uncorrectable[port]),
      .egr_free_valid            (egr_free_valid[port]),
      .egr_free_idx              (egr_free_idx[port]),
      .egr_free_answer           (egr_free_answer[port]),
      .egr_free_cells            (egr_free_cells[port]),
      .egr_free_lead             (egr_free_lead[port]),
      .local_pop_valid           (local_pop_valid[port]),
      .local_pop_class           (local_pop_class[port]),
      .local_free_valid          (local_free_valid[port]),
      .local_free_idx            (local_free_idx[port]),
      .local_free_answer         (local_free_answer[port]),
      .egr_purged_posted         (egr_purged_posted[port]),
      .ing_egr_posted_enq_seq    (ing_egr_posted_enq_seq[port]),
      .egr_posted_enq_seq        (egr_posted_enq_seq[port]),
      .ing_egr_contain_epoch     (ing_egr_contain_epoch[port]),
      .ing_egr_contain_epochs    (ing_egr_contain_epoch),
      .cbuf_egr_purged_posted    (cbuf_egr_purged_posted[port]),
      .egr_stats_valid           (egr_stats_valid[port]),
      .egr_stats_source          (egr_stats_source[port]),
      .egr_stats_bytes           (egr_stats_bytes[port]),
      .egr_stats_stall           (egr_stats_stall[port]),
      .ctl_trk_rcb_128           (ctl_trk_rcb_128),
      .regs_cfg                  (regs_cfg),
      .regs_ing_fw_table         (regs_ing_fw_table[port]),
      .regs_ing_seg_wr           (regs_ing_seg_wr[port]),
      .regs_ing_seg_rd_req       (regs_ing_seg_rd_req[port]),
      .regs_ing_seg_rd_index     (regs_ing_seg_rd_index[port]),
      .ing_regs_seg_rd_valid     (ing_regs_seg_rd_valid[port]),
      .ing_regs_seg_rd_data      (ing_regs_seg_rd_data[port]),
      .regs_ing_lookup_commit    (regs_ing_lookup_commit[port]),
      .local_regs_req_valid      (local_regs_req_valid[port]),
      .regs_local_req_credit     (regs_local_req_credit[port]),
      .local_regs_req            (local_regs_req[port]),
      .regs_local_rsp_valid      (regs_local_rsp_valid[port]),
      .regs_local_rsp            (regs_local_rsp[port]),
      .ing_regs_err              (ing_regs_err[port]),
      .cbuf_regs_err             (cbuf_regs_err[port]),
      .egr_regs_err              (egr_regs_err[port]),
      .egr_regs_read_drop        (egr_regs_read_drop[port]),
      .egr_regs_msix_drop        (egr_regs_msix_drop[port]),
      .egr_regs_stale_drop       (egr_regs_stale_drop[port]),
      .trk_regs_err              (trk_regs_err[port]),
      .regs_msix_req_valid       (regs_msix_req_valid[port]),
      .regs_msix_req             (regs_msix_req[port]),
      .msix_regs_credit          (msix_regs_credit[port]),
      .cbuf_regs_cell_corrected  (cbuf_regs_cell_corrected[port]),
      .regs_cbuf_ecc_inject      (regs_cbuf_ecc_inject[port]),
      .cbuf_regs_ecc_inject_done (cbuf_regs_ecc_inject_done[port]),
      .trk_regs_allocated        (trk_regs_allocated[port]),
      .trk_regs_quarantined      (trk_regs_quarantined[port]),
      .trk_regs_unanswered       (trk_regs_unanswered[port]),
      .local_regs_bar0_drop      (local_regs_bar0_drop[port]),
      .cbuf_regs_bar0_drop       (cbuf_regs_bar0_drop[port]),
      .ctn_fenced                (ctn_fenced[port]),
      .ctn_unavail               (ctn_unavail),
      .ctn_blocked               (ctn_blocked[port]),
      .ctn_purge                 (ctn_purge),
      .ctn_purge_fence           (ctn_purge_fence),
      .ctn_stale_drop            (ctn_stale_drop),
      .egr_ctn_stall             (egr_ctn_stall[port]),
      .cbuf_ctn_purge_done       (cbuf_ctn_purge_done[port]),
      .ing_ctn_enq_busy          (ing_ctn_enq_busy[port]),
      .cbuf_ctn_enq_busy         (cbuf_ctn_enq_busy[port]),
      .egr_ctn_purge_done        (egr_ctn_purge_done[port]),
      .egr_ctn_marks_held        (egr_ctn_marks_held[port]),
      .trk_ctn_purge_done        (trk_ctn_purge_done[port]),
      .local_ctn_purge_done      (local_ctn_purge_done[port]),
      .local_regs_read_drop      (local_regs_read_drop[port]),
      .msix_regs_write_drop      (msix_regs_write_drop[port]),
      .ing_regs_drops            (ing_regs_drops[port])
    );

  end : g_port

  kntb_regs u_regs (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .mgmt_ntb_awvalid      (mgmt_ntb_awvalid),
    .ntb_mgmt_awready      (ntb_mgmt_awready),
    .mgmt_ntb_awaddr       (mgmt_ntb_awaddr),
    .mgmt_ntb_awprot       (mgmt_ntb_awprot),
    .mgmt_ntb_wvalid       (mgmt_ntb_wvalid),
    .ntb_mgmt_wready       (ntb_mgmt_wready),
    .mgmt_ntb_wdata        (mgmt_ntb_wdata),
    .mgmt_ntb_wstrb        (mgmt_ntb_wstrb),
    .ntb_mgmt_bvalid       (ntb_mgmt_bvalid),
    .mgmt_ntb_bready       (mgmt_ntb_bready),
    .ntb_mgmt_bresp        (ntb_mgmt_bresp),
    .mgmt_ntb_arvalid      (mgmt_ntb_arvalid),
    .ntb_mgmt_arready      (ntb_mgmt_arready),
    .mgmt_ntb_araddr       (mgmt_ntb_araddr),
    .mgmt_ntb_arprot       (mgmt_ntb_arprot),
    .ntb_mgmt_rvalid       (ntb_mgmt_rvalid),
    .mgmt_ntb_rready       (mgmt_ntb_rready),
    .ntb_mgmt_rdata        (ntb_mgmt_rdata),
    .ntb_mgmt_rresp        (ntb_mgmt_rresp),
    .ntb_mgmt_irq          (ntb_mgmt_irq),
    .ctl_regs_port_cfg     (ctl_ntb_port_cfg),
    .regs_cfg              (regs_cfg),
    .regs_ing_fw_table     (regs_ing_fw_table),
    .regs_ing_seg_wr       (regs_ing_seg_wr),
    .regs_ing_seg_rd_req   (regs_ing_seg_rd_req),
    .regs_ing_seg_rd_index (regs_ing_seg_rd_index),
    .ing_regs_seg_rd_valid (ing_regs_seg_rd_valid),
    .ing_regs_seg_rd_data  (ing_regs_seg_rd_data),
    .regs_ing_lookup_commit(regs_ing_lookup_commit),
    .local_regs_req_valid  (local_regs_req_valid),
    .regs_local_req_credit (regs_local_req_credit),
    .local_regs_req        (local_regs_req),
    .regs_local_rsp_valid  (regs_local_rsp_valid),
    .regs_local_rsp        (regs_local_rsp),
    .regs_msix_req_valid   (regs_msix_req_valid),
    .regs_msix_req         (regs_msix_req),
    .msix_regs_credit      (msix_regs_credit),
    .ctn_regs_status       (ctn_regs_status),
    .ctn_regs_event        (ctn_regs_event),
    .ing_regs_drops        (ing_regs_drops),
    .egr_regs_stale_drop   (egr_regs_stale_drop),
    .regs_ctn_release      (regs_ctn_release),
    .regs_stats_rd_valid   (regs_stats_rd_valid),
    .regs_stats_rd_req     (regs_stats_rd_req),
    .stats_regs_rd_valid   (stats_regs_rd_valid),
    .stats_regs_rd_data    (stats_regs_rd_data),
    .ing_regs_err          (ing_regs_err),
    .cbuf_regs_err         (cbuf_regs_err),
    .egr_regs_err          (egr_regs_err),
    .trk_regs_err          (trk_regs_err),
    .cbuf_regs_cell_corrected(cbuf_regs_cell_corrected),
    .trk_regs_allocated    (trk_regs_allocated),
    .trk_regs_quarantined  (trk_regs_quarantined),
    .trk_regs_unanswered   (trk_regs_unanswered),
    .local_regs_read_drop  (local_regs_read_drop),
    .egr_regs_read_drop    (egr_regs_read_drop),
    .egr_regs_msix_drop    (egr_regs_msix_drop),
    .msix_regs_write_drop  (msix_regs_write_drop),
    .local_regs_bar0_drop  (local_regs_bar0_drop),
    .cbuf_regs_bar0_drop   (cbuf_regs_bar0_drop),
    .regs_cbuf_ecc_inject  (regs_cbuf_ecc_inject),
    .cbuf_regs_ecc_inject_done(cbuf_regs_ecc_inject_done)
  );

  kntb_stats u_stats (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .egr_stats_valid    (egr_stats_valid),
    .egr_stats_source   (egr_stats_source),
    .egr_stats_bytes    (egr_stats_bytes),
    .egr_stats_stall    (egr_stats_stall),
    .regs_stats_rd_valid(regs_stats_rd_valid),
    .regs_stats_rd_req  (regs_stats_rd_req),
    .stats_regs_rd_valid(stats_regs_rd_valid),
    .stats_regs_rd_data (stats_regs_rd_data)
  );

  kntb_contain u_contain (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .ctl_ntb_link_up     (ctl_ntb_link_up),
    .ctl_ntb_hot_reset   (ctl_ntb_hot_reset),
    .ctl_ntb_flr         (ctl_ntb_flr),
    .ntb_ctl_flr_done    (ntb_ctl_flr_done),
    .egr_ctn_stall       (egr_ctn_stall),
    .regs_ctn_release    (regs_ctn_release),
    .cbuf_ctn_purge_done (cbuf_ctn_purge_done),
    .egr_ctn_purge_done  (egr_ctn_purge_done),
    .egr_ctn_marks_held  (egr_ctn_marks_held),
    .trk_ctn_purge_done  (trk_ctn_purge_done),
    .local_ctn_purge_done(local_ctn_purge_done),
    .ing_ctn_enq_busy    (ing_ctn_enq_busy),
    .cbuf_ctn_enq_busy   (cbuf_ctn_enq_busy),
    .ctn_fenced          (ctn_fenced),
    .ctn_unavail         (ctn_unavail),
    .ctn_blocked         (ctn_blocked),
    .ctn_purge           (ctn_purge),
    .ctn_purge_fence     (ctn_purge_fence),
    .ctn_stale_drop      (ctn_stale_drop),
    .ctn_regs_status     (ctn_regs_status),
    .ctn_regs_event      (ctn_regs_event)
  );

  logic unused_outputs;
  assign unused_outputs = ^{                            egr_desc_class,
                            egr_ret_valid,
                            egr_ret_tag,
                            egr_ret_data,
                            egr_ret_uncorrectable};

endmodule
