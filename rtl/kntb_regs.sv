module kntb_regs
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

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
  output logic ntb_mgmt_irq,

  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_regs_port_cfg,

  // programmed state
  output kntb_cfg_t regs_cfg,
  output kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] regs_ing_fw_table,
  output kntb_table_wr_t [NUM_PORTS-1:0] regs_ing_seg_wr,
  output logic [NUM_PORTS-1:0] regs_ing_seg_rd_req,
  output logic [NUM_PORTS-1:0][SEG_W-1:0] regs_ing_seg_rd_index,
  input logic [NUM_PORTS-1:0] ing_regs_seg_rd_valid,
  input logic [NUM_PORTS-1:0][63:0] ing_regs_seg_rd_data,
  output logic [NUM_PORTS-1:0] regs_ing_lookup_commit,

  // bar0 queues
  input logic [NUM_PORTS-1:0] local_regs_req_valid,
  input kntb_bar0_req_t [NUM_PORTS-1:0] local_regs_req,
  output logic [NUM_PORTS-1:0] regs_local_req_credit,
  output logic [NUM_PORTS-1:0] regs_local_rsp_valid,
  output kntb_bar0_rsp_t [NUM_PORTS-1:0] regs_local_rsp,

  // interrupt writes
  output logic [NUM_PORTS-1:0] regs_msix_req_valid,
  output kntb_msix_req_t [NUM_PORTS-1:0] regs_msix_req,
  input logic [NUM_PORTS-1:0] msix_regs_credit,

  // containment and statistics
  input kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
  input logic [NUM_PORTS-1:0] ctn_regs_event,
  input kntb_ing_drops_t [NUM_PORTS-1:0] ing_regs_drops,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_regs_stale_drop,
  output logic [NUM_PORTS-1:0] regs_ctn_release,
  output logic regs_stats_rd_valid,
  output kntb_stats_rd_req_t regs_stats_rd_req,
  input logic stats_regs_rd_valid,
  input logic [REG_DATA_W-1:0] stats_regs_rd_data,

  // error events
  input kntb_err_event_t [NUM_PORTS-1:0] ing_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] cbuf_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] egr_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] trk_regs_err,

  // corrected cells per buffer and reading client
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_regs_cell_corrected,

  // port status and test block
  input logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_allocated,
  input logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_quarantined,
  input logic [NUM_PORTS-1:0] trk_regs_unanswered,
  input logic [NUM_PORTS-1:0] local_regs_read_drop,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_read_drop,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_msix_drop,
  input logic [NUM_PORTS-1:0] msix_regs_write_drop,
  input logic [NUM_PORTS-1:0] local_regs_bar0_drop,
  input logic [NUM_PORTS-1:0] cbuf_regs_bar0_drop,
  output kntb_ecc_inject_t [NUM_PORTS-1:0] regs_cbuf_ecc_inject,
  input logic [NUM_PORTS-1:0] cbuf_regs_ecc_inject_done
);

  localparam int unsigned NUM_REPORTS = NUM_ERR_SOURCES + NUM_CELL_SOURCES;

  logic axil_engine_req_valid;
  logic axil_engine_req_write;
  logic [AXIL_ADDR_W-1:0] axil_engine_req_addr;
  logic [AXIL_DATA_W-1:0] axil_engine_req_wdata;
  logic [AXIL_DATA_W/8-1:0] axil_engine_req_wstrb;
  logic engine_axil_req_grant;
  logic engine_axil_done_valid;
  logic engine_axil_done_write;
  logic engine_axil_done_error;
  logic [AXIL_DATA_W-1:0] engine_axil_done_data;

  logic engine_write;
  kntb_reg_sel_t engine_sel;
  logic [BE_W-1:0] engine_be;
  logic [REG_DATA_W-1:0] engine_wdata;
  logic [REQUESTER_W-1:0] engine_requester;
  logic engine_remote_read;
  logic lookup_engine_done;
  logic [63:0] lookup_read_data;
  kntb_ctn_status_t [NUM_PORTS-1:0] contain_status;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_fence_drops;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_block_drops;
  logic [NUM_PORTS-1:0] contain_event;
  kntb_err_event_t [NUM_PORTS-1:0] engine_err;
  kntb_reg_sel_t engine_read_sel;
  logic [REG_DATA_W-1:0] read_engine_data;

  kntb_cfg_t cfg_q;
  kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] fw_q;
  kntb_lock_t [NUM_PORTS-1:0] lock_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [NUM_PORTS-1:0] err_log_clear;
  logic err_count_clear_valid;
  kntb_port_t err_count_clear_port;
  kntb_err_code_e err_count_clear_code;
  logic [IRQ_W-1:0] err_irq_clear;
  kntb_err_event_t [NUM_PORTS-1:0] err_log;
  logic [NUM_PORTS-1:0][NUM_ERR_CODES-1:0][ERR_COUNT_W-1:0] err_count;
  logic [IRQ_W-1:0] err_irq_status;
  kntb_err_event_t [NUM_PORTS-1:0][NUM_REPORTS-1:0] err_report;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cell_corrected_q;
  logic [NUM_PORTS-1:0] engine_bar0_drop;
  logic [NUM_PORTS-1:0] contain_fenced;
  logic [NUM_PORTS-1:0] ingress_bar0_drop;
  logic [NUM_PORTS-1:0][STATUS_WORDS-1:0][REG_DATA_W-1:0] status_word;

  logic [NUM_PORTS-1:0] seg_rd_valid_q;
  logic [NUM_PORTS-1:0][63:0] seg_rd_data_q;
  kntb_err_event_t [NUM_PORTS-1:0][NUM_ERR_SOURCES-2:0] slice_err_q;

  logic [REG_DATA_W-1:0] doorbell_rdata;
  logic [REG_DATA_W-1:0] msix_rdata;
  logic [REG_DATA_W-1:0] base_rdata;
  kntb_reg_kind_e read_kind_q;
  logic [REG_DATA_W-1:0] doorbell_rdata_q;
  logic [REG_DATA_W-1:0] msix_rdata_q;
  logic [REG_DATA_W-1:0] base_rdata_q;
  kntb_raise_t doorbell_raise;

  logic unused_inputs;

  assign unused_inputs = ^{mgmt_ntb_awprot, mgmt_ntb_arprot};

  // signals from the slices enter a flop here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rd_valid_q <= '0;
      slice_err_q <= '0;
      cell_corrected_q <= '0;
    end else begin
      seg_rd_valid_q <= ing_regs_seg_rd_valid;
      cell_corrected_q <= cbuf_regs_cell_corrected;
      for (int port = 0; port < NUM_PORTS; port++) begin
        slice_err_q[port][0] <= ing_regs_err[port];
        slice_err_q[port][1] <= cbuf_regs_err[port];
        slice_err_q[port][2] <= egr_regs_err[port];
        slice_err_q[port][3] <= trk_regs_err[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    seg_rd_data_q <= ing_regs_seg_rd_data;
  end

  // management port
  kntb_regs_axil u_axil (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mgmt_ntb_awvalid      (mgmt_ntb_awvalid),
    .ntb_mgmt_awready      (ntb_mgmt_awready),
    .mgmt_ntb_awaddr       (mgmt_ntb_awaddr),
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
    .ntb_mgmt_rvalid       (ntb_mgmt_rvalid),
    .mgmt_ntb_rready       (mgmt_ntb_rready),
    .ntb_mgmt_rdata        (ntb_mgmt_rdata),
    .ntb_mgmt_rresp        (ntb_mgmt_rresp),
    .axil_engine_req_valid (axil_engine_req_valid),
    .axil_engine_req_write (axil_engine_req_write),
    .axil_engine_req_addr  (axil_engine_req_addr),
    .axil_engine_req_wdata (axil_engine_req_wdata),
    .axil_engine_req_wstrb (axil_engine_req_wstrb),
    .engine_axil_req_grant (engine_axil_req_grant),
    .engine_axil_done_valid(engine_axil_done_valid),
    .engine_axil_done_write(engine_axil_done_write),
    .engine_axil_done_error(engine_axil_done_error),
    .engine_axil_done_data (engine_axil_done_data)
  );

  // access engine
  kntb_regs_engine u_engine (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .axil_engine_req_valid (axil_engine_req_valid),
    .axil_engine_req_write (axil_engine_req_write),
    .axil_engine_req_addr  (axil_engine_req_addr),
    .axil_engine_req_wdata (axil_engine_req_wdata),
    .axil_engine_req_wstrb (axil_engine_req_wstrb),
    .engine_axil_req_grant (engine_axil_req_grant),
    .engine_axil_done_valid(engine_axil_done_valid),
    .engine_axil_done_write(engine_axil_done_write),
    .engine_axil_done_error(engine_axil_done_error),
    .engine_axil_done_data (engine_axil_done_data),
    .local_regs_req_valid  (local_regs_req_valid),
    .local_regs_req        (local_regs_req),
    .regs_local_req_credit (regs_local_req_credit),
    .regs_local_rsp_valid  (regs_local_rsp_valid),
    .regs_local_rsp        (regs_local_rsp),
    .engine_write          (engine_write),
    .engine_sel            (engine_sel),
    .engine_be             (engine_be),
    .engine_wdata          (engine_wdata),
    .engine_requester      (engine_requester),
    .cfg_engine_lock       (lock_q),
    .contain_engine_fenced (contain_fenced),
    .engine_bar0_drop      (engine_bar0_drop),
    .engine_remote_read    (engine_remote_read),
    .lookup_engine_done    (lookup_engine_done),
    .regs_ing_lookup_commit(regs_ing_lookup_commit),
    .engine_err            (engine_err),
    .engine_read_sel       (engine_read_sel),
    .read_engine_data      (read_engine_data)
  );

  // configuration registers
  kntb_regs_cfg u_cfg (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .engine_write             (engine_write),
    .engine_sel               (engine_sel),
    .engine_be                (engine_be),
    .engine_wdata             (engine_wdata),
    .engine_requester         (engine_requester),
    .cfg_q                    (cfg_q),
    .fw_q                     (fw_q),
    .lock_q                   (lock_q),
    .irq_enable_q             (irq_enable_q),
    .regs_ing_seg_wr          (regs_ing_seg_wr),
    .cfg_err_log_clear        (err_log_clear),
    .cfg_err_count_clear_valid(err_count_clear_valid),
    .cfg_err_count_clear_port (err_count_clear_port),
    .cfg_err_count_clear_code (err_count_clear_code),
    .cfg_err_irq_clear        (err_irq_clear)
  );

  // segment read back
  kntb_regs_lookup u_lookup (
    .clk                  (clk),
    .rst_n                (rst_n),
    .engine_remote_read   (engine_remote_read),
    .engine_sel           (engine_sel),
    .lookup_engine_done   (lookup_engine_done),
    .lookup_read_data     (lookup_read_data),
    .regs_ing_seg_rd_req  (regs_ing_seg_rd_req),
    .regs_ing_seg_rd_index(regs_ing_seg_rd_index),
    .ing_regs_seg_rd_valid(seg_rd_valid_q),
    .ing_regs_seg_rd_data (seg_rd_data_q),
    .engine_requester     (engine_requester),
    .regs_stats_rd_valid  (regs_stats_rd_valid),
    .regs_stats_rd_req    (regs_stats_rd_req),
    .stats_regs_rd_valid  (stats_regs_rd_valid),
    .stats_regs_rd_data   (stats_regs_rd_data)
  );

  // containment registers
  kntb_regs_contain u_contain (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .engine_write            (engine_write),
    .engine_sel              (engine_sel),
    .engine_be               (engine_be),
    .engine_wdata            (engine_wdata),
    .ctn_regs_status         (ctn_regs_status),
    .ctn_regs_event          (ctn_regs_event),
    .ing_regs_drops          (ing_regs_drops),
    .egr_regs_stale_drop     (egr_regs_stale_drop),
    .regs_ctn_release        (regs_ctn_release),
    .contain_read_status     (contain_status),
    .contain_read_fence_drops(contain_fence_drops),
    .contain_read_block_drops(contain_block_drops),
    .contain_err_event       (contain_event)
  );

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      contain_fenced[port] = contain_status[port].fenced;
      ingress_bar0_drop[port] = ing_regs_drops[port].bar0;
    end
  end

  // port status and test block
  kntb_regs_status u_status (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .engine_write             (engine_write),
    .engine_sel               (engine_sel),
    .engine_be                (engine_be),
    .engine_wdata             (engine_wdata),
    .trk_regs_allocated       (trk_regs_allocated),
    .trk_regs_quarantined     (trk_regs_quarantined),
    .trk_regs_unanswered      (trk_regs_unanswered),
    .local_regs_read_drop     (local_regs_read_drop),
    .egr_regs_read_drop       (egr_regs_read_drop),
    .egr_regs_msix_drop       (egr_regs_msix_drop),
    .msix_regs_write_drop     (msix_regs_write_drop),
    .local_regs_bar0_drop     (local_regs_bar0_drop),
    .cbuf_regs_bar0_drop      (cbuf_regs_bar0_drop),
    .ing_regs_bar0_drop       (ingress_bar0_drop),
    .engine_bar0_drop         (engine_bar0_drop),
    .regs_cbuf_ecc_inject     (regs_cbuf_ecc_inject),
    .cbuf_regs_ecc_inject_done(cbuf_regs_ecc_inject_done),
    .status_read_word         (status_word)
  );

  // doorbells, scratchpads, messages and interrupt tables
  kntb_regs_doorbell u_doorbell (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .engine_doorbell_write   (engine_write && engine_sel.kind == REG_DOORBELL),
    .engine_doorbell_sel     (engine_sel),
    .engine_doorbell_be      (engine_be),
    .engine_doorbell_wdata   (engine_wdata),
    .engine_doorbell_read_sel(engine_read_sel),
    .doorbell_engine_rdata   (doorbell_rdata),
    .doorbell_msix_raise     (doorbell_raise)
  );

  kntb_regs_msix u_msix (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_regs_port_cfg   (ctl_regs_port_cfg),
    .engine_msix_write   (engine_write && engine_sel.kind == REG_MSIX),
    .engine_msix_sel     (engine_sel),
    .engine_msix_be      (engine_be),
    .engine_msix_wdata   (engine_wdata),
    .engine_msix_read_sel(engine_read_sel),
    .msix_engine_rdata   (msix_rdata),
    .doorbell_msix_raise (doorbell_raise),
    .regs_msix_req_valid (regs_msix_req_valid),
    .regs_msix_req       (regs_msix_req),
    .msix_regs_credit    (msix_regs_credit)
  );

  // error sources
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int source = 0; source < NUM_ERR_SOURCES - 1; source++) begin
        err_report[port][source] = slice_err_q[port][source];
      end
      err_report[port][NUM_ERR_SOURCES-1] = engine_err[port];
      for (int peer = 0; peer < NUM_CELL_SOURCES; peer++) begin
        int buffer;
        buffer = (peer < port) ? peer : peer + 1;
        err_report[port][NUM_ERR_SOURCES+peer] = '0;
        err_report[port][NUM_ERR_SOURCES+peer].valid = cell_corrected_q[buffer][port];
        err_report[port][NUM_ERR_SOURCES+peer].code = ERR_ECC_CORR;
      end
    end
  end

  kntb_regs_err #(
    .NUM_SOURCES(NUM_REPORTS),
    .NUM_CODES  (NUM_ERR_CODES),
    .COUNT_W    (ERR_COUNT_W),
    .IRQ_W      (IRQ_W)
  ) u_err (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .err_report                  (err_report),
    .engine_err_log_clear        (err_log_clear),
    .engine_err_count_clear_valid(err_count_clear_valid),
    .engine_err_count_clear_port (err_count_clear_port),
    .engine_err_count_clear_code (err_count_clear_code),
    .engine_err_irq_clear        (err_irq_clear),
    .engine_err_irq_enable       (irq_enable_q),
    .contain_err_event           (contain_event),
    .err_engine_log              (err_log),
    .err_engine_count            (err_count),
    .err_engine_irq_status       (err_irq_status),
    .ntb_mgmt_irq                (ntb_mgmt_irq)
  );

  // read of the second stage
  kntb_regs_read u_read (
    .engine_read_sel         (engine_read_sel),
    .engine_read_cfg         (cfg_q),
    .engine_read_fw_table    (fw_q),
    .engine_read_lock        (lock_q),
    .engine_read_irq_enable  (irq_enable_q),
    .engine_read_segment     (lookup_read_data),
    .contain_read_status     (contain_status),
    .contain_read_fence_drops(contain_fence_drops),
    .contain_read_block_drops(contain_block_drops),
    .status_read_word        (status_word),
    .err_read_log            (err_log),
    .err_read_count          (err_count),
    .err_read_irq_status     (err_irq_status),
    .read_engine_data        (base_rdata)
  );

  // the groups are registered apart and joined in the third stage, to split the read multiplexer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind_q <= REG_UNMAPPED;
    end else begin
      read_kind_q <= engine_read_sel.kind;
    end
  end

  always_ff @(posedge clk) begin
    doorbell_rdata_q <= doorbell_rdata;
    msix_rdata_q <= msix_rdata;
    base_rdata_q <= base_rdata;
  end

  always_comb begin
    case (read_kind_q)
      REG_DOORBELL: read_engine_data = doorbell_rdata_q;
      REG_MSIX: read_engine_data = msix_rdata_q;
      default: read_engine_data = base_rdata_q;
    endcase
  end

  assign regs_cfg = cfg_q;
  assign regs_ing_fw_table = fw_q;

endmodule
