module kntb_regs_read
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input kntb_reg_sel_t engine_read_sel,
  input kntb_cfg_t engine_read_cfg,
  input kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] engine_read_fw_table,
  input kntb_lock_t [NUM_PORTS-1:0] engine_read_lock,
  input logic [IRQ_W-1:0] engine_read_irq_enable,
  input logic [63:0] engine_read_segment,
  input kntb_ctn_status_t [NUM_PORTS-1:0] contain_read_status,
  input logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_read_fence_drops,
  input logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_read_block_drops,
  input logic [NUM_PORTS-1:0][STATUS_WORDS-1:0][REG_DATA_W-1:0] status_read_word,
  input kntb_err_event_t [NUM_PORTS-1:0] err_read_log,
  input logic [NUM_PORTS-1:0][NUM_ERR_CODES-1:0][ERR_COUNT_W-1:0] err_read_count,
  input logic [IRQ_W-1:0] err_read_irq_status,
  output logic [REG_DATA_W-1:0] read_engine_data
);

  kntb_segment_t seg_rd_entry;
  logic unused_bits;

  assign seg_rd_entry = engine_read_segment;
  assign unused_bits  = ^seg_rd_entry.reserved;

  // padded to a power of two, so an index never reads past the end
  logic [15:0][ERR_COUNT_W-1:0] err_count_padded;

  assign err_count_padded = {
    {(16 - NUM_ERR_CODES) * ERR_COUNT_W{1'b0}}, err_read_count[engine_read_sel.port]
  };

  always_comb begin
    kntb_port_regs_t port_regs;
    logic [INDEX_W-1:0] index;
    port_regs = engine_read_cfg.port[engine_read_sel.port];
    index = engine_read_sel.index;
    read_engine_data = '0;
    case (engine_read_sel.kind)
      REG_ID: read_engine_data = ID_VALUE;
      REG_VERSION: read_engine_data = VERSION_VALUE;
      REG_CAPS: read_engine_data = {16'(BAR4_SEGMENTS), 8'(FW_ENTRIES), 4'd0, 4'(NUM_PORTS)};
      REG_PORT_INFO: begin
        read_engine_data = {
          16'(BAR4_SEGMENTS), 8'(FW_ENTRIES), 4'(NUM_PORTS), 4'(engine_read_sel.port)
        };
      end
      REG_PORT_STATUS: begin
        read_engine_data = {
          16'd0,
          err_read_log[engine_read_sel.port].code,
          3'd0,
          err_read_log[engine_read_sel.port].valid,
          6'd0,
          engine_read_lock[engine_read_sel.port].sched,
          engine_read_lock[engine_read_sel.port].lookup
        };
      end
      REG_ERR_ID: begin
        read_engine_data = {
          6'd0,
          err_read_log[engine_read_sel.port].hdr.tag,
          err_read_log[engine_read_sel.port].hdr.requester_id
        };
      end
      REG_SEG_LO: begin
        read_engine_data = {
          seg_rd_entry.base[31:12], 6'd0, seg_rd_entry.peer, 3'd0, seg_rd_entry.valid
        };
      end
      REG_SEG_HI: read_engine_data = seg_rd_entry.base[63:32];
      REG_BAR2_LO: read_engine_data = {port_regs.bar2_window_base[index[1:0]][31:20], 20'd0};
      REG_BAR2_HI: read_engine_data = port_regs.bar2_window_base[index[1:0]][63:32];
      REG_BAR2_SLOT: read_engine_data = 32'(port_regs.bar2_slot_log2);
      REG_BAR2_ENABLE: read_engine_data = 32'(port_regs.bar2_window_enable);
      REG_BAR4_SEG: read_engine_data = 32'(port_regs.bar4_segment_log2);
      REG_FW_ENABLE: read_engine_data = 32'(port_regs.firewall_enable);
      REG_FW_ENTRY: begin
        read_engine_data = {
          6'd0,
          engine_read_fw_table[engine_read_sel.port][index[FW_W-1:0]].mode,
          engine_read_fw_table[engine_read_sel.port][index[FW_W-1:0]].bus_last,
          engine_read_fw_table[engine_read_sel.port][index[FW_W-1:0]].id
        };
      end
      REG_WEIGHT: read_engine_data = 32'(port_regs.weight[index[1:0]]);
      REG_RATE: read_engine_data = 32'(port_regs.bucket_rate[index[1:0]]);
      REG_DEPTH: read_engine_data = 32'(port_regs.bucket_depth[index[1:0]]);
      REG_PARTITION: read_engine_data = 32'(engine_read_cfg.partition[index[1:0]]);
      REG_IRQ_STATUS: read_engine_data = err_read_irq_status;
      REG_IRQ_ENABLE: read_engine_data = engine_read_irq_enable;
      REG_APERTURE_BASE_LO: read_engine_data = {port_regs.aperture_base[31:12], 12'd0};
      REG_APERTURE_BASE_HI: read_engine_data = port_regs.aperture_base[63:32];
      REG_APERTURE_LIMIT_LO: read_engine_data = {port_regs.aperture_limit[31:12], 12'hFFF};
      REG_APERTURE_LIMIT_HI: read_engine_data = port_regs.aperture_limit[63:32];
      REG_DEST_CAP: read_engine_data = 32'(port_regs.dest_cap[index[1:0]]);
      REG_CELL_RESERVE: read_engine_data = 32'(cell_reserve_of(port_regs.cell_reserve, index[1:0]));
      REG_SPLIT_POOL: read_engine_data = 32'(port_regs.split_pool);
      REG_DESC_RESERVE: read_engine_data = 32'(desc_reserve_of(port_regs.desc_reserve, index[1:0]));
      REG_STALL_WEIGHT: read_engine_data = 32'(port_regs.stall_weight);
      REG_STALL_THRESHOLD: read_engine_data = 32'(port_regs.stall_threshold);
      REG_TIMEOUT: read_engine_data = 32'(port_regs.timeout_cycles);
      REG_LOCK: begin
        read_engine_data = {
          30'd0,
          engine_read_lock[engine_read_sel.port].sched,
          engine_read_lock[engine_read_sel.port].lookup
        };
      end
      REG_ERR_STATUS: begin
        read_engine_data = {
          24'd0,
          err_read_log[engine_read_sel.port].code,
          3'd0,
          err_read_log[engine_read_sel.port].valid
        };
      end
      REG_ERR_HDR: read_engine_data = header_word(err_read_log[engine_read_sel.port].hdr, index);
      REG_ERR_COUNT: read_engine_data = 32'(err_count_padded[index[3:0]-4'd1]);
      REG_CONTAIN_STATUS: begin
        read_engine_data = {
          20'd0,
          contain_read_status[engine_read_sel.port].cause.stall,
          contain_read_status[engine_read_sel.port].cause.flr,
          contain_read_status[engine_read_sel.port].cause.hot_reset,
          contain_read_status[engine_read_sel.port].cause.link_down,
          4'd0,
          contain_read_status[engine_read_sel.port].release_held,
          contain_read_status[engine_read_sel.port].purge_done,
          contain_read_status[engine_read_sel.port].blocked,
          contain_read_status[engine_read_sel.port].fenced
        };
      end
      REG_FENCE_DROPS: read_engine_data = 32'(contain_read_fence_drops[engine_read_sel.port]);
      REG_BLOCK_DROPS: read_engine_data = 32'(contain_read_block_drops[engine_read_sel.port]);
      REG_STATS: read_engine_data = engine_read_segment[REG_DATA_W-1:0];
      REG_TRK_COUNT: read_engine_data = status_read_word[engine_read_sel.port][0];
      REG_PURGE_DROPS: read_engine_data = status_read_word[engine_read_sel.port][1];
      REG_BAR0_DROPS: read_engine_data = status_read_word[engine_read_sel.port][2];
      REG_ECC_INJECT: read_engine_data = status_read_word[engine_read_sel.port][3];
      REG_TRK_UNANSWERED: read_engine_data = status_read_word[engine_read_sel.port][4];
      default: read_engine_data = '0;
    endcase
  end

endmodule
