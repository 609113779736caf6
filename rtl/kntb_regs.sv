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
  output logic [NUM_PORTS-1:0] regs_local_req_ready,
  input kntb_bar0_req_t [NUM_PORTS-1:0] local_regs_req,
  output logic [NUM_PORTS-1:0] regs_local_rsp_valid,
  output kntb_bar0_rsp_t [NUM_PORTS-1:0] regs_local_rsp,

  // interrupt writes
  output logic [NUM_PORTS-1:0] regs_msix_req_valid,
  output kntb_msix_req_t [NUM_PORTS-1:0] regs_msix_req,
  input logic [NUM_PORTS-1:0] msix_regs_credit,

  // error events
  input kntb_err_event_t [NUM_PORTS-1:0] ing_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] cbuf_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] egr_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] trk_regs_err
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [TB_DEPTH_W-1:0] BUCKET_DEPTH_RESET = TB_DEPTH_W'(4096);
  localparam logic [CELL_CNT_W-1:0] DEST_CAP_RESET = CELL_CNT_W'(256);
  localparam logic [CELL_CNT_W-1:0] CELL_RESERVE_RESET = CELL_CNT_W'(32);
  localparam logic [DESC_CNT_W-1:0] DESC_RESERVE_RESET = DESC_CNT_W'(16);
  localparam logic [STALL_WEIGHT_W-1:0] STALL_WEIGHT_RESET = STALL_WEIGHT_W'(8);
  localparam logic [STALL_SCORE_W-1:0] STALL_THRESHOLD_RESET = STALL_SCORE_W'(4096);
  // 50 ms
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'(28_750_000);

  // one access as granted, each dw decoded separately
  typedef struct packed {
    logic valid;
    logic [REQUESTER_W-1:0] requester;
    logic write;
    logic global_space;
    logic bad_space;
    kntb_port_t port;
    logic two_dw;
    logic [1:0][OFFSET_W-1:2] offset;
    logic [1:0][BE_W-1:0] be;
    logic [1:0][REG_DATA_W-1:0] data;
  } kntb_access_t;

  // second stage, read mux and responses
  typedef struct packed {
    logic valid;
    logic [REQUESTER_W-1:0] requester;
    logic write;
    logic dw_index;
    logic last;
    logic mgmt_error;
    kntb_reg_sel_t sel;
  } kntb_stage2_t;

  logic running_q;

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

  logic [NUM_REQUESTERS-1:0] arb_request;
  logic [NUM_REQUESTERS-1:0] arb_grant;
  logic [REQUESTER_W-1:0] arb_last_q;
  logic arb_accept;
  kntb_access_t access_q;
  kntb_access_t access_d;
  logic dw_index_q;
  logic access_error_q;
  logic access_lookup_q;

  kntb_cfg_t cfg_q;
  kntb_cfg_t cfg_d;
  logic cfg_en;
  kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] fw_q;
  kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] fw_d;
  logic fw_en;
  kntb_lock_t [NUM_PORTS-1:0] lock_q;
  kntb_lock_t [NUM_PORTS-1:0] lock_d;
  logic lock_en;
  logic [NUM_REQUESTERS-1:0][63:0] stage_q;
  logic [(1 << REQUESTER_W)-1:0] arb_request_padded;
  logic [(1 << REQUESTER_W)-1:0][63:0] stage_padded;
  logic [3:0][CELL_CNT_W-1:0] cell_reserve_padded;
  logic [3:0][DESC_CNT_W-1:0] desc_reserve_padded;
  logic [NUM_REQUESTERS-1:0][63:0] stage_d;
  logic stage_en;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic irq_enable_en;

  kntb_table_wr_t [NUM_PORTS-1:0] seg_wr_q;
  kntb_table_wr_t [NUM_PORTS-1:0] seg_wr_d;
  logic [NUM_PORTS-1:0] seg_rd_req_q;
  logic [NUM_PORTS-1:0] seg_rd_req_d;
  logic [NUM_PORTS-1:0][SEG_W-1:0] seg_rd_index_q;
  logic seg_rd_pending_q;
  logic seg_rd_done_q;
  logic [63:0] seg_rd_data_q;
  logic [NUM_PORTS-1:0] lookup_commit_q;
  logic [NUM_PORTS-1:0] lookup_commit_d;

  logic [OFFSET_W-1:0] dw_addr;
  kntb_reg_sel_t dw_sel;
  logic dw_from_host;
  logic dw_locked;
  logic dw_unmapped;
  logic dw_write;
  logic dw_seg_read;
  logic dw_stall;
  logic dw_last;
  logic access_done;
  logic [REG_DATA_W-1:0] dw_wdata;
  logic [BE_W-1:0] dw_be;
  logic [REQUESTER_W-1:0] dw_requester;

  logic [NUM_PORTS-1:0] err_log_clear;
  logic err_count_clear_valid;
  kntb_port_t err_count_clear_port;
  kntb_err_code_e err_count_clear_code;
  logic [IRQ_W-1:0] err_irq_clear;
  kntb_err_event_t [NUM_PORTS-1:0] err_log;
  logic [NUM_PORTS-1:0][NUM_ERR_CODES-1:0][ERR_COUNT_W-1:0] err_count;
  logic [IRQ_W-1:0] err_irq_status;
  kntb_err_event_t [NUM_PORTS-1:0] bar0_err_q;
  kntb_err_event_t [NUM_PORTS-1:0] bar0_err_d;
  kntb_err_event_t [NUM_PORTS-1:0][NUM_ERR_SOURCES-1:0] err_report;

  kntb_stage2_t stage2_q;
  kntb_stage2_t stage2_d;
  logic [REG_DATA_W-1:0] stage2_rdata;
  logic [REG_DATA_W-1:0] rsp_low_q;
  logic [NUM_PORTS-1:0] rsp_valid_q;
  kntb_bar0_rsp_t [NUM_PORTS-1:0] rsp_q;

  logic [REG_DATA_W-1:0] doorbell_rdata;
  logic [REG_DATA_W-1:0] msix_rdata;
  kntb_raise_t doorbell_raise;

  logic unused_inputs;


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

  assign unused_inputs = ^{mgmt_ntb_awprot, mgmt_ntb_arprot, axil_engine_req_addr[1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (!running_q) begin
      running_q <= 1'b1;
    end
  end

  // round robin over the four hosts and management
  assign arb_request = {axil_engine_req_valid, local_regs_req_valid};

  // padded to a power of two, so an index never reads past the end
  assign arb_request_padded = {{(1 << REQUESTER_W) - NUM_REQUESTERS{1'b0}}, arb_request};
  assign stage_padded = {{((1 << REQUESTER_W) - NUM_REQUESTERS) * 64{1'b0}}, stage_q};
  assign cell_reserve_padded = {{(4 - NUM_CLASSES) * CELL_CNT_W{1'b0}},
                                cfg_q.port[dw_sel.port].cell_reserve};
  assign desc_reserve_padded = {{(4 - NUM_CLASSES) * DESC_CNT_W{1'b0}},
                                cfg_q.port[dw_sel.port].desc_reserve};
  assign arb_accept  = running_q && (!access_q.valid || access_done);

  always_comb begin
    arb_grant = '0;
    for (int step = NUM_REQUESTERS; step >= 1; step--) begin
      logic [REQUESTER_W:0] candidate;
      candidate = {1'b0, arb_last_q} + (REQUESTER_W + 1)'(step);
      if (candidate >= (REQUESTER_W + 1)'(NUM_REQUESTERS)) begin
        candidate = candidate - (REQUESTER_W + 1)'(NUM_REQUESTERS);
      end
      if (arb_request_padded[candidate[REQUESTER_W-1:0]]) begin
        arb_grant = '0;
        arb_grant[candidate[REQUESTER_W-1:0]] = 1'b1;
      end
    end
    if (!arb_accept) begin
      arb_grant = '0;
    end
  end

  assign regs_local_req_ready  = arb_grant[NUM_PORTS-1:0];
  assign engine_axil_req_grant = arb_grant[MGMT_REQUESTER];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= MGMT_REQUESTER;
    end else if (arb_grant != '0) begin
      for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
        if (arb_grant[requester]) begin
          arb_last_q <= REQUESTER_W'(requester);
        end
      end
    end
  end

  // granted access
  always_comb begin
    access_d = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (arb_grant[port]) begin
        access_d.valid = 1'b1;
        access_d.requester = REQUESTER_W'(port);
        access_d.write = local_regs_req[port].write;
        access_d.port = kntb_port_t'(port);
        access_d.two_dw = local_regs_req[port].two_dw;
        access_d.offset[0] = local_regs_req[port].offset;
        access_d.offset[1] = local_regs_req[port].offset + 1'b1;
        access_d.be[0] = local_regs_req[port].first_be;
        access_d.be[1] = local_regs_req[port].last_be;
        access_d.data = local_regs_req[port].data;
      end
    end
    if (arb_grant[MGMT_REQUESTER]) begin
      access_d.valid = 1'b1;
      access_d.requester = MGMT_REQUESTER;
      access_d.write = axil_engine_req_write;
      access_d.global_space = axil_engine_req_addr[19:16] == 4'd0;
      access_d.bad_space = axil_engine_req_addr[19:16] > 4'(NUM_PORTS);
      access_d.port = kntb_port_t'(axil_engine_req_addr[19:16] - 4'd1);
      access_d.offset[0] = axil_engine_req_addr[15:2];
      access_d.offset[1] = axil_engine_req_addr[15:2];
      access_d.be[0] = axil_engine_req_write ? axil_engine_req_wstrb : '1;
      access_d.data[0] = axil_engine_req_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else if (arb_accept) begin
      access_q <= access_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_index_q <= 1'b0;
    end else if (arb_accept || !dw_stall) begin
      dw_index_q <= !arb_accept && access_q.valid;
    end
  end

  // execute one dw
  assign dw_addr = {access_q.offset[dw_index_q], 2'b00};
  assign dw_be = access_q.be[dw_index_q];
  assign dw_wdata = access_q.data[dw_index_q];
  assign dw_requester = access_q.requester;
  assign dw_from_host = access_q.requester != MGMT_REQUESTER;
  assign dw_sel = access_q.global_space ? decode_global(
      dw_addr
  ) : decode_bar0(
      dw_addr, access_q.port
  );
  assign dw_unmapped = access_q.bad_space || dw_sel.kind == REG_UNMAPPED;
  assign dw_locked = dw_from_host && access_q.write
      && ((dw_addr[15:12] == BAR0_LOOKUP_PAGE && lock_q[access_q.port].lookup)
          || (dw_addr[15:12] == SCHED_PAGE && lock_q[access_q.port].sched));
  assign dw_write = access_q.valid && access_q.write && !dw_unmapped && !dw_locked;
  assign dw_seg_read = access_q.valid && !access_q.write && !access_q.bad_space
      && dw_sel.kind inside {REG_SEG_LO, REG_SEG_HI};
  assign dw_stall = dw_seg_read && !seg_rd_done_q;
  assign dw_last = dw_index_q == access_q.two_dw;
  assign access_done = access_q.valid && dw_last && !dw_stall;

  // register writes
  always_comb begin
    logic [REG_DATA_W-1:0] merged;
    logic [63:0] staged;
    cfg_d = cfg_q;
    fw_d = fw_q;
    lock_d = lock_q;
    stage_d = stage_q;
    irq_enable_d = irq_enable_q;
    seg_wr_d = '0;
    err_log_clear = '0;
    err_count_clear_valid = 1'b0;
    err_count_clear_port = dw_sel.port;
    err_count_clear_code = kntb_err_code_e'(dw_sel.index[3:0]);
    err_irq_clear = '0;
    staged = stage_padded[dw_requester];
    merged = '0;
    if (dw_write) begin
      case (dw_sel.kind)
        REG_SEG_LO, REG_BAR2_LO: begin
          stage_d[dw_requester][31:0] = merge(staged[31:0], dw_wdata, dw_be);
        end
        REG_SEG_HI: begin
          staged[63:32] = merge(staged[63:32], dw_wdata, dw_be);
          stage_d[dw_requester] = staged;
          seg_wr_d[dw_sel.port].valid = 1'b1;
          seg_wr_d[dw_sel.port].index = dw_sel.index;
          seg_wr_d[dw_sel.port].entry = kntb_segment_t'{
              valid: staged[0],
              peer: staged[5:4],
              base: staged[63:12],
              reserved: '0
          };
        end
        REG_BAR2_HI: begin
          staged[63:32] = merge(staged[63:32], dw_wdata, dw_be);
          stage_d[dw_requester] = staged;
          cfg_d.port[dw_sel.port].bar2_window_base[dw_sel.index[1:0]] = staged[63:20];
        end
        REG_BAR2_SLOT: begin
          merged = merge({26'd0, cfg_q.port[dw_sel.port].bar2_slot_log2}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].bar2_slot_log2 = clamp_slot(merged[5:0]);
        end
        REG_BAR2_ENABLE: begin
          merged = merge({28'd0, cfg_q.port[dw_sel.port].bar2_window_enable}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].bar2_window_enable = merged[NUM_PORTS-1:0];
        end
        REG_BAR4_SEG: begin
          merged = merge({27'd0, cfg_q.port[dw_sel.port].bar4_segment_log2}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].bar4_segment_log2 = clamp_segment(merged[4:0]);
        end
        REG_FW_ENABLE: begin
          merged = merge({31'd0, cfg_q.port[dw_sel.port].firewall_enable}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].firewall_enable = merged[0];
        end
        REG_FW_ENTRY: begin
          merged = merge(
            {
              6'd0,
              fw_q[dw_sel.port][dw_sel.index[FW_W-1:0]].mode,
              fw_q[dw_sel.port][dw_sel.index[FW_W-1:0]].bus_last,
              fw_q[dw_sel.port][dw_sel.index[FW_W-1:0]].id
            },
            dw_wdata,
            dw_be
          );
          fw_d[dw_sel.port][dw_sel.index[FW_W-1:0]] = kntb_fw_entry_t'{
              mode: kntb_fw_mode_e'(merged[25:24]),
              id: merged[15:0],
              bus_last: merged[23:16],
              reserved: '0
          };
        end
        REG_WEIGHT: begin
          merged =
              merge({28'd0, cfg_q.port[dw_sel.port].weight[dw_sel.index[1:0]]}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].weight[dw_sel.index[1:0]] =
              (merged[WEIGHT_W-1:0] == '0) ? WEIGHT_W'(1) : merged[WEIGHT_W-1:0];
        end
        REG_RATE: begin
          merged = merge({24'd0, cfg_q.port[dw_sel.port].bucket_rate[dw_sel.index[1:0]]}, dw_wdata,
                         dw_be);
          cfg_d.port[dw_sel.port].bucket_rate[dw_sel.index[1:0]] = merged[TB_RATE_W-1:0];
        end
        REG_DEPTH: begin
          merged = merge({16'd0, cfg_q.port[dw_sel.port].bucket_depth[dw_sel.index[1:0]]}, dw_wdata,
                         dw_be);
          cfg_d.port[dw_sel.port].bucket_depth[dw_sel.index[1:0]] = merged[TB_DEPTH_W-1:0];
        end
        REG_PARTITION: begin
          merged = merge({28'd0, cfg_q.partition[dw_sel.index[1:0]]}, dw_wdata, dw_be);
          cfg_d.partition[dw_sel.index[1:0]] = merged[NUM_PORTS-1:0];
        end
        REG_IRQ_STATUS: begin
          err_irq_clear = dw_wdata & byte_mask(dw_be);
        end
        REG_IRQ_ENABLE: begin
          irq_enable_d = merge(irq_enable_q, dw_wdata, dw_be);
        end
        REG_APERTURE_BASE_LO: begin
          merged = merge({cfg_q.port[dw_sel.port].aperture_base[31:12], 12'd0}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].aperture_base[31:12] = merged[31:12];
        end
        REG_APERTURE_BASE_HI: begin
          merged = merge(cfg_q.port[dw_sel.port].aperture_base[63:32], dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].aperture_base[63:32] = merged;
        end
        REG_APERTURE_LIMIT_LO: begin
          merged = merge({cfg_q.port[dw_sel.port].aperture_limit[31:12], 12'hFFF}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].aperture_limit[31:12] = merged[31:12];
        end
        REG_APERTURE_LIMIT_HI: begin
          merged = merge(cfg_q.port[dw_sel.port].aperture_limit[63:32], dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].aperture_limit[63:32] = merged;
        end
        REG_DEST_CAP: begin
          merged =
              merge({22'd0, cfg_q.port[dw_sel.port].dest_cap[dw_sel.index[1:0]]}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].dest_cap[dw_sel.index[1:0]] = merged[CELL_CNT_W-1:0];
        end
        REG_CELL_RESERVE: begin
          merged = merge({22'd0, cell_reserve_padded[dw_sel.index[1:0]]}, dw_wdata,
                         dw_be);
          cfg_d.port[dw_sel.port].cell_reserve[dw_sel.index[1:0]] = merged[CELL_CNT_W-1:0];
        end
        REG_SPLIT_POOL: begin
          merged = merge({22'd0, cfg_q.port[dw_sel.port].split_pool}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].split_pool = merged[CELL_CNT_W-1:0];
        end
        REG_DESC_RESERVE: begin
          merged = merge({23'd0, desc_reserve_padded[dw_sel.index[1:0]]}, dw_wdata,
                         dw_be);
          cfg_d.port[dw_sel.port].desc_reserve[dw_sel.index[1:0]] = merged[DESC_CNT_W-1:0];
        end
        REG_STALL_WEIGHT: begin
          merged = merge({24'd0, cfg_q.port[dw_sel.port].stall_weight}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].stall_weight = merged[STALL_WEIGHT_W-1:0];
        end
        REG_STALL_THRESHOLD: begin
          merged = merge({16'd0, cfg_q.port[dw_sel.port].stall_threshold}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].stall_threshold = merged[STALL_SCORE_W-1:0];
        end
        REG_TIMEOUT: begin
          merged = merge({6'd0, cfg_q.port[dw_sel.port].timeout_cycles}, dw_wdata, dw_be);
          cfg_d.port[dw_sel.port].timeout_cycles = merged[TIMEOUT_W-1:0];
        end
        REG_LOCK: begin
          merged = merge({30'd0, lock_q[dw_sel.port].sched, lock_q[dw_sel.port].lookup}, dw_wdata,
                         dw_be);
          lock_d[dw_sel.port].lookup = merged[0];
          lock_d[dw_sel.port].sched = merged[1];
        end
        REG_ERR_STATUS: begin
          err_log_clear[dw_sel.port] = dw_be[0] && dw_wdata[0];
        end
        REG_ERR_COUNT: begin
          err_count_clear_valid = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign cfg_en = dw_write && dw_sel.kind inside {
      REG_BAR2_HI, REG_BAR2_SLOT, REG_BAR2_ENABLE, REG_BAR4_SEG, REG_FW_ENABLE, REG_WEIGHT,
      REG_RATE, REG_DEPTH, REG_PARTITION, REG_APERTURE_BASE_LO, REG_APERTURE_BASE_HI,
      REG_APERTURE_LIMIT_LO, REG_APERTURE_LIMIT_HI, REG_DEST_CAP, REG_CELL_RESERVE,
      REG_SPLIT_POOL, REG_DESC_RESERVE, REG_STALL_WEIGHT, REG_STALL_THRESHOLD, REG_TIMEOUT};
  assign fw_en = dw_write && dw_sel.kind == REG_FW_ENTRY;
  assign lock_en = dw_write && dw_sel.kind == REG_LOCK;
  assign stage_en = dw_write && dw_sel.kind inside {REG_SEG_LO, REG_SEG_HI, REG_BAR2_LO, REG_BAR2_HI};
  assign irq_enable_en = dw_write && dw_sel.kind == REG_IRQ_ENABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.partition <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        cfg_q.port[port].bar2_slot_log2 <= 6'(BAR2_SLOT_LOG2_MIN);
        cfg_q.port[port].bar2_window_enable <= '0;
        cfg_q.port[port].bar2_window_base <= '0;
        cfg_q.port[port].bar4_segment_log2 <= 5'(BAR4_SEG_LOG2_MIN);
        cfg_q.port[port].aperture_base <= '0;
        cfg_q.port[port].aperture_limit <= '1;
        cfg_q.port[port].firewall_enable <= 1'b0;
        cfg_q.port[port].weight <= {NUM_PORTS{WEIGHT_RESET}};
        cfg_q.port[port].bucket_rate <= '0;
        cfg_q.port[port].bucket_depth <= {NUM_PORTS{BUCKET_DEPTH_RESET}};
        cfg_q.port[port].dest_cap <= {NUM_PORTS{DEST_CAP_RESET}};
        cfg_q.port[port].cell_reserve <= {NUM_CLASSES{CELL_RESERVE_RESET}};
        cfg_q.port[port].desc_reserve <= {NUM_CLASSES{DESC_RESERVE_RESET}};
        cfg_q.port[port].split_pool <= '0;
        cfg_q.port[port].stall_weight <= STALL_WEIGHT_RESET;
        cfg_q.port[port].stall_threshold <= STALL_THRESHOLD_RESET;
        cfg_q.port[port].timeout_cycles <= TIMEOUT_RESET;
      end
    end else if (cfg_en) begin
      cfg_q <= cfg_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_q <= '0;
    end else if (fw_en) begin
      fw_q <= fw_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= '0;
    end else if (lock_en) begin
      lock_q <= lock_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (stage_en) begin
      stage_q <= stage_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_en) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // doorbells, scratchpads, messages and interrupt tables
  kntb_regs_doorbell u_doorbell (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .engine_doorbell_write   (dw_write && dw_sel.kind == REG_DOORBELL),
    .engine_doorbell_sel     (dw_sel),
    .engine_doorbell_be      (dw_be),
    .engine_doorbell_wdata   (dw_wdata),
    .engine_doorbell_read_sel(stage2_q.sel),
    .doorbell_engine_rdata   (doorbell_rdata),
    .doorbell_msix_raise     (doorbell_raise)
  );

  kntb_regs_msix u_msix (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_regs_port_cfg   (ctl_regs_port_cfg),
    .engine_msix_write   (dw_write && dw_sel.kind == REG_MSIX),
    .engine_msix_sel     (dw_sel),
    .engine_msix_be      (dw_be),
    .engine_msix_wdata   (dw_wdata),
    .engine_msix_read_sel(stage2_q.sel),
    .msix_engine_rdata   (msix_rdata),
    .doorbell_msix_raise (doorbell_raise),
    .regs_msix_req_valid (regs_msix_req_valid),
    .regs_msix_req       (regs_msix_req),
    .msix_regs_credit    (msix_regs_credit)
  );

  // segment writes and lookup commit leave together with the flop update
  always_comb begin
    lookup_commit_d = '0;
    if (access_done && dw_from_host && access_q.write
        && (access_lookup_q || dw_addr[15:12] == BAR0_LOOKUP_PAGE)) begin
      lookup_commit_d[access_q.requester[PORT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_wr_q <= '0;
      lookup_commit_q <= '0;
    end else begin
      seg_wr_q <= seg_wr_d;
      lookup_commit_q <= lookup_commit_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_lookup_q <= 1'b0;
      access_error_q  <= 1'b0;
    end else if (access_q.valid && !dw_stall) begin
      access_lookup_q <= !access_done && dw_addr[15:12] == BAR0_LOOKUP_PAGE;
      access_error_q  <= !access_done && (dw_unmapped || dw_locked);
    end
  end

  // segment read back, held until the ingress answers
  always_comb begin
    seg_rd_req_d = '0;
    if (dw_seg_read && !seg_rd_pending_q && !seg_rd_done_q) begin
      seg_rd_req_d[dw_sel.port] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rd_req_q <= '0;
      seg_rd_index_q <= '0;
      seg_rd_pending_q <= 1'b0;
      seg_rd_done_q <= 1'b0;
    end else begin
      seg_rd_req_q <= seg_rd_req_d;
      if (seg_rd_req_d != '0) begin
        seg_rd_index_q[dw_sel.port] <= dw_sel.index;
        seg_rd_pending_q <= 1'b1;
      end else if (seg_rd_pending_q && ing_regs_seg_rd_valid[dw_sel.port]) begin
        seg_rd_pending_q <= 1'b0;
        seg_rd_done_q <= 1'b1;
      end else if (seg_rd_done_q) begin
        seg_rd_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_rd_pending_q && ing_regs_seg_rd_valid[dw_sel.port]) begin
      seg_rd_data_q <= ing_regs_seg_rd_data[dw_sel.port];
    end
  end

  // own bar0 access errors
  always_comb begin
    kntb_tlp_hdr_t hdr;
    hdr = '0;
    hdr.tlp_type = access_q.write ? TLP_MWR : TLP_MRD;
    hdr.addr = ADDR_W'({access_q.offset[0], 2'b00});
    hdr.length = access_q.two_dw ? LEN_W'(2) : LEN_W'(1);
    hdr.first_be = access_q.be[0];
    hdr.last_be = access_q.two_dw ? access_q.be[1] : '0;
    bar0_err_d = '0;
    if (access_done && dw_from_host && (access_error_q || dw_unmapped || dw_locked)) begin
      bar0_err_d[access_q.requester[PORT_W-1:0]] = '{
          valid: 1'b1,
          code: ERR_BAR0_ACCESS,
          hdr: hdr
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar0_err_q <= '0;
    end else begin
      bar0_err_q <= bar0_err_d;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_report[port][0] = ing_regs_err[port];
      err_report[port][1] = cbuf_regs_err[port];
      err_report[port][2] = egr_regs_err[port];
      err_report[port][3] = trk_regs_err[port];
      err_report[port][4] = bar0_err_q[port];
    end
  end

  kntb_regs_err #(
    .NUM_SOURCES(NUM_ERR_SOURCES),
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
    .err_engine_log              (err_log),
    .err_engine_count            (err_count),
    .err_engine_irq_status       (err_irq_status),
    .ntb_mgmt_irq                (ntb_mgmt_irq)
  );

  // second stage
  always_comb begin
    stage2_d = '0;
    if (access_q.valid && !dw_stall) begin
      stage2_d.valid = 1'b1;
      stage2_d.requester = access_q.requester;
      stage2_d.write = access_q.write;
      stage2_d.dw_index = dw_index_q;
      stage2_d.last = dw_last;
      stage2_d.mgmt_error = dw_unmapped;
      stage2_d.sel = dw_sel;
      if (access_q.bad_space) begin
        stage2_d.sel.kind = REG_UNMAPPED;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_q <= '0;
    end else begin
      stage2_q <= stage2_d;
    end
  end

  kntb_regs_read u_read (
    .engine_read_sel       (stage2_q.sel),
    .engine_read_cfg       (cfg_q),
    .engine_read_fw_table  (fw_q),
    .engine_read_lock      (lock_q),
    .engine_read_irq_enable(irq_enable_q),
    .engine_read_segment   (seg_rd_data_q),
    .doorbell_read_data    (doorbell_rdata),
    .msix_read_data        (msix_rdata),
    .err_read_log          (err_log),
    .err_read_count        (err_count),
    .err_read_irq_status   (err_irq_status),
    .read_engine_data      (stage2_rdata)
  );

  // responses
  always_ff @(posedge clk) begin
    if (stage2_q.valid && !stage2_q.last) begin
      rsp_low_q <= stage2_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (stage2_q.valid && stage2_q.last && !stage2_q.write
            && stage2_q.requester == REQUESTER_W'(port)) begin
          rsp_valid_q[port] <= 1'b1;
          rsp_q[port].error <= 1'b0;
          rsp_q[port].data <= stage2_q.dw_index ? {stage2_rdata, rsp_low_q} : {32'd0, stage2_rdata};
        end
      end
    end
  end

  assign engine_axil_done_valid = stage2_q.valid && stage2_q.requester == MGMT_REQUESTER;
  assign engine_axil_done_write = stage2_q.write;
  assign engine_axil_done_error = stage2_q.mgmt_error;
  assign engine_axil_done_data = stage2_rdata;

  assign regs_cfg = cfg_q;
  assign regs_ing_fw_table = fw_q;
  assign regs_ing_seg_wr = seg_wr_q;
  assign regs_ing_seg_rd_req = seg_rd_req_q;
  assign regs_ing_seg_rd_index = seg_rd_index_q;
  assign regs_ing_lookup_commit = lookup_commit_q;
  assign regs_local_rsp_valid = rsp_valid_q;
  assign regs_local_rsp = rsp_q;

endmodule
