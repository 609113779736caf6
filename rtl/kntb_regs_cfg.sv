module kntb_regs_cfg
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // execute stage, one mapped and unlocked write
  input logic engine_write,
  input kntb_reg_sel_t engine_sel,
  input logic [BE_W-1:0] engine_be,
  input logic [REG_DATA_W-1:0] engine_wdata,
  input logic [REQUESTER_W-1:0] engine_requester,

  // programmed state
  output kntb_cfg_t cfg_q,
  output kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] fw_q,
  output kntb_lock_t [NUM_PORTS-1:0] lock_q,
  output logic [IRQ_W-1:0] irq_enable_q,
  output kntb_table_wr_t [NUM_PORTS-1:0] regs_ing_seg_wr,

  // error controls
  output logic [NUM_PORTS-1:0] cfg_err_log_clear,
  output logic cfg_err_count_clear_valid,
  output kntb_port_t cfg_err_count_clear_port,
  output kntb_err_code_e cfg_err_count_clear_code,
  output logic [IRQ_W-1:0] cfg_err_irq_clear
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

  kntb_cfg_t cfg_d;
  logic cfg_en;
  logic fw_en;
  kntb_lock_t [NUM_PORTS-1:0] lock_d;
  logic lock_en;
  logic [NUM_REQUESTERS-1:0][63:0] stage_q;
  logic [NUM_REQUESTERS-1:0][63:0] stage_d;
  logic [(1 << REQUESTER_W)-1:0][63:0] stage_padded;
  logic stage_en;
  logic [IRQ_W-1:0] irq_enable_d;
  logic irq_enable_en;
  kntb_table_wr_t [NUM_PORTS-1:0] seg_wr_q;
  kntb_table_wr_t [NUM_PORTS-1:0] seg_wr_d;

  logic [NUM_PORTS-1:0] err_log_clear_d;
  logic err_count_clear_valid_d;
  kntb_port_t err_count_clear_port_d;
  kntb_err_code_e err_count_clear_code_d;
  logic [IRQ_W-1:0] err_irq_clear_d;

  kntb_port_t port;
  logic [INDEX_W-1:0] index;
  logic [REG_DATA_W-1:0] merged;

  assign port = engine_sel.port;
  assign index = engine_sel.index;

  // padded to a power of two, so an index never reads past the end
  assign stage_padded = {{((1 << REQUESTER_W) - NUM_REQUESTERS) * 64{1'b0}}, stage_q};

  // 64-bit values are staged per requester and committed by the write of their high word
  always_comb begin
    logic [63:0] staged;
    logic [63:0] committed;
    cfg_d = cfg_q;
    lock_d = lock_q;
    stage_d = stage_q;
    irq_enable_d = irq_enable_q;
    seg_wr_d = '0;
    err_log_clear_d = '0;
    err_count_clear_valid_d = 1'b0;
    err_count_clear_port_d = port;
    err_count_clear_code_d = kntb_err_code_e'(index[3:0]);
    err_irq_clear_d = '0;
    staged = stage_padded[engine_requester];
    committed = {merge(staged[63:32], engine_wdata, engine_be), staged[31:0]};
    merged = '0;
    if (engine_write) begin
      case (engine_sel.kind)
        REG_SEG_LO, REG_BAR2_LO, REG_APERTURE_BASE_LO, REG_APERTURE_LIMIT_LO: begin
          stage_d[engine_requester][31:0] = merge(staged[31:0], engine_wdata, engine_be);
        end
        REG_SEG_HI: begin
          stage_d[engine_requester] = committed;
          seg_wr_d[port].valid = 1'b1;
          seg_wr_d[port].index = index;
          seg_wr_d[port].entry = kntb_segment_t'{
            valid: committed[0],
            peer: committed[5:4],
            base: committed[63:12],
            reserved: '0
          };
        end
        REG_BAR2_HI: begin
          stage_d[engine_requester] = committed;
          cfg_d.port[port].bar2_window_base[index[1:0]] = committed[63:20];
        end
        REG_APERTURE_BASE_HI: begin
          stage_d[engine_requester] = committed;
          cfg_d.port[port].aperture_base = committed[63:12];
        end
        REG_APERTURE_LIMIT_HI: begin
          stage_d[engine_requester] = committed;
          cfg_d.port[port].aperture_limit = committed[63:12];
        end
        REG_BAR2_SLOT: begin
          merged = merge({26'd0, cfg_q.port[port].bar2_slot_log2}, engine_wdata, engine_be);
          cfg_d.port[port].bar2_slot_log2 = clamp_slot(merged[5:0]);
        end
        REG_BAR2_ENABLE: begin
          merged = merge({28'd0, cfg_q.port[port].bar2_window_enable}, engine_wdata, engine_be);
          cfg_d.port[port].bar2_window_enable = merged[NUM_PORTS-1:0];
        end
        REG_BAR4_SEG: begin
          merged = merge({27'd0, cfg_q.port[port].bar4_segment_log2}, engine_wdata, engine_be);
          cfg_d.port[port].bar4_segment_log2 = clamp_segment(merged[4:0]);
        end
        REG_FW_ENABLE: begin
          merged = merge({31'd0, cfg_q.port[port].firewall_enable}, engine_wdata, engine_be);
          cfg_d.port[port].firewall_enable = merged[0];
        end
        REG_WEIGHT: begin
          merged = merge({28'd0, cfg_q.port[port].weight[index[1:0]]}, engine_wdata, engine_be);
          cfg_d.port[port].weight[index[1:0]] =
              (merged[WEIGHT_W-1:0] == '0) ? WEIGHT_W'(1) : merged[WEIGHT_W-1:0];
        end
        REG_RATE: begin
          merged =
            merge({24'd0, cfg_q.port[port].bucket_rate[index[1:0]]}, engine_wdata, engine_be);
          cfg_d.port[port].bucket_rate[index[1:0]] = merged[TB_RATE_W-1:0];
        end
        REG_DEPTH: begin
          merged =
            merge({16'd0, cfg_q.port[port].bucket_depth[index[1:0]]}, engine_wdata, engine_be);
          cfg_d.port[port].bucket_depth[index[1:0]] = merged[TB_DEPTH_W-1:0];
        end
        REG_PARTITION: begin
          merged = merge({28'd0, cfg_q.partition[index[1:0]]}, engine_wdata, engine_be);
          cfg_d.partition[index[1:0]] = merged[NUM_PORTS-1:0];
        end
        REG_IRQ_STATUS: begin
          err_irq_clear_d = engine_wdata & byte_mask(engine_be);
        end
        REG_IRQ_ENABLE: begin
          irq_enable_d = merge(irq_enable_q, engine_wdata, engine_be);
        end
        REG_DEST_CAP: begin
          merged = merge({22'd0, cfg_q.port[port].dest_cap[index[1:0]]}, engine_wdata, engine_be);
          cfg_d.port[port].dest_cap[index[1:0]] = merged[CELL_CNT_W-1:0];
        end
        REG_CELL_RESERVE: begin
          merged = merge(
            {
              22'd0, cell_reserve_of(cfg_q.port[port].cell_reserve, index[1:0])
            },
            engine_wdata,
            engine_be
          );
          cfg_d.port[port].cell_reserve[index[1:0]] = merged[CELL_CNT_W-1:0];
        end
        REG_SPLIT_POOL: begin
          merged = merge({22'd0, cfg_q.port[port].split_pool}, engine_wdata, engine_be);
          cfg_d.port[port].split_pool = clamp_split_pool(merged[CELL_CNT_W-1:0]);
        end
        REG_DESC_RESERVE: begin
          merged = merge(
            {
              23'd0, desc_reserve_of(cfg_q.port[port].desc_reserve, index[1:0])
            },
            engine_wdata,
            engine_be
          );
          cfg_d.port[port].desc_reserve[index[1:0]] = merged[DESC_CNT_W-1:0];
        end
        REG_STALL_WEIGHT: begin
          merged = merge({24'd0, cfg_q.port[port].stall_weight}, engine_wdata, engine_be);
          cfg_d.port[port].stall_weight = merged[STALL_WEIGHT_W-1:0];
        end
        REG_STALL_THRESHOLD: begin
          merged = merge({16'd0, cfg_q.port[port].stall_threshold}, engine_wdata, engine_be);
          cfg_d.port[port].stall_threshold = merged[STALL_SCORE_W-1:0];
        end
        REG_TIMEOUT: begin
          merged = merge({6'd0, cfg_q.port[port].timeout_cycles}, engine_wdata, engine_be);
          cfg_d.port[port].timeout_cycles = merged[TIMEOUT_W-1:0];
        end
        REG_LOCK: begin
          merged = merge({30'd0, lock_q[port].sched, lock_q[port].lookup}, engine_wdata, engine_be);
          lock_d[port].lookup = merged[0];
          lock_d[port].sched = merged[1];
        end
        REG_ERR_STATUS: begin
          err_log_clear_d[port] = engine_be[0] && engine_wdata[0];
        end
        REG_ERR_COUNT: begin
          err_count_clear_valid_d = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign cfg_en = engine_write && engine_sel.kind inside {
      REG_BAR2_HI, REG_BAR2_SLOT, REG_BAR2_ENABLE, REG_BAR4_SEG, REG_FW_ENABLE, REG_WEIGHT,
      REG_RATE, REG_DEPTH, REG_PARTITION, REG_APERTURE_BASE_HI, REG_APERTURE_LIMIT_HI,
      REG_DEST_CAP, REG_CELL_RESERVE, REG_SPLIT_POOL, REG_DESC_RESERVE, REG_STALL_WEIGHT,
      REG_STALL_THRESHOLD, REG_TIMEOUT};
  assign fw_en = engine_write && engine_sel.kind == REG_FW_ENTRY;
  assign lock_en = engine_write && engine_sel.kind == REG_LOCK;
  assign stage_en = engine_write && engine_sel.kind inside {
      REG_SEG_LO, REG_SEG_HI, REG_BAR2_LO, REG_BAR2_HI, REG_APERTURE_BASE_LO, REG_APERTURE_BASE_HI,
      REG_APERTURE_LIMIT_LO, REG_APERTURE_LIMIT_HI};
  assign irq_enable_en = engine_write && engine_sel.kind == REG_IRQ_ENABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.partition <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        cfg_q.port[p].bar2_slot_log2 <= 6'(BAR2_SLOT_LOG2_MIN);
        cfg_q.port[p].bar2_window_enable <= '0;
        cfg_q.port[p].bar2_window_base <= '0;
        cfg_q.port[p].bar4_segment_log2 <= 5'(BAR4_SEG_LOG2_MIN);
        cfg_q.port[p].aperture_base <= '0;
        cfg_q.port[p].aperture_limit <= '1;
        cfg_q.port[p].firewall_enable <= 1'b0;
        cfg_q.port[p].weight <= {NUM_PORTS{WEIGHT_RESET}};
        cfg_q.port[p].bucket_rate <= '0;
        cfg_q.port[p].bucket_depth <= {NUM_PORTS{BUCKET_DEPTH_RESET}};
        cfg_q.port[p].dest_cap <= {NUM_PORTS{DEST_CAP_RESET}};
        cfg_q.port[p].cell_reserve <= {NUM_CLASSES{CELL_RESERVE_RESET}};
        cfg_q.port[p].desc_reserve <= {NUM_CLASSES{DESC_RESERVE_RESET}};
        cfg_q.port[p].split_pool <= '0;
        cfg_q.port[p].stall_weight <= STALL_WEIGHT_RESET;
        cfg_q.port[p].stall_threshold <= STALL_THRESHOLD_RESET;
        cfg_q.port[p].timeout_cycles <= TIMEOUT_RESET;
      end
    end else if (cfg_en) begin
      cfg_q <= cfg_d;
    end
  end

  // firewall entries are written by byte lane, so a write never reads the entry it changes
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fw_port
    for (genvar entry = 0; entry < FW_ENTRIES; entry++) begin : g_fw_entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fw_q[p][entry] <= '0;
        end else if (fw_en && port == kntb_port_t'(p) && index[FW_W-1:0] == FW_W'(entry)) begin
          if (engine_be[0]) fw_q[p][entry].id[7:0] <= engine_wdata[7:0];
          if (engine_be[1]) fw_q[p][entry].id[15:8] <= engine_wdata[15:8];
          if (engine_be[2]) fw_q[p][entry].bus_last <= engine_wdata[23:16];
          if (engine_be[3]) fw_q[p][entry].mode <= kntb_fw_mode_e'(engine_wdata[25:24]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= '0;
      stage_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (lock_en) lock_q <= lock_d;
      if (stage_en) stage_q <= stage_d;
      if (irq_enable_en) irq_enable_q <= irq_enable_d;
    end
  end

  // segment writes leave together with the flop updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_wr_q <= '0;
    end else begin
      seg_wr_q <= seg_wr_d;
    end
  end

  assign regs_ing_seg_wr = seg_wr_q;

  // clears reach the error unit one cycle later, which keeps the decode out of the counter adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_err_log_clear <= '0;
      cfg_err_count_clear_valid <= 1'b0;
      cfg_err_count_clear_port <= '0;
      cfg_err_count_clear_code <= ERR_NONE;
      cfg_err_irq_clear <= '0;
    end else begin
      cfg_err_log_clear <= err_log_clear_d;
      cfg_err_count_clear_valid <= err_count_clear_valid_d;
      cfg_err_count_clear_port <= err_count_clear_port_d;
      cfg_err_count_clear_code <= err_count_clear_code_d;
      cfg_err_irq_clear <= err_irq_clear_d;
    end
  end

  logic unused_merged;
  assign unused_merged = ^merged[31:26];

endmodule
