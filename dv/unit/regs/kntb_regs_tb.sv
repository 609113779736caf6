module kntb_regs_tb;
  import kntb_pkg::*;

  localparam int MGMT = 4;
  localparam int CONCURRENT_ACCESSES = 150;
  localparam int RANDOM_AXI_ACCESSES = 400;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  logic mgmt_ntb_awvalid;
  logic ntb_mgmt_awready;
  logic [AXIL_ADDR_W-1:0] mgmt_ntb_awaddr;
  logic [2:0] mgmt_ntb_awprot;
  logic mgmt_ntb_wvalid;
  logic ntb_mgmt_wready;
  logic [AXIL_DATA_W-1:0] mgmt_ntb_wdata;
  logic [AXIL_DATA_W/8-1:0] mgmt_ntb_wstrb;
  logic ntb_mgmt_bvalid;
  logic mgmt_ntb_bready;
  logic [1:0] ntb_mgmt_bresp;
  logic mgmt_ntb_arvalid;
  logic ntb_mgmt_arready;
  logic [AXIL_ADDR_W-1:0] mgmt_ntb_araddr;
  logic [2:0] mgmt_ntb_arprot;
  logic ntb_mgmt_rvalid;
  logic mgmt_ntb_rready;
  logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata;
  logic [1:0] ntb_mgmt_rresp;
  logic ntb_mgmt_irq;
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
  kntb_err_event_t [NUM_PORTS-1:0] trk_regs_err;
  kntb_port_cfg_t [NUM_PORTS-1:0] ctl_regs_port_cfg;
  logic [NUM_PORTS-1:0] regs_msix_req_valid;
  kntb_msix_req_t [NUM_PORTS-1:0] regs_msix_req;
  logic [NUM_PORTS-1:0] msix_regs_credit;
  kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status;
  logic [NUM_PORTS-1:0] ctn_regs_event;
  kntb_ing_drops_t [NUM_PORTS-1:0] ing_regs_drops;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_regs_stale_drop;
  logic [NUM_PORTS-1:0] regs_ctn_release;
  logic regs_stats_rd_valid;
  kntb_stats_rd_req_t regs_stats_rd_req;
  logic stats_regs_rd_valid;
  logic [REG_DATA_W-1:0] stats_regs_rd_data;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_regs_cell_corrected;
  logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_allocated;
  logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_quarantined;
  logic [NUM_PORTS-1:0] trk_regs_unanswered = '0;
  logic [NUM_PORTS-1:0] local_regs_read_drop;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_read_drop;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_msix_drop;
  logic [NUM_PORTS-1:0] msix_regs_write_drop;
  logic [NUM_PORTS-1:0] local_regs_bar0_drop;
  logic [NUM_PORTS-1:0] cbuf_regs_bar0_drop;
  kntb_ecc_inject_t [NUM_PORTS-1:0] regs_cbuf_ecc_inject;
  logic [NUM_PORTS-1:0] cbuf_regs_ecc_inject_done;

  kntb_regs u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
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
    .ctl_regs_port_cfg     (ctl_regs_port_cfg),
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

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  // register model, written from the register manual

  bit [31:0] m_partition[NUM_PORTS];
  bit [31:0] m_irq_enable;
  bit [31:0] m_irq_status;
  bit [1:0] m_lock[NUM_PORTS];
  bit [63:0] m_stage[NUM_PORTS+1];
  bit [31:0] m_seg_lo[NUM_PORTS][BAR4_SEGMENTS];
  bit [31:0] m_seg_hi[NUM_PORTS][BAR4_SEGMENTS];
  bit [31:0] m_bar2_lo[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_bar2_hi[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_slot[NUM_PORTS];
  bit [31:0] m_window[NUM_PORTS];
  bit [31:0] m_seg_log2[NUM_PORTS];
  bit [31:0] m_fw_enable[NUM_PORTS];
  bit [31:0] m_fw[NUM_PORTS][FW_ENTRIES];
  bit [31:0] m_weight[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_rate[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_depth[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_block[NUM_PORTS][32];
  bit m_err_valid[NUM_PORTS];
  kntb_err_event_t m_err_log[NUM_PORTS];
  int m_count[NUM_PORTS][16];

  // doorbells [receiver][sender], messages [sender][receiver], scratchpads [low][high]
  bit [31:0] m_bell[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_bell_mask[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_vector_map[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_message[NUM_PORTS][NUM_PORTS][4];
  bit [3:0] m_full[NUM_PORTS][NUM_PORTS];
  bit [31:0] m_scratchpad[NUM_PORTS][NUM_PORTS][8];

  // msix table, pending bits and the vector sent last
  bit [63:0] m_msix_addr[NUM_PORTS][32];
  bit [31:0] m_msix_data[NUM_PORTS][32];
  bit m_vector_mask[NUM_PORTS][32];
  bit [31:0] m_pending[NUM_PORTS];
  bit m_msix_enable[NUM_PORTS];
  bit m_function_mask[NUM_PORTS];
  int m_last_vector[NUM_PORTS];

  // a vector made ready by an access that may not have executed yet holds that access's number
  int msix_access;
  int msix_unsure[NUM_PORTS][32];

  // containment registers and pair counters
  bit [31:0] m_fence_drops[NUM_PORTS];
  bit [31:0] m_block_drops[NUM_PORTS];
  int m_release_expected[NUM_PORTS];
  int release_seen[NUM_PORTS];
  bit [47:0] m_stats[NUM_PORTS][NUM_PORTS][3];

  // port status and test block
  bit [31:0] m_msix_drops[NUM_PORTS];
  bit [31:0] m_read_drops[NUM_PORTS];
  bit [31:0] m_bar0_drops[NUM_PORTS];
  bit [31:0] m_inject[NUM_PORTS];
  bit [15:0] m_stats_latch;

  // per-port block words, by offset / 4, with their writable masks
  function automatic bit [31:0] block_mask(int word);
    case (word)
      0, 2: return 32'hFFFF_F000;
      1, 3: return 32'hFFFF_FFFF;
      4, 5, 6, 7, 8, 9, 10, 11: return 32'h0000_03FF;
      12, 13, 14: return 32'h0000_01FF;
      15: return 32'h0000_00FF;
      16: return 32'h0000_FFFF;
      17: return 32'h03FF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_partition[p] = 0;
      m_lock[p] = 0;
      m_slot[p] = 20;
      m_window[p] = 0;
      m_seg_log2[p] = 12;
      m_fw_enable[p] = 0;
      m_err_valid[p] = 0;
      m_err_log[p] = '0;
      for (int i = 0; i < BAR4_SEGMENTS; i++) begin
        m_seg_lo[p][i] = 0;
        m_seg_hi[p][i] = 0;
      end
      for (int i = 0; i < FW_ENTRIES; i++) m_fw[p][i] = 0;
      for (int s = 0; s < NUM_PORTS; s++) begin
        m_bar2_lo[p][s] = 0;
        m_bar2_hi[p][s] = 0;
        m_weight[p][s] = 1;
        m_rate[p][s] = 0;
        m_depth[p][s] = 4096;
      end
      for (int w = 0; w < 32; w++) m_block[p][w] = 0;
      m_block[p][2] = 32'hFFFF_FFFF;
      m_block[p][3] = 32'hFFFF_FFFF;
      for (int d = 0; d < 4; d++) m_block[p][4+d] = 256;
      for (int c = 0; c < 3; c++) m_block[p][8+c] = 32;
      for (int c = 0; c < 3; c++) m_block[p][12+c] = 16;
      m_block[p][15] = 8;
      m_block[p][16] = 4096;
      m_block[p][17] = 28_750_000;
      for (int e = 0; e < 16; e++) m_count[p][e] = 0;
      for (int k = 0; k < NUM_PORTS; k++) begin
        m_bell[p][k] = 0;
        m_bell_mask[p][k] = 0;
        m_vector_map[p][k] = {11'd0, 5'(8 + k), 3'd0, 5'(4 + k), 3'd0, 5'(k)};
        m_full[p][k] = 0;
        for (int j = 0; j < 4; j++) m_message[p][k][j] = 0;
        for (int i = 0; i < 8; i++) m_scratchpad[p][k][i] = 0;
      end
      for (int v = 0; v < 32; v++) begin
        m_msix_addr[p][v] = 0;
        m_msix_data[p][v] = 0;
        m_vector_mask[p][v] = 1;
        msix_unsure[p][v] = 0;
      end
      m_pending[p] = 0;
      m_last_vector[p] = 31;
      m_fence_drops[p] = 0;
      m_block_drops[p] = 0;
      m_msix_drops[p] = 0;
      m_read_drops[p] = 0;
      m_bar0_drops[p] = 0;
      m_inject[p] = 0;
      m_release_expected[p] = 0;
      m_msix_enable[p] = 0;
      m_function_mask[p] = 0;
    end
    for (int r = 0; r <= NUM_PORTS; r++) m_stage[r] = 0;
    m_irq_enable = 0;
    m_irq_status = 0;
    m_stats_latch = 0;
  endfunction

  function automatic bit [31:0] contain_status_word(int p);
    return {
      20'd0,
      ctn_regs_status[p].cause.stall,
      ctn_regs_status[p].cause.flr,
      ctn_regs_status[p].cause.hot_reset,
      ctn_regs_status[p].cause.link_down,
      4'd0,
      ctn_regs_status[p].release_held,
      ctn_regs_status[p].purge_done,
      ctn_regs_status[p].blocked,
      ctn_regs_status[p].fenced
    };
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] be);
    bit [31:0] result;
    for (int b = 0; b < 4; b++) result[b*8+:8] = be[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    return result;
  endfunction

  function automatic int irq_class(int code);
    case (code)
      1: return 0;
      2: return 1;
      3: return 2;
      4: return 3;
      5: return 4;
      9: return 5;
      10: return 6;
      default: return -1;
    endcase
  endfunction

  // an interrupt raised at host p sets its pending bit, or is dropped while msix is off
  function automatic void model_raise(int p, int v);
    if (!m_msix_enable[p]) return;
    if (!m_pending[p][v]) msix_unsure[p][v] = msix_access;
    m_pending[p][v] = 1'b1;
  endfunction

  // pending vectors of host p that no mask holds
  function automatic bit [31:0] msix_ready(int p);
    bit [31:0] ready = 0;
    if (!m_msix_enable[p] || m_function_mask[p]) return 0;
    for (int v = 0; v < 32; v++) ready[v] = m_pending[p][v] && !m_vector_mask[p][v];
    return ready;
  endfunction

  function automatic int begin_msix_access();
    msix_access++;
    return msix_access;
  endfunction

  function automatic void end_msix_access(int access);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < 32; v++) begin
        if (msix_unsure[p][v] == access) msix_unsure[p][v] = 0;
      end
    end
  endfunction

  // doorbell page of host h, block of peer k
  function automatic void model_doorbell(input int h, input int k, input int word, input bit write,
                                         input bit [31:0] data, input bit [3:0] be,
                                         output bit [31:0] rdata, output bit mapped);
    bit [31:0] bits = merge(32'h0, data, be);
    int lo = h < k ? h : k;
    int hi = h < k ? k : h;
    rdata  = 0;
    mapped = 1;
    if (k == h) begin
      mapped = 0;
    end else if (word == 0) begin
      rdata = m_bell[k][h];
      if (write) begin
        m_bell[k][h] |= bits;
        if ((bits & ~m_bell_mask[k][h]) != 0) model_raise(k, m_vector_map[k][h][4:0]);
      end
    end else if (word == 1) begin
      rdata = m_bell[h][k];
      if (write) m_bell[h][k] &= ~bits;
    end else if (word == 2) begin
      rdata = m_bell_mask[h][k];
      if (write) begin
        bit [31:0] mask = merge(m_bell_mask[h][k], data, be);
        if ((m_bell[h][k] & m_bell_mask[h][k] & ~mask) != 0) model_raise(h, m_vector_map[h][k][4:0]);
        m_bell_mask[h][k] = mask;
      end
    end else if (word == 3) begin
      rdata = m_vector_map[h][k];
      if (write) m_vector_map[h][k] = merge(m_vector_map[h][k], data, be) & 32'h001F_1F1F;
    end else if (word == 4) begin
      rdata = {20'd0, m_full[k][h], 4'd0, m_full[h][k]};
      if (write) begin
        bit [3:0] acked = m_full[k][h] & bits[11:8];
        m_full[k][h] &= ~bits[11:8];
        if (acked != 0) model_raise(k, m_vector_map[k][h][20:16]);
      end
    end else if (word >= 8 && word < 12) begin
      rdata = m_message[h][k][word-8];
      if (write && !m_full[h][k][word-8]) begin
        m_message[h][k][word-8] = merge(m_message[h][k][word-8], data, be);
        m_full[h][k][word-8] = 1'b1;
        model_raise(k, m_vector_map[k][h][12:8]);
      end
    end else if (word >= 12 && word < 16) begin
      rdata = m_message[k][h][word-12];
    end else if (word >= 16 && word < 24) begin
      rdata = m_scratchpad[lo][hi][word-16];
      if (write) m_scratchpad[lo][hi][word-16] = merge(m_scratchpad[lo][hi][word-16], data, be);
    end else begin
      mapped = 0;
    end
  endfunction

  // msix table and pending bits of host p
  function automatic void model_msix(input int p, input bit [11:0] low, input bit write,
                                     input bit [31:0] data, input bit [3:0] be,
                                     output bit [31:0] rdata, output bit mapped);
    rdata  = 0;
    mapped = 1;
    if (low < 12'h200) begin
      int v = low[8:4];
      case (low[3:2])
        0: begin
          rdata = {m_msix_addr[p][v][31:2], 2'b00};
          if (write) m_msix_addr[p][v][31:0] = merge(m_msix_addr[p][v][31:0], data, be) & ~32'h3;
        end
        1: begin
          rdata = m_msix_addr[p][v][63:32];
          if (write) m_msix_addr[p][v][63:32] = merge(m_msix_addr[p][v][63:32], data, be);
        end
        2: begin
          rdata = m_msix_data[p][v];
          if (write) m_msix_data[p][v] = merge(m_msix_data[p][v], data, be);
        end
        default: begin
          rdata = {31'd0, m_vector_mask[p][v]};
          if (write) begin
            bit [31:0] control = merge({31'd0, m_vector_mask[p][v]}, data, be);
            if (m_vector_mask[p][v] && !control[0] && m_pending[p][v]) msix_unsure[p][v] = msix_access;
            m_vector_mask[p][v] = control[0];
          end
        end
      endcase
    end else if (low == 12'h800) begin
      rdata = m_pending[p];
    end else if (low != 12'h804) begin
      mapped = 0;
    end
  endfunction

  function automatic void model_report(int p, kntb_err_event_t event_in);
    if (!m_err_valid[p]) begin
      m_err_valid[p] = 1;
      m_err_log[p]   = event_in;
    end
    if (m_count[p][event_in.code] < 16'hFFFF) m_count[p][event_in.code]++;
    if (irq_class(event_in.code) >= 0) m_irq_status[8*p+irq_class(event_in.code)] = 1'b1;
  endfunction

  function automatic bit [31:0] header_word(kntb_tlp_hdr_t hdr, int word);
    case (word)
      0:
      return {
        hdr.cpl_status,
        hdr.poisoned,
        hdr.attr.ido,
        hdr.attr.ro,
        hdr.attr.ns,
        hdr.tc,
        hdr.last_be,
        hdr.first_be,
        hdr.length,
        hdr.tlp_type
      };
      1: return {6'd0, hdr.tag, hdr.requester_id};
      2: return hdr.addr[31:0];
      3: return hdr.addr[63:32];
      4: return {16'd0, hdr.completer_id};
      default: return {9'd0, hdr.lower_addr, 3'd0, hdr.byte_count};
    endcase
  endfunction

  // bar0 of port p, mapped = 0 for an unmapped offset
  function automatic void model_bar0(input int requester, input int p, input bit [15:0] off,
                                     input bit write, input bit [31:0] data, input bit [3:0] be,
                                     output bit [31:0] rdata, output bit mapped, output bit locked);
    int page = off[15:12];
    int low = off[11:0];
    bit host = requester != MGMT;
    rdata  = 0;
    mapped = 1;
    locked = host && write && ((page == 1 && m_lock[p][0]) || (page == 2 && m_lock[p][1]));
    if (page == 0) begin
      case (low)
        12'h000: rdata = 32'h4B4E5442;
        12'h004: rdata = {16'd256, 8'd32, 4'd4, 4'(p)};
        12'h008:
        rdata = {
          16'd0, 4'(m_err_log[p].code), 3'd0, m_err_valid[p], 6'd0, m_lock[p][1], m_lock[p][0]
        };
        12'h00C: rdata = {6'd0, m_err_log[p].hdr.tag, m_err_log[p].hdr.requester_id};
        default: mapped = 0;
      endcase
    end else if (page == 1) begin
      if (low < 12'h800) begin
        int i = low / 8;
        if (!off[2]) begin
          rdata = m_seg_lo[p][i];
          if (write && !locked)
            m_stage[requester][31:0] = merge(m_stage[requester][31:0], data, be);
        end else begin
          rdata = m_seg_hi[p][i];
          if (write && !locked) begin
            m_stage[requester][63:32] = merge(m_stage[requester][63:32], data, be);
            m_seg_lo[p][i] = m_stage[requester][31:0] & 32'hFFFF_F031;
            m_seg_hi[p][i] = m_stage[requester][63:32];
          end
        end
      end else if (low < 12'h820) begin
        int k = (low - 12'h800) / 8;
        if (!off[2]) begin
          rdata = m_bar2_lo[p][k];
          if (write && !locked)
            m_stage[requester][31:0] = merge(m_stage[requester][31:0], data, be);
        end else begin
          rdata = m_bar2_hi[p][k];
          if (write && !locked) begin
            m_stage[requester][63:32] = merge(m_stage[requester][63:32], data, be);
            m_bar2_lo[p][k] = m_stage[requester][31:0] & 32'hFFF0_0000;
            m_bar2_hi[p][k] = m_stage[requester][63:32];
          end
        end
      end else if (low == 12'h820) begin
        rdata = m_slot[p];
        if (write && !locked) begin
          bit [31:0] v = merge(m_slot[p], data, be) & 32'h3F;
          m_slot[p] = v < 20 ? 20 : v > 36 ? 36 : v;
        end
      end else if (low == 12'h824) begin
        rdata = m_window[p];
        if (write && !locked) m_window[p] = merge(m_window[p], data, be) & 32'hF;
      end else if (low == 12'h828) begin
        rdata = m_seg_log2[p];
        if (write && !locked) begin
          bit [31:0] v = merge(m_seg_log2[p], data, be) & 32'h1F;
          m_seg_log2[p] = v < 12 ? 12 : v > 28 ? 28 : v;
        end
      end else if (low == 12'h830) begin
        rdata = m_fw_enable[p];
        if (write && !locked) m_fw_enable[p] = merge(m_fw_enable[p], data, be) & 32'h1;
      end else if (low >= 12'h900 && low < 12'h980) begin
        int i = (low - 12'h900) / 4;
        rdata = m_fw[p][i];
        if (write && !locked) m_fw[p][i] = merge(m_fw[p][i], data, be) & 32'h03FF_FFFF;
      end else begin
        mapped = 0;
      end
    end else if (page == 2) begin
      int s = low[3:2];
      if (low < 12'h010) begin
        rdata = m_weight[p][s];
        if (write && !locked) begin
          bit [31:0] v = merge(m_weight[p][s], data, be) & 32'hF;
          m_weight[p][s] = v == 0 ? 1 : v;
        end
      end else if (low < 12'h020) begin
        rdata = m_rate[p][s];
        if (write && !locked) m_rate[p][s] = merge(m_rate[p][s], data, be) & 32'hFF;
      end else if (low < 12'h030) begin
        rdata = m_depth[p][s];
        if (write && !locked) m_depth[p][s] = merge(m_depth[p][s], data, be) & 32'hFFFF;
      end else begin
        mapped = 0;
      end
    end else if (page == 3) begin
      model_msix(p, off[11:0], write, data, be, rdata, mapped);
    end else if (page == 4 && off[11:9] == 0) begin
      model_doorbell(p, off[8:7], off[6:2], write, data, be, rdata, mapped);
    end else begin
      mapped = 0;
    end
    if (!mapped) rdata = 0;
  endfunction

  // management address space; returns 1 for SLVERR
  function automatic bit model_mgmt(input bit [19:0] addr, input bit write, input bit [31:0] data,
                                    input bit [3:0] be, output bit [31:0] rdata);
    bit mapped = 1;
    bit locked;
    bit [15:0] off = {addr[15:2], 2'b00};
    rdata = 0;
    if (addr[19:16] >= 1 && addr[19:16] <= 4) begin
      model_bar0(MGMT, addr[19:16] - 1, off, write, data, be, rdata, mapped, locked);
    end else if (addr[19:16] != 0) begin
      mapped = 0;
    end else if (off < 16'h0100) begin
      case (off)
        16'h000: rdata = 32'h4B4E5442;
        16'h004: rdata = 32'h0001_0000;
        16'h008: rdata = {16'd256, 8'd32, 8'd4};
        16'h010, 16'h014, 16'h018, 16'h01C: begin
          int s = off[3:2];
          rdata = m_partition[s];
          if (write) m_partition[s] = merge(m_partition[s], data, be) & 32'hF;
        end
        16'h020: begin
          rdata = m_irq_status;
          if (write) m_irq_status &= ~merge(32'h0, data, be);
        end
        16'h024: begin
          rdata = m_irq_enable;
          if (write) m_irq_enable = merge(m_irq_enable, data, be);
        end
        default: mapped = 0;
      endcase
    end else if (off < 16'h0300) begin
      int p = (off - 16'h100) / 16'h80;
      int word = (off - 16'h100 - 16'h80 * p) / 4;
      if (word <= 3) begin
        // apertures are staged like the other 64-bit values and change whole with the high word
        rdata = m_block[p][word];
        if (word == 2) rdata |= 32'hFFF;
        if (write && word[0] == 0) m_stage[MGMT][31:0] = merge(m_stage[MGMT][31:0], data, be);
        if (write && word[0] == 1) begin
          m_stage[MGMT][63:32] = merge(m_stage[MGMT][63:32], data, be);
          m_block[p][word-1] = m_stage[MGMT][31:0] & 32'hFFFF_F000;
          m_block[p][word] = m_stage[MGMT][63:32];
        end
      end else if (word <= 17) begin
        rdata = m_block[p][word];
        if (write) m_block[p][word] = merge(m_block[p][word], data, be) & block_mask(word);
        // the split-read pool is held to the descriptors it can keep
        if (write && word == 11 && m_block[p][word] > 172) m_block[p][word] = 172;
      end else if (word == 18) begin
        rdata = {30'd0, m_lock[p]};
        if (write) m_lock[p] = 2'(merge({30'd0, m_lock[p]}, data, be));
      end else if (word == 20) begin
        rdata = {24'd0, 4'(m_err_log[p].code), 3'd0, m_err_valid[p]};
        if (write && be[0] && data[0]) m_err_valid[p] = 0;
      end else if (word >= 21 && word <= 26) begin
        rdata = header_word(m_err_log[p].hdr, word - 21);
      end else if (word == 28) begin
        rdata = contain_status_word(p);
      end else if (word == 29) begin
        if (write && be[0] && data[0]) m_release_expected[p]++;
      end else if (word == 30) begin
        rdata = m_fence_drops[p];
        if (write) m_fence_drops[p] = 0;
      end else if (word == 31) begin
        rdata = m_block_drops[p];
        if (write) m_block_drops[p] = 0;
      end else begin
        mapped = 0;
      end
    end else if (off[15:8] == 8'h30 && off[5:2] <= 4) begin
      int p = off[7:6];
      case (off[5:2])
        0: rdata = {7'd0, 9'(trk_regs_quarantined[p]), 7'd0, 9'(trk_regs_allocated[p])};
        1: begin
          rdata = {m_read_drops[p][15:0], m_msix_drops[p][15:0]};
          if (write) begin
            m_read_drops[p] = 0;
            m_msix_drops[p] = 0;
          end
        end
        2: begin
          rdata = m_bar0_drops[p];
          if (write) m_bar0_drops[p] = 0;
        end
        3: begin
          rdata = m_inject[p];
          if (write && !m_inject[p][31]) m_inject[p] = merge(m_inject[p], data, be) & 32'hC3FF_03FF;
        end
        // the tracker reports no unanswered read here
        default: rdata = 0;
      endcase
    end else if (off[15:8] == 8'h10 && off[5:2] >= 1 && off[5:2] <= 13) begin
      rdata = m_count[off[7:6]][off[5:2]];
      if (write) m_count[off[7:6]][off[5:2]] = 0;
    end else if (off[15:9] == 7'h10 && off[4:3] != 3) begin
      // a low word read latches the high word for the same reader
      if (!write && !off[2]) begin
        rdata = m_stats[off[8:7]][off[6:5]][off[4:3]][31:0];
        m_stats_latch = m_stats[off[8:7]][off[6:5]][off[4:3]][47:32];
      end else if (!write) begin
        rdata = {16'd0, m_stats_latch};
      end
    end else begin
      mapped = 0;
    end
    if (!mapped) rdata = 0;
    return !mapped;
  endfunction

  // ingress segment ram stand-in

  bit [63:0] seg_ram[NUM_PORTS][BAR4_SEGMENTS];
  longint unsigned last_seg_wr_cycle[NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && regs_ing_seg_wr[p].valid) begin
        seg_ram[p][regs_ing_seg_wr[p].index] = regs_ing_seg_wr[p].entry;
        last_seg_wr_cycle[p] = cycle;
      end
    end
  end

  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_seg_rd
    initial begin
      ing_regs_seg_rd_valid[gp] = 1'b0;
      ing_regs_seg_rd_data[gp]  = '0;
      forever begin
        @(posedge clk);
        if (rst_n && regs_ing_seg_rd_req[gp]) begin
          automatic bit [SEG_W-1:0] index = regs_ing_seg_rd_index[gp];
          repeat ($urandom_range(2, 0)) @(posedge clk);
          ing_regs_seg_rd_valid[gp] <= 1'b1;
          ing_regs_seg_rd_data[gp]  <= seg_ram[gp][index];
          @(posedge clk);
          ing_regs_seg_rd_valid[gp] <= 1'b0;
        end
      end
    end
  end

  // expected segment entry from register images
  function automatic bit [63:0] segment_entry(int p, int i);
    kntb_segment_t entry;
    entry.valid = m_seg_lo[p][i][0];
    entry.peer = m_seg_lo[p][i][5:4];
    entry.base = {m_seg_hi[p][i], m_seg_lo[p][i][31:12]};
    entry.reserved = '0;
    return entry;
  endfunction

  function automatic kntb_fw_entry_t fw_entry(int p, int i);
    kntb_fw_entry_t entry;
    entry.mode = kntb_fw_mode_e'(m_fw[p][i][25:24]);
    entry.id = m_fw[p][i][15:0];
    entry.bus_last = m_fw[p][i][23:16];
    entry.reserved = '0;
    return entry;
  endfunction

  // whole programmed state against the model
  task automatic check_cfg(string where);
    kntb_cfg_t expected;
    for (int s = 0; s < NUM_PORTS; s++) expected.partition[s] = m_partition[s][3:0];
    for (int p = 0; p < NUM_PORTS; p++) begin
      expected.port[p].bar2_slot_log2 = m_slot[p][5:0];
      expected.port[p].bar2_window_enable = m_window[p][3:0];
      for (int k = 0; k < NUM_PORTS; k++)
      expected.port[p].bar2_window_base[k] = {m_bar2_hi[p][k], m_bar2_lo[p][k][31:20]};
      expected.port[p].bar4_segment_log2 = m_seg_log2[p][4:0];
      expected.port[p].aperture_base = {m_block[p][1], m_block[p][0][31:12]};
      expected.port[p].aperture_limit = {m_block[p][3], m_block[p][2][31:12]};
      expected.port[p].firewall_enable = m_fw_enable[p][0];
      for (int s = 0; s < NUM_PORTS; s++) begin
        expected.port[p].weight[s] = m_weight[p][s][3:0];
        expected.port[p].bucket_rate[s] = m_rate[p][s][7:0];
        expected.port[p].bucket_depth[s] = m_depth[p][s][15:0];
        expected.port[p].dest_cap[s] = m_block[p][4+s][9:0];
      end
      for (int c = 0; c < 3; c++) begin
        expected.port[p].cell_reserve[c] = m_block[p][8+c][9:0];
        expected.port[p].desc_reserve[c] = m_block[p][12+c][8:0];
      end
      expected.port[p].split_pool = m_block[p][11][9:0];
      expected.port[p].stall_weight = m_block[p][15][7:0];
      expected.port[p].stall_threshold = m_block[p][16][15:0];
      expected.port[p].timeout_cycles = m_block[p][17][25:0];
      for (int i = 0; i < FW_ENTRIES; i++) begin
        if (regs_ing_fw_table[p][i] !== fw_entry(p, i))
          fail($sformatf("%s: fw table %0d/%0d", where, p, i));
      end
      for (int i = 0; i < BAR4_SEGMENTS; i++) begin
        if (seg_ram[p][i] !== segment_entry(p, i))
          fail($sformatf("%s: segment %0d/%0d %016h, expected %016h", where, p, i, seg_ram[p][i], segment_entry(p, i)));
      end
    end
    if (regs_cfg !== expected) fail($sformatf("%s: regs_cfg differs from the model", where));
  endtask

  // management master

  task automatic axi_write(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb,
                           output bit [1:0] resp);
    int order = $urandom_range(2, 0);
    @(posedge clk);
    if (order != 2) begin
      mgmt_ntb_awvalid <= 1'b1;
      mgmt_ntb_awaddr  <= addr;
      mgmt_ntb_awprot  <= 3'($urandom);
    end
    if (order != 1) begin
      mgmt_ntb_wvalid <= 1'b1;
      mgmt_ntb_wdata  <= data;
      mgmt_ntb_wstrb  <= strb;
    end
    fork
      begin
        if (order == 2) begin
          repeat ($urandom_range(3, 1)) @(posedge clk);
          mgmt_ntb_awvalid <= 1'b1;
          mgmt_ntb_awaddr  <= addr;
        end
        do @(posedge clk); while (!ntb_mgmt_awready);
        mgmt_ntb_awvalid <= 1'b0;
      end
      begin
        if (order == 1) begin
          repeat ($urandom_range(3, 1)) @(posedge clk);
          mgmt_ntb_wvalid <= 1'b1;
          mgmt_ntb_wdata  <= data;
          mgmt_ntb_wstrb  <= strb;
        end
        do @(posedge clk); while (!ntb_mgmt_wready);
        mgmt_ntb_wvalid <= 1'b0;
      end
    join
    mgmt_ntb_bready <= ($urandom_range(1, 0) == 1);
    do begin
      @(posedge clk);
      if (!(ntb_mgmt_bvalid && mgmt_ntb_bready)) mgmt_ntb_bready <= ($urandom_range(2, 0) != 0);
    end while (!(ntb_mgmt_bvalid && mgmt_ntb_bready));
    resp = ntb_mgmt_bresp;
    mgmt_ntb_bready <= 1'b0;
  endtask

  task automatic axi_read(input bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    @(posedge clk);
    mgmt_ntb_arvalid <= 1'b1;
    mgmt_ntb_araddr  <= addr;
    mgmt_ntb_arprot  <= 3'($urandom);
    do @(posedge clk); while (!ntb_mgmt_arready);
    mgmt_ntb_arvalid <= 1'b0;
    mgmt_ntb_rready  <= ($urandom_range(1, 0) == 1);
    do begin
      @(posedge clk);
      if (!(ntb_mgmt_rvalid && mgmt_ntb_rready)) mgmt_ntb_rready <= ($urandom_range(2, 0) != 0);
    end while (!(ntb_mgmt_rvalid && mgmt_ntb_rready));
    data = ntb_mgmt_rdata;
    resp = ntb_mgmt_rresp;
    mgmt_ntb_rready <= 1'b0;
  endtask

  // write with checks of commit and response against the model
  task automatic mgmt_write(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb);
    bit [1:0] resp;
    bit [31:0] unused;
    bit expected_error;
    bit [15:0] off = {addr[15:2], 2'b00};
    bit port_view = addr[19:16] >= 1 && addr[19:16] <= 4;
    int p = addr[19:16] - 1;
    int access = begin_msix_access();
    expected_error = model_mgmt(addr, 1'b1, data, strb, unused);
    axi_write(addr, data, strb, resp);
    end_msix_access(access);
    if (resp !== (expected_error ? 2'b10 : 2'b00))
      fail($sformatf("write %05h: bresp %0d", addr, resp));
    if (port_view && off[15:12] == 1 && off[11:0] < 12'h800 && off[2]) begin
      int i = off[11:3];
      if (last_seg_wr_cycle[p] >= cycle)
        fail($sformatf("write %05h: response before segment commit", addr));
      if (seg_ram[p][i] !== segment_entry(p, i))
        fail($sformatf("write %05h: segment not committed", addr));
    end
    if (port_view && off[15:12] == 1 && off[11:0] >= 12'h900 && off[11:0] < 12'h980) begin
      int i = (off[11:0] - 12'h900) / 4;
      if (regs_ing_fw_table[p][i] !== fw_entry(p, i))
        fail($sformatf("write %05h: firewall entry not visible", addr));
    end
  endtask

  task automatic mgmt_check_read(input bit [19:0] addr);
    bit [1:0] resp;
    bit [31:0] data;
    bit [31:0] expected;
    bit expected_error;
    expected_error = model_mgmt(addr, 1'b0, 32'h0, 4'h0, expected);
    axi_read(addr, data, resp);
    if (resp !== (expected_error ? 2'b10 : 2'b00))
      fail($sformatf("read %05h: rresp %0d", addr, resp));
    if (data !== expected) fail($sformatf("read %05h: %08h, expected %08h", addr, data, expected));
  endtask

  // the local unit of each port: a request is sent from a flop while the register file has a slot
  int regs_slots_free[NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && regs_local_req_credit[p]) regs_slots_free[p]++;
    end
  end

  task automatic send_request(input int p, input kntb_bar0_req_t request);
    @(posedge clk);
    while (regs_slots_free[p] == 0) @(posedge clk);
    regs_slots_free[p]--;
    local_regs_req_valid[p] <= 1'b1;
    local_regs_req[p] <= request;
    @(posedge clk);
    local_regs_req_valid[p] <= 1'b0;
  endtask

  // host bar0 access of one or two dws
  task automatic host_access(input int p, input bit write, input bit [15:0] off, input bit two_dw,
                             input bit [3:0] first_be, input bit [3:0] last_be,
                             input bit [63:0] data);
    kntb_bar0_req_t request;
    bit [31:0] expected[2];
    bit mapped[2];
    bit locked[2];
    bit lookup;
    int commit_seen;
    int access;
    request.write = write;
    request.offset = off[15:2];
    request.two_dw = two_dw;
    request.first_be = first_be;
    request.last_be = two_dw ? last_be : 4'h0;
    request.data = data;
    send_request(p, request);
    access = begin_msix_access();
    lookup = 0;
    for (int dw = 0; dw <= int'(two_dw); dw++) begin
      bit [15:0] dw_off = off + 16'(4 * dw);
      model_bar0(p, p, dw_off, write, data[32*dw+:32], dw == 0 ? first_be : last_be, expected[dw],
                 mapped[dw], locked[dw]);
      if (dw_off[15:12] == 1) lookup = 1;
    end
    if (!mapped[0] || locked[0] || (two_dw && (!mapped[1] || locked[1]))) begin
      kntb_err_event_t report;
      report = '0;
      report.valid = 1'b1;
      report.code = ERR_BAR0_ACCESS;
      report.hdr.tlp_type = write ? TLP_MWR : TLP_MRD;
      report.hdr.addr = 64'(off);
      report.hdr.length = two_dw ? 10'd2 : 10'd1;
      report.hdr.first_be = first_be;
      report.hdr.last_be = two_dw ? last_be : 4'h0;
      model_report(p, report);
    end
    if (write) begin
      // the commit pulse must come with the new value
      commit_seen = 0;
      // a write waits behind at most four accesses, and a segment read among them takes longer
      for (int wait_cycles = 0; wait_cycles < 48 && commit_seen == 0; wait_cycles++) begin
        @(posedge clk);
        if (regs_ing_lookup_commit[p]) begin
          commit_seen++;
          for (int dw = 0; dw <= int'(two_dw); dw++) begin
            bit [15:0] dw_off = off + 16'(4 * dw);
            if (dw_off[15:12] == 1 && dw_off[11:0] < 12'h800 && dw_off[2] && !locked[dw]) begin
              int i = dw_off[11:3];
              if (dw == int'(two_dw)) begin
                if (!regs_ing_seg_wr[p].valid || regs_ing_seg_wr[p].index != 8'(i)
                    || regs_ing_seg_wr[p].entry !== segment_entry(
                        p, i
                    ))
                  fail($sformatf("port %0d write %04h: segment write not with the commit", p, dw_off
                       ));
              end else if (seg_ram[p][i] !== segment_entry(p, i)) begin
                fail($sformatf(
                     "port %0d write %04h: segment not written before the commit", p, dw_off));
              end
            end
            if (dw_off[15:12] == 1 && dw_off[11:0] >= 12'h900 && dw_off[11:0] < 12'h980) begin
              int i = (dw_off[11:0] - 12'h900) / 4;
              if (regs_ing_fw_table[p][i] !== fw_entry(p, i))
                fail($sformatf(
                     "port %0d write %04h: firewall entry not visible at commit", p, dw_off));
            end
            if (dw_off[11:0] == 12'h824 && dw_off[15:12] == 1 && regs_cfg.port[p].bar2_window_enable !== m_window[p][3:0])
              fail($sformatf("port %0d: window enable not visible at commit", p));
          end
        end
      end
      // let the segment ram stand-in take the write of the last cycle
      @(posedge clk);
      if (commit_seen != int'(lookup))
        fail($sformatf("port %0d write %04h: %0d commit pulses", p, off, commit_seen));
    end else begin
      bit [63:0] expected_data = {two_dw ? expected[1] : 32'h0, expected[0]};
      do @(posedge clk); while (!regs_local_rsp_valid[p]);
      if (regs_local_rsp[p].error !== 1'b0 || regs_local_rsp[p].data !== expected_data)
        fail($sformatf(
             "port %0d read %04h: %016h, expected %016h",
             p,
             off,
             regs_local_rsp[p].data,
             expected_data
             ));
    end
    end_msix_access(access);
  endtask

  task automatic host_stream(int p);
    for (int n = 0; n < CONCURRENT_ACCESSES; n++) begin
      host_access(p, $urandom_range(1, 0), private_bar0_offset(), $urandom_range(1, 0),
                  4'($urandom_range(15, 1)), 4'($urandom_range(15, 1)), {$urandom, $urandom});
    end
  endtask

  // address lists

  function automatic bit [15:0] random_bar0_offset(bit include_unmapped);
    int pick = $urandom_range(include_unmapped ? 11 : 9, 0);
    case (pick)
      0: return 16'h0000 + 16'(4 * $urandom_range(3, 0));
      1: return 16'h1000 + 16'(4 * $urandom_range(511, 0));
      2: return 16'h1800 + 16'(4 * $urandom_range(7, 0));
      3: return 16'h1820 + 16'(4 * $urandom_range(4, 0));
      4: return 16'h1900 + 16'(4 * $urandom_range(31, 0));
      5: return 16'h2000 + 16'(4 * $urandom_range(11, 0));
      6: return 16'h1000 + 16'(8 * $urandom_range(3, 0));
      7: return 16'h3000 + 16'(4 * $urandom_range(127, 0));
      8: return 16'h4000 + 16'(128 * $urandom_range(3, 0)) + 16'(4 * $urandom_range(23, 0));
      9: return 16'h3800 + 16'(4 * $urandom_range(1, 0));
      10: return 16'h3000 + 16'(4 * $urandom_range(2047, 0));
      11: return 16'h5000 + 16'(4 * $urandom_range(16'h2FFF, 0));
      default: return 16'h0010 + 16'(4 * $urandom_range(1000, 0));
    endcase
  endfunction

  // an offset that no other host can touch, for accesses whose order is not modelled
  function automatic bit [15:0] private_bar0_offset();
    bit [15:0] off = random_bar0_offset(1);
    if (off[15:12] == 4) off = 16'h3000 + (off & 16'h01FC);
    return off;
  endfunction

  function automatic bit [19:0] random_mgmt_addr(bit concurrent);
    int pick = $urandom_range(concurrent ? 3 : 7, 0);
    case (pick)
      0: return 20'h00000 + 20'(4 * $urandom_range(9, 0));
      1: return 20'h00100 + 20'(4 * $urandom_range(127, 0));
      2: return 20'h00100 + 20'(4 * $urandom_range(17, 0)) + 20'(128 * $urandom_range(3, 0));
      3: return 20'h00028 + 20'(4 * $urandom_range(40, 0));
      4: begin
        if ($urandom_range(1, 0) == 0) return 20'h02000 + 20'(4 * $urandom_range(127, 0));
        return 20'h01000 + 20'(4 * $urandom_range(63, 0));
      end
      5: return 20'(20'h10000 * $urandom_range(4, 1)) + 20'(random_bar0_offset(1));
      6: return 20'(20'h10000 * $urandom_range(15, 5)) + 20'(4 * $urandom_range(16'h3FFF, 0));
      default: return 20'(20'h10000 * $urandom_range(4, 1)) + 20'(random_bar0_offset(0));
    endcase
  endfunction

  // error reports from the units
  task automatic inject_errors(int cycles);
    for (int n = 0; n < cycles; n++) begin
      kntb_err_event_t reports[4][NUM_PORTS];
      for (int source = 0; source < 4; source++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          reports[source][p] = '0;
          if ($urandom_range(3, 0) == 0) begin
            reports[source][p].valid = 1'b1;
            reports[source][p].code  = kntb_err_code_e'($urandom_range(13, 1));
            reports[source][p].hdr   = {$urandom, $urandom, $urandom, $urandom, $urandom};
          end
        end
      end
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        kntb_ing_drops_t drops;
        bit contained;
        drops.fenced = 2'($urandom_range(3, 0));
        drops.bar0 = drops.fenced != 0 && $urandom_range(1, 0) == 0;
        drops.blocked = 1'($urandom);
        contained = $urandom_range(7, 0) == 0;
        ing_regs_drops[p] <= drops;
        ctn_regs_event[p] <= contained;
        if (contained) m_irq_status[8*p+7] = 1'b1;
        // completions of host p that the other egresses drop count with its fence drops
        for (int egress = 0; egress < NUM_PORTS; egress++) begin
          bit stale;
          stale = egress != p && $urandom_range(2, 0) == 0;
          egr_regs_stale_drop[egress][p] <= stale;
          m_fence_drops[p] = m_fence_drops[p] + 32'(stale) > 32'hFFFF ? 32'hFFFF :
              m_fence_drops[p] + 32'(stale);
        end
        m_fence_drops[p] = m_fence_drops[p] + drops.fenced > 32'hFFFF ? 32'hFFFF :
            m_fence_drops[p] + drops.fenced;
        m_block_drops[p] = m_block_drops[p] + drops.blocked > 32'hFFFF ? 32'hFFFF :
            m_block_drops[p] + drops.blocked;
        m_bar0_drops[p] = m_bar0_drops[p] + drops.bar0 > 32'hFFFF ? 32'hFFFF : m_bar0_drops[p] + drops.bar0;
        ing_regs_err[p]  <= reports[0][p];
        cbuf_regs_err[p] <= reports[1][p];
        egr_regs_err[p]  <= reports[2][p];
        trk_regs_err[p]  <= reports[3][p];
        for (int source = 0; source < 4; source++) begin
          if (reports[source][p].valid) model_report(p, reports[source][p]);
        end
      end
      // corrected cells count under the reading client, after every other source; a buffer never
      // reads for its own port, so that bit is driven to show it is ignored
      for (int client = 0; client < NUM_PORTS; client++) begin
        for (int buffer = 0; buffer < NUM_PORTS; buffer++) begin
          bit corrected = $urandom_range(3, 0) == 0;
          cbuf_regs_cell_corrected[buffer][client] <= corrected;
          if (corrected && buffer != client) begin
            kntb_err_event_t report;
            report = '0;
            report.valid = 1'b1;
            report.code = ERR_ECC_CORR;
            model_report(client, report);
          end
        end
      end
    end
    @(posedge clk);
    ing_regs_drops <= '0;
    egr_regs_stale_drop <= '0;
    ctn_regs_event <= '0;
    ing_regs_err  <= '0;
    cbuf_regs_err <= '0;
    egr_regs_err  <= '0;
    trk_regs_err  <= '0;
    cbuf_regs_cell_corrected <= '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic check_error_state();
    for (int p = 0; p < NUM_PORTS; p++) begin
      mgmt_check_read(20'h00150 + 20'(128 * p));
      for (int word = 0; word < 6; word++)
      mgmt_check_read(20'h00154 + 20'(128 * p) + 20'(4 * word));
      for (int e = 1; e <= 13; e++) mgmt_check_read(20'h01000 + 20'(64 * p) + 20'(4 * e));
      for (int word = 28; word < 32; word++) mgmt_check_read(20'h00100 + 20'(128 * p) + 20'(4 * word));
      mgmt_check_read(20'h10008 * (p + 1) - 20'(p * 0));
    end
    mgmt_check_read(20'h00020);
  endtask

  // msix units of the slices: every write is checked against the model and its slot comes back
  // after a random delay, or later while the port's credits are held

  bit credits_held[NUM_PORTS];
  int slots_used[NUM_PORTS];
  longint unsigned credits_due[NUM_PORTS][$];

  function automatic bit [31:0] vector_data(int p, int v);
    return {8'(8'hC0 + p), 16'h5A5A, 3'd0, 5'(v)};
  endfunction

  // the write must be the first ready vector above the one sent last, wrapping to vector 0. A vector
  // whose raise or unmask may still wait in the engine can be passed over, every other one cannot.
  task automatic check_msix_write(int p, kntb_msix_req_t request);
    bit [31:0] ready = msix_ready(p);
    bit [63:0] addr = {request.addr, 2'b00};
    int sent = -1;
    int skipped = -1;
    for (int step = 1; step <= 32 && sent < 0; step++) begin
      int v = (m_last_vector[p] + step) % 32;
      if (ready[v] && request.data === m_msix_data[p][v] && addr === m_msix_addr[p][v]) sent = v;
      else if (ready[v] && msix_unsure[p][v] == 0 && skipped < 0) skipped = v;
    end
    if (sent < 0) begin
      fail($sformatf("port %0d: interrupt write of %08h to %016h not expected, pending %08h", p,
                     request.data, addr, m_pending[p]));
      return;
    end
    if (skipped >= 0)
      fail($sformatf("port %0d: vector %0d sent after vector %0d, ahead of vector %0d", p, sent,
                     m_last_vector[p], skipped));
    m_pending[p][sent] = 1'b0;
    msix_unsure[p][sent] = 0;
    m_last_vector[p] = sent;
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      msix_regs_credit[p] <= 1'b0;
      if (rst_n && regs_msix_req_valid[p]) begin
        check_msix_write(p, regs_msix_req[p]);
        slots_used[p]++;
        if (slots_used[p] > MSIX_SLOTS) fail($sformatf("port %0d: more interrupt writes than slots", p));
        credits_due[p].push_back(cycle + longint'($urandom_range(6, 1)));
      end
      if (!credits_held[p] && credits_due[p].size() > 0 && credits_due[p][0] <= cycle) begin
        void'(credits_due[p].pop_front());
        msix_regs_credit[p] <= 1'b1;
        slots_used[p]--;
      end
    end
  end

  // the model changes with the pins, because the register file needs a cycle more to see them and
  // the test keeps no write in flight across a change
  task automatic set_msix_control(input int p, input bit enable, input bit function_mask);
    @(posedge clk);
    ctl_regs_port_cfg[p].msix_enable <= enable;
    ctl_regs_port_cfg[p].msix_function_mask <= function_mask;
    m_msix_enable[p] = enable;
    m_function_mask[p] = function_mask;
    repeat (3) @(posedge clk);
  endtask

  // every expected interrupt write has arrived and nothing is pending that the model does not hold
  task automatic msix_settle(string where);
    repeat (40) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [31:0] ready = msix_ready(p);
      for (int v = 0; v < 32; v++) begin
        if (ready[v]) fail($sformatf("%s: port %0d vector %0d: interrupt write missing", where, p, v));
        if (msix_unsure[p][v] != 0) fail($sformatf("%s: port %0d vector %0d: raise not settled", where, p, v));
        msix_unsure[p][v] = 0;
      end
      m_pending[p] &= ~ready;
      mgmt_check_read(20'h10000 * (p + 1) + 20'h3800);
      mgmt_check_read(20'h10000 * (p + 1) + 20'h3804);
    end
  endtask

  // bar0 access outside the model, for accesses whose order the test decides afterwards
  task automatic host_raw(input int p, input bit write, input bit [15:0] off, input bit [31:0] data,
                          output bit [31:0] rdata);
    kntb_bar0_req_t request;
    request = '0;
    request.write = write;
    request.offset = off[15:2];
    request.first_be = 4'hF;
    request.data = {32'h0, data};
    send_request(p, request);
    rdata = 0;
    if (!write) begin
      do @(posedge clk); while (!regs_local_rsp_valid[p]);
      rdata = regs_local_rsp[p].data[31:0];
    end
  endtask

  // a raw write returns once it is queued, so its raise is only certain after the longest wait
  // behind the other requesters
  task automatic msix_raw_settle(int access);
    repeat (48) @(posedge clk);
    end_msix_access(access);
  endtask

  function automatic bit [15:0] doorbell_offset(int peer, int word);
    return 16'h4000 + 16'(128 * peer) + 16'(4 * word);
  endfunction

  task automatic host_write(int p, bit [15:0] off, bit [31:0] data);
    host_access(p, 1'b1, off, 1'b0, 4'hF, 4'h0, {32'h0, data});
  endtask

  task automatic host_read(int p, bit [15:0] off);
    host_access(p, 1'b0, off, 1'b0, 4'hF, 4'h0, 64'h0);
  endtask

  function automatic void pick_pair(output int sender, output int receiver);
    sender = $urandom_range(NUM_PORTS - 1, 0);
    receiver = (sender + $urandom_range(NUM_PORTS - 1, 1)) % NUM_PORTS;
  endfunction

  // every vector of every host gets its own address and data and is unmasked
  task automatic program_msix_tables();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < 32; v++) begin
        bit [63:0] addr = {$urandom, $urandom} & ~64'h3;
        host_access(p, 1'b1, 16'h3000 + 16'(16 * v), 1'b1, 4'hF, 4'hF, addr);
        host_access(p, 1'b1, 16'h3008 + 16'(16 * v), 1'b1, 4'hF, 4'hF, {32'h0, vector_data(p, v)});
      end
    end
  endtask

  task automatic test_doorbells();
    int s;
    int r;
    // every ordered pair rings, reads and clears
    for (int sender = 0; sender < NUM_PORTS; sender++) begin
      for (int receiver = 0; receiver < NUM_PORTS; receiver++) begin
        if (sender != receiver) begin
          bit [31:0] bits = $urandom | 32'h1;
          host_write(sender, doorbell_offset(receiver, 0), bits);
          host_read(receiver, doorbell_offset(sender, 1));
          host_read(sender, doorbell_offset(receiver, 0));
          host_access(receiver, 1'b1, doorbell_offset(sender, 1), 1'b0, 4'($urandom_range(15, 1)),
                      4'h0, {32'h0, $urandom});
          host_read(receiver, doorbell_offset(sender, 1));
        end
      end
    end
    msix_settle("doorbell ring");

    // masked doorbell bits ring when unmasked
    for (int n = 0; n < 12; n++) begin
      bit [31:0] mask = $urandom;
      pick_pair(s, r);
      host_write(r, doorbell_offset(s, 2), mask);
      host_write(s, doorbell_offset(r, 0), mask & $urandom);
      host_read(r, doorbell_offset(s, 1));
      host_access(r, 1'b1, doorbell_offset(s, 2), 1'b0, 4'($urandom_range(15, 0)), 4'h0, {
                  32'h0, $urandom});
      host_read(r, doorbell_offset(s, 2));
      host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
    end
    msix_settle("doorbell mask");

    // vector map
    for (int n = 0; n < 12; n++) begin
      pick_pair(s, r);
      host_write(r, doorbell_offset(s, 3), $urandom);
      host_read(r, doorbell_offset(s, 3));
      host_write(s, doorbell_offset(r, 0), $urandom | 32'h1);
      host_write(s, doorbell_offset(r, 8 + $urandom_range(3, 0)), $urandom);
      host_write(r, doorbell_offset(s, 4), 32'h0000_0F00);
    end
    msix_settle("vector map");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (p != k) host_write(p, doorbell_offset(k, 3), {11'd0, 5'(8 + k), 3'd0, 5'(4 + k), 3'd0, 5'(k)});
      end
    end
    $display("doorbells checked");
  endtask

  task automatic test_msix_masking();
    int s;
    int r;
    // a masked vector holds its write in the pending bit until it is unmasked
    for (int n = 0; n < 8; n++) begin
      pick_pair(s, r);
      host_write(r, 16'h300C + 16'(16 * s), 32'h1);
      host_write(s, doorbell_offset(r, 0), 32'h8000_0000);
      host_write(s, doorbell_offset(r, 0), 32'h4000_0000);
      repeat (10) @(posedge clk);
      host_read(r, 16'h3800);
      host_read(r, 16'h3804);
      host_read(r, 16'h300C + 16'(16 * s));
      host_write(r, 16'h300C + 16'(16 * s), 32'h0);
      host_read(r, 16'h3800);
      host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
    end
    msix_settle("vector mask");

    // the function mask holds every vector of the host
    for (int n = 0; n < 4; n++) begin
      pick_pair(s, r);
      set_msix_control(r, 1'b1, 1'b1);
      host_write(s, doorbell_offset(r, 0), 32'h1);
      host_write(s, doorbell_offset(r, 8), $urandom);
      host_write(r, doorbell_offset(s, 4), 32'h0000_0100);
      repeat (10) @(posedge clk);
      host_read(r, 16'h3800);
      host_read(s, 16'h3800);
      set_msix_control(r, 1'b1, 1'b0);
      host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
    end
    msix_settle("function mask");

    // nothing is raised while msix is disabled
    for (int n = 0; n < 4; n++) begin
      pick_pair(s, r);
      set_msix_control(r, 1'b0, 1'b0);
      host_write(s, doorbell_offset(r, 0), 32'h2);
      repeat (10) @(posedge clk);
      host_read(r, 16'h3800);
      set_msix_control(r, 1'b1, 1'b0);
      host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
    end
    msix_settle("msix disabled");

    // with the slots of a host used up, writes wait and none is lost
    pick_pair(s, r);
    host_write(r, doorbell_offset(s, 2), 32'h0);
    credits_held[r] = 1'b1;
    for (int v = 0; v < 10; v++) begin
      host_write(r, doorbell_offset(s, 3), {11'd0, 5'(8 + s), 3'd0, 5'(4 + s), 3'd0, 5'(16 + v)});
      host_write(s, doorbell_offset(r, 0), 32'h1);
    end
    repeat (20) @(posedge clk);
    if (slots_used[r] != MSIX_SLOTS)
      fail($sformatf("port %0d: %0d interrupt writes with no slot returned", r, slots_used[r]));
    credits_held[r] = 1'b0;
    host_write(r, doorbell_offset(s, 3), {11'd0, 5'(8 + s), 3'd0, 5'(4 + s), 3'd0, 5'(s)});
    host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
    msix_settle("slots");
    $display("msix masking checked");
  endtask

  // many vectors of one host pending at once, held by the function mask or by the slots
  task automatic test_msix_order();
    int s;
    int r;
    for (int n = 0; n < 12; n++) begin
      int masked = $urandom_range(31, 0);
      int rewritten = $urandom_range(31, 0);
      bit by_slots = n % 2 == 1;
      pick_pair(s, r);
      host_write(r, doorbell_offset(s, 2), 32'h0);
      host_write(r, 16'h300C + 16'(16 * masked), 32'h1);
      if (by_slots) credits_held[r] = 1'b1;
      else set_msix_control(r, 1'b1, 1'b1);

      // a vector may be raised twice and then leaves once
      for (int k = 0; k < 14; k++) begin
        host_write(r, doorbell_offset(s, 3), {11'd0, 5'(8 + s), 3'd0, 5'(4 + s), 3'd0,
                                              5'($urandom_range(31, 0))});
        host_write(s, doorbell_offset(r, 0), 32'h1);
      end

      // a pending entry sends the address and data it holds when it leaves
      host_access(r, 1'b1, 16'h3000 + 16'(16 * rewritten), 1'b1, 4'hF, 4'hF,
                  {$urandom, $urandom} & ~64'h3);
      host_write(r, 16'h3008 + 16'(16 * rewritten), m_msix_data[r][rewritten] ^ 32'h00FF_0000);
      repeat (10) @(posedge clk);
      host_read(r, 16'h3800);

      if (by_slots) credits_held[r] = 1'b0;
      else set_msix_control(r, 1'b1, 1'b0);
      msix_settle("msix order");
      host_write(r, 16'h300C + 16'(16 * masked), 32'h0);
      msix_settle("msix order unmask");
      host_write(r, doorbell_offset(s, 3), {11'd0, 5'(8 + s), 3'd0, 5'(4 + s), 3'd0, 5'(s)});
      host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
    end
    $display("msix order checked");
  endtask

  task automatic test_messages_and_scratchpads();
    int s;
    int r;
    for (int n = 0; n < 16; n++) begin
      int j = $urandom_range(3, 0);
      pick_pair(s, r);
      host_write(s, doorbell_offset(r, 8 + j), $urandom);
      host_read(r, doorbell_offset(s, 4));
      host_read(s, doorbell_offset(r, 4));
      host_read(r, doorbell_offset(s, 12 + j));
      // a second write to a full message is ignored
      host_write(s, doorbell_offset(r, 8 + j), $urandom);
      host_read(r, doorbell_offset(s, 12 + j));
      host_read(s, doorbell_offset(r, 8 + j));
      // the writer cannot acknowledge its own message
      host_write(s, doorbell_offset(r, 4), 32'h0000_0F0F);
      host_access(r, 1'b1, doorbell_offset(s, 4), 1'b0, 4'($urandom_range(15, 0)), 4'h0, {
                  32'h0, 32'h0000_0F00});
      host_read(s, doorbell_offset(r, 4));
      host_write(r, doorbell_offset(s, 12 + j), $urandom);
      host_read(r, doorbell_offset(s, 12 + j));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (p != k) host_write(p, doorbell_offset(k, 4), 32'h0000_0F00);
      end
    end
    msix_settle("messages");

    for (int n = 0; n < 40; n++) begin
      int i = $urandom_range(7, 0);
      pick_pair(s, r);
      host_access(s, 1'b1, doorbell_offset(r, 16 + i), $urandom_range(1, 0), 4'($urandom), 4'($urandom),
                  {$urandom, $urandom});
      host_access(r, 1'b0, doorbell_offset(s, 16 + i), $urandom_range(1, 0), 4'hF, 4'hF, 64'h0);
      mgmt_check_read(20'h10000 * (s + 1) + 20'(doorbell_offset(r, 16 + i)));
    end

    // a host has no block of its own
    for (int p = 0; p < NUM_PORTS; p++) begin
      host_write(p, doorbell_offset(p, 16), $urandom);
      host_read(p, doorbell_offset(p, 0));
      mgmt_check_read(20'h10000 * (p + 1) + 20'(doorbell_offset(p, 1)));
    end
    $display("messages and scratchpads checked");
  endtask

  // two hosts, or a host and management, on one doorbell, message or scratchpad at once
  task automatic test_races();
    int s;
    int r;
    int access;
    bit [31:0] unused;
    for (int n = 0; n < 20; n++) begin
      bit [31:0] set_bits = $urandom;
      bit [31:0] clear_bits = $urandom;
      bit [31:0] old_bits;
      bit [31:0] after;
      pick_pair(s, r);
      old_bits = m_bell[r][s];
      access = begin_msix_access();
      if ((set_bits & ~m_bell_mask[r][s]) != 0) model_raise(r, m_vector_map[r][s][4:0]);
      fork
        host_raw(s, 1'b1, doorbell_offset(r, 0), set_bits, unused);
        host_raw(r, 1'b1, doorbell_offset(s, 1), clear_bits, unused);
      join
      msix_raw_settle(access);
      host_raw(r, 1'b0, doorbell_offset(s, 1), 32'h0, after);
      if (after !== ((old_bits | set_bits) & ~clear_bits) && after !== ((old_bits & ~clear_bits) | set_bits))
        fail($sformatf("doorbell %0d to %0d: %08h after set %08h and clear %08h from %08h", s, r, after,
                       set_bits, clear_bits, old_bits));
      m_bell[r][s] = after;
    end
    msix_settle("doorbell race");

    for (int n = 0; n < 20; n++) begin
      int j = $urandom_range(3, 0);
      bit [31:0] first = $urandom;
      bit [31:0] second = $urandom;
      bit [31:0] status;
      bit [31:0] data;
      pick_pair(s, r);
      if (!m_full[s][r][j]) host_write(s, doorbell_offset(r, 8 + j), first);
      first = m_message[s][r][j];
      // both orders tell the writer that the message is empty, and the one with the acknowledge
      // first also raises the reader's message vector, taken back below if the write was ignored
      access = begin_msix_access();
      model_raise(s, m_vector_map[s][r][20:16]);
      model_raise(r, m_vector_map[r][s][12:8]);
      fork
        host_raw(s, 1'b1, doorbell_offset(r, 8 + j), second, unused);
        host_raw(r, 1'b1, doorbell_offset(s, 4), 32'(1 << (8 + j)), unused);
      join
      host_raw(s, 1'b0, doorbell_offset(r, 4), 32'h0, status);
      host_raw(r, 1'b0, doorbell_offset(s, 12 + j), 32'h0, data);
      if (status[j]) begin
        if (data !== second) fail($sformatf("message %0d to %0d: %08h after its acknowledge", s, r, data));
        m_message[s][r][j] = second;
      end else begin
        if (data !== first) fail($sformatf("message %0d to %0d: full write changed it to %08h", s, r, data));
        m_pending[r][m_vector_map[r][s][12:8]] = 1'b0;
      end
      end_msix_access(access);
      m_full[s][r][j] = status[j];
      host_read(s, doorbell_offset(r, 4));
    end
    msix_settle("message race");

    for (int n = 0; n < 20; n++) begin
      int i = $urandom_range(7, 0);
      bit [31:0] value[3];
      bit [31:0] after;
      bit [1:0] resp;
      for (int w = 0; w < 3; w++) value[w] = $urandom;
      pick_pair(s, r);
      fork
        host_raw(s, 1'b1, doorbell_offset(r, 16 + i), value[0], unused);
        host_raw(r, 1'b1, doorbell_offset(s, 16 + i), value[1], unused);
        axi_write(20'h10000 * (r + 1) + 20'(doorbell_offset(s, 16 + i)), value[2], 4'hF, resp);
      join
      host_raw(s, 1'b0, doorbell_offset(r, 16 + i), 32'h0, after);
      if (!(after inside {value[0], value[1], value[2]}))
        fail($sformatf("scratchpad %0d/%0d: %08h after three writes", s, r, after));
      m_scratchpad[s < r ? s : r][s < r ? r : s][i] = after;
    end

    // two senders ring one receiver in the same cycle
    for (int n = 0; n < 12; n++) begin
      int other;
      bit [31:0] bits[2];
      pick_pair(s, r);
      other = (r + 1 + ((s - r + NUM_PORTS - 1) % (NUM_PORTS - 1) + 1) % (NUM_PORTS - 1)) % NUM_PORTS;
      if (other == r || other == s) other = (s + 2) % NUM_PORTS == r ? (s + 3) % NUM_PORTS : (s + 2) % NUM_PORTS;
      bits[0] = $urandom | 32'h1;
      bits[1] = $urandom | 32'h1;
      access = begin_msix_access();
      if ((bits[0] & ~m_bell_mask[r][s]) != 0) model_raise(r, m_vector_map[r][s][4:0]);
      if ((bits[1] & ~m_bell_mask[r][other]) != 0) model_raise(r, m_vector_map[r][other][4:0]);
      fork
        host_raw(s, 1'b1, doorbell_offset(r, 0), bits[0], unused);
        host_raw(other, 1'b1, doorbell_offset(r, 0), bits[1], unused);
      join
      msix_raw_settle(access);
      m_bell[r][s] |= bits[0];
      m_bell[r][other] |= bits[1];
      host_read(r, doorbell_offset(s, 1));
      host_read(r, doorbell_offset(other, 1));
      host_write(r, doorbell_offset(s, 1), 32'hFFFF_FFFF);
      host_write(r, doorbell_offset(other, 1), 32'hFFFF_FFFF);
    end
    msix_settle("two senders");
    $display("races checked");
  endtask

  // statistics unit stand-in: answers three cycles after the request, and a low word read
  // latches the high word for its reader
  typedef struct {
    longint unsigned due;
    bit [31:0] data;
  } stats_answer_t;

  bit [15:0] stats_latch[8];
  stats_answer_t stats_answers[$];

  always @(posedge clk) begin
    stats_regs_rd_valid <= 1'b0;
    if (rst_n && regs_stats_rd_valid) begin
      stats_answer_t answer;
      bit [47:0] value;
      value = m_stats[regs_stats_rd_req.source][regs_stats_rd_req.dest][regs_stats_rd_req.counter];
      answer.due = cycle + 2;
      if (!regs_stats_rd_req.high) begin
        answer.data = value[31:0];
        stats_latch[regs_stats_rd_req.reader] = value[47:32];
      end else begin
        answer.data = {16'd0, stats_latch[regs_stats_rd_req.reader]};
      end
      if (regs_stats_rd_req.reader != 3'(MGMT)) fail("statistics read for a host");
      stats_answers.push_back(answer);
    end
    if (stats_answers.size() > 0 && stats_answers[0].due <= cycle) begin
      stats_regs_rd_valid <= 1'b1;
      stats_regs_rd_data <= stats_answers.pop_front().data;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && regs_ctn_release[p]) release_seen[p]++;
    end
  end

  task automatic check_releases(string where);
    repeat (4) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (release_seen[p] != m_release_expected[p])
        fail($sformatf("%s: port %0d released %0d times, expected %0d", where, p, release_seen[p],
                       m_release_expected[p]));
    end
  endtask

  task automatic test_contain_and_stats();
    // status, release and drop counters of every port
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [19:0] block = 20'h00100 + 20'(128 * p);
      ctn_regs_status[p] = kntb_ctn_status_t'($urandom);
      repeat (3) @(posedge clk);
      mgmt_check_read(block + 20'h70);
      ctn_regs_status[p].fenced = 1'b0;
      mgmt_write(block + 20'h70, $urandom, 4'hF);
      mgmt_check_read(block + 20'h70);
      mgmt_write(block + 20'h74, 32'h1, 4'hF);
      mgmt_write(block + 20'h74, 32'hFFFF_FFFE, 4'hF);
      mgmt_write(block + 20'h74, 32'h1, 4'hE);
      mgmt_check_read(block + 20'h74);
      mgmt_write(block + 20'h74, 32'h0000_0001, 4'h1);
    end
    check_releases("release");
    inject_errors(30);
    check_error_state();
    for (int p = 0; p < NUM_PORTS; p++) begin
      mgmt_write(20'h00178 + 20'(128 * p), 32'h0, 4'h0);
      mgmt_write(20'h0017C + 20'(128 * p), 32'h0, 4'h0);
    end
    inject_errors(5);
    check_error_state();
    $display("containment registers checked");

    // every pair counter, low word then high word
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        for (int c = 0; c < 4; c++) begin
          bit [19:0] addr = 20'h02000 + 20'(128 * s) + 20'(32 * d) + 20'(8 * c);
          mgmt_check_read(addr);
          mgmt_check_read(addr + 20'h4);
        end
      end
    end

    // the high word is the one latched by the low word read, even when the counter has moved on
    for (int n = 0; n < 24; n++) begin
      int s = $urandom_range(3, 0);
      int d = $urandom_range(3, 0);
      int c = $urandom_range(2, 0);
      bit [19:0] addr = 20'h02000 + 20'(128 * s) + 20'(32 * d) + 20'(8 * c);
      mgmt_check_read(addr);
      m_stats[s][d][c] = m_stats[s][d][c] + {$urandom_range(7, 1), 32'h0} + 48'($urandom);
      if ($urandom_range(1, 0) == 0) mgmt_write(addr + 20'h4, $urandom, 4'hF);
      if ($urandom_range(1, 0) == 0) mgmt_check_read(20'h00024);
      mgmt_check_read(addr + 20'h4);
    end
    $display("statistics checked");
  endtask

  // host access of a fenced port: not executed, not logged, a read answered with zero for the local unit,
  // and a write into the lookup page still releases the ingress hold
  task automatic host_dropped(input int p, input bit write, input bit [15:0] off, input bit two_dw,
                              input bit [63:0] data);
    kntb_bar0_req_t request;
    int commit_seen;
    request.write = write;
    request.offset = off[15:2];
    request.two_dw = two_dw;
    request.first_be = 4'hF;
    request.last_be = two_dw ? 4'hF : 4'h0;
    request.data = data;
    send_request(p, request);
    // a dropped read is counted by the local unit with the completion it drops
    if (write) m_bar0_drops[p] = m_bar0_drops[p] == 32'hFFFF ? 32'hFFFF : m_bar0_drops[p] + 1;
    if (write) begin
      commit_seen = 0;
      repeat (24) begin
        @(posedge clk);
        if (regs_ing_lookup_commit[p]) commit_seen++;
        if (regs_ing_seg_wr[p].valid) fail($sformatf("port %0d: dropped write reached a segment", p));
      end
      if (commit_seen != int'(off[15:12] == 1))
        fail($sformatf("port %0d dropped write %04h: %0d commit pulses", p, off, commit_seen));
    end else begin
      do @(posedge clk); while (!regs_local_rsp_valid[p]);
      if (regs_local_rsp[p].data !== 64'h0)
        fail($sformatf("port %0d dropped read %04h: data %016h", p, off, regs_local_rsp[p].data));
    end
  endtask

  task automatic check_status_block(string where);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int word = 0; word < 16; word++) mgmt_check_read(20'h03000 + 20'(64 * p) + 20'(4 * word));
    end
  endtask

  int inject_seen[NUM_PORTS];
  kntb_ecc_inject_t inject_last[NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && regs_cbuf_ecc_inject[p].valid) begin
        inject_seen[p]++;
        inject_last[p] = regs_cbuf_ecc_inject[p];
      end
    end
  end

  task automatic test_status_block();
    check_status_block("reset");

    // tracker counts follow the inputs, and writes change nothing
    for (int n = 0; n < 8; n++) begin
      @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        trk_regs_allocated[p] <= 9'($urandom_range(256, 0));
        trk_regs_quarantined[p] <= 9'($urandom_range(256, 0));
      end
      repeat (3) @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        mgmt_write(20'h03000 + 20'(64 * p), $urandom, 4'hF);
        mgmt_check_read(20'h03000 + 20'(64 * p));
      end
    end

    // purge and bar0 drop pulses, cleared by any write, also in the cycle of a pulse
    fork
      for (int n = 0; n < 400; n++) begin
        @(posedge clk);
        for (int p = 0; p < NUM_PORTS; p++) begin
          bit read_drop = $urandom_range(1, 0);
          bit write_drop = $urandom_range(2, 0) == 0;
          bit bar0_drop = $urandom_range(2, 0) == 0;
          bit walk_drop = $urandom_range(2, 0) == 0;
          bit ingress_drop = $urandom_range(2, 0) == 0;
          bit [NUM_SLOTS-1:0] stop_drop = NUM_SLOTS'($urandom_range(3, 0));
          bit [NUM_SLOTS-1:0] stop_write_drop = NUM_SLOTS'($urandom_range(3, 0)) & ~stop_drop;
          local_regs_read_drop[p] <= read_drop;
          egr_regs_read_drop[p] <= stop_drop;
          egr_regs_msix_drop[p] <= stop_write_drop;
          msix_regs_write_drop[p] <= write_drop;
          local_regs_bar0_drop[p] <= bar0_drop;
          cbuf_regs_bar0_drop[p] <= walk_drop;
          ing_regs_drops[p].bar0 <= ingress_drop;
          m_read_drops[p] += 32'(read_drop) + 32'($countones(stop_drop));
          m_msix_drops[p] += 32'(write_drop) + 32'($countones(stop_write_drop));
          m_bar0_drops[p] += 32'(bar0_drop) + 32'(walk_drop) + 32'(ingress_drop);
        end
      end
      begin
        // writes land while pulses run, so a read may trail the model by the pulses in flight
        repeat (100) @(posedge clk);
        mgmt_write(20'h03004 + 20'(64 * 1), 32'h0, 4'h0);
        mgmt_write(20'h03008 + 20'(64 * 2), 32'h0, 4'h1);
      end
    join
    @(posedge clk);
    local_regs_read_drop <= '0;
    msix_regs_write_drop <= '0;
    local_regs_bar0_drop <= '0;
    cbuf_regs_bar0_drop <= '0;
    ing_regs_drops <= '0;
    egr_regs_read_drop <= '0;
    egr_regs_msix_drop <= '0;
    repeat (4) @(posedge clk);
    // the model cleared at the write, and the pulses that passed the input flop after it are counted
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [31:0] data;
      bit [1:0] resp;
      axi_read(20'h03004 + 20'(64 * p), data, resp);
      if (p != 1 && data !== {m_read_drops[p][15:0], m_msix_drops[p][15:0]})
        fail($sformatf("port %0d purge drops %08h", p, data));
      if (p == 1 && (data[15:0] > m_msix_drops[p][15:0] || data[31:16] > m_read_drops[p][15:0]
          || data[31:16] == 0))
        fail($sformatf("port %0d purge drops %08h after a clear", p, data));
      axi_read(20'h03008 + 20'(64 * p), data, resp);
      if (p != 2 && data !== m_bar0_drops[p]) fail($sformatf("port %0d bar0 drops %08h", p, data));
      if (p == 2 && (data > m_bar0_drops[p] || data == 0))
        fail($sformatf("port %0d bar0 drops %08h after a clear", p, data));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      mgmt_write(20'h03004 + 20'(64 * p), $urandom, 4'hF);
      mgmt_write(20'h03008 + 20'(64 * p), $urandom, 4'hF);
    end
    check_status_block("drop counters cleared");

    // saturation at 0xFFFF
    @(posedge clk);
    local_regs_read_drop[3] <= 1'b1;
    msix_regs_write_drop[3] <= 1'b1;
    egr_regs_msix_drop[3] <= '1;
    local_regs_bar0_drop[3] <= 1'b1;
    repeat (16'hFFFF + 40) @(posedge clk);
    local_regs_read_drop <= '0;
    msix_regs_write_drop <= '0;
    egr_regs_msix_drop <= '0;
    local_regs_bar0_drop <= '0;
    m_read_drops[3] = 32'hFFFF;
    m_msix_drops[3] = 32'hFFFF;
    m_bar0_drops[3] = 32'hFFFF;
    repeat (4) @(posedge clk);
    check_status_block("saturated");
    mgmt_write(20'h03004 + 20'(64 * 3), 32'h0, 4'hF);
    mgmt_write(20'h03008 + 20'(64 * 3), 32'h0, 4'hF);

    // host accesses of a fenced port are dropped and counted; drops of the local unit, walk and ingress add three
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [1:0] resp;
      bit [15:0] spad = doorbell_offset((p + 1) % NUM_PORTS, 0) + 16'h40;
      host_write(p, spad, 32'h1234_5678 + p);
      host_read(p, spad);
      ctn_regs_status[p].fenced = 1'b1;
      repeat (3) @(posedge clk);
      host_dropped(p, 1'b1, spad, 1'b0, {32'h0, 32'hDEAD_0000 + p});
      host_dropped(p, 1'b1, 16'h1904, 1'b0, {32'h0, $urandom});
      host_dropped(p, 1'b1, 16'h9000, 1'b0, {32'h0, $urandom});
      host_dropped(p, 1'b0, spad, 1'b1, 64'h0);
      host_dropped(p, 1'b0, 16'h1000, 1'b0, 64'h0);
      fork
        host_dropped(p, 1'b0, 16'h0000, 1'b0, 64'h0);
        begin
          repeat ($urandom_range(4, 1)) @(posedge clk);
          local_regs_bar0_drop[p] <= 1'b1;
          cbuf_regs_bar0_drop[p] <= 1'b1;
          ing_regs_drops[p].bar0 <= 1'b1;
          m_bar0_drops[p] += 3;
          @(posedge clk);
          local_regs_bar0_drop[p] <= 1'b0;
          cbuf_regs_bar0_drop[p] <= 1'b0;
          ing_regs_drops[p].bar0 <= 1'b0;
        end
      join
      // a dropped write meets drops of the other three sources, which are held long enough to cover it
      fork
        host_dropped(p, 1'b1, 16'h9004, 1'b0, {32'h0, $urandom});
        begin
          local_regs_bar0_drop[p] <= 1'b1;
          cbuf_regs_bar0_drop[p] <= 1'b1;
          ing_regs_drops[p].bar0 <= 1'b1;
          m_bar0_drops[p] += 3 * 16;
          repeat (16) @(posedge clk);
          local_regs_bar0_drop[p] <= 1'b0;
          cbuf_regs_bar0_drop[p] <= 1'b0;
          ing_regs_drops[p].bar0 <= 1'b0;
        end
      join
      repeat (4) @(posedge clk);
      mgmt_check_read(20'h03008 + 20'(64 * p));
      mgmt_check_read(20'h10000 * (p + 1) + 20'(spad));
      mgmt_check_read(20'h10000 * (p + 1) + 20'h1904);
      check_error_state();
      ctn_regs_status[p].fenced = 1'b0;
      repeat (3) @(posedge clk);
      host_write(p, spad, 32'h8765_4321 + p);
      host_read(p, spad);
      mgmt_check_read(20'h03008 + 20'(64 * p));
    end

    // error injection: one request per arm, writes ignored while armed, the done pulse clears ARM
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [31:0] value = {1'b0, 1'b1, 4'hF, 10'($urandom), 6'h3F, 10'($urandom)};
      mgmt_write(20'h0300C + 20'(64 * p), value, 4'h7);
      mgmt_check_read(20'h0300C + 20'(64 * p));
      mgmt_write(20'h0300C + 20'(64 * p), 32'h8000_0000 | 32'($urandom_range(575, 0)), 4'h9);
      mgmt_check_read(20'h0300C + 20'(64 * p));
      mgmt_write(20'h0300C + 20'(64 * p), $urandom, 4'hF);
      mgmt_check_read(20'h0300C + 20'(64 * p));
      if (inject_seen[p] != 1) fail($sformatf("port %0d: %0d injection requests", p, inject_seen[p]));
      if (inject_last[p] !== kntb_ecc_inject_t'{valid: 1'b1, two: m_inject[p][30],
          bit_b: m_inject[p][25:16], bit_a: m_inject[p][9:0]})
        fail($sformatf("port %0d: injection request %p", p, inject_last[p]));
      @(posedge clk);
      cbuf_regs_ecc_inject_done[p] <= 1'b1;
      @(posedge clk);
      cbuf_regs_ecc_inject_done[p] <= 1'b0;
      m_inject[p][31] = 1'b0;
      repeat (2) @(posedge clk);
      mgmt_check_read(20'h0300C + 20'(64 * p));
      mgmt_write(20'h0300C + 20'(64 * p), 32'h4000_0000, 4'h8);
      mgmt_check_read(20'h0300C + 20'(64 * p));
      if (inject_seen[p] != 1) fail($sformatf("port %0d: injection without ARM", p));
    end
    check_status_block("injection");
    // the split-read pool is held at 172, also through a partial write
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [19:0] pool = 20'h0012C + 20'(128 * p);
      mgmt_write(pool, 32'h3FF, 4'hF);
      mgmt_check_read(pool);
      mgmt_write(pool, 32'd172, 4'hF);
      mgmt_check_read(pool);
      mgmt_write(pool, 32'd173, 4'hF);
      mgmt_check_read(pool);
      mgmt_write(pool, 32'h0000_0300, 4'h2);
      mgmt_check_read(pool);
      mgmt_write(pool, 32'd171, 4'h1);
      mgmt_check_read(pool);
      if (regs_cfg.port[p].split_pool !== 10'(m_block[p][11]))
        fail($sformatf("port %0d: split pool %0d", p, regs_cfg.port[p].split_pool));
      mgmt_write(pool, 32'd0, 4'hF);
    end
    $display("port status block checked");
  endtask

  initial begin
    bit [31:0] data;
    bit [ 1:0] resp;
    errors = 0;
    rst_n = 1'b0;
    mgmt_ntb_awvalid = 1'b0;
    mgmt_ntb_awaddr = '0;
    mgmt_ntb_awprot = '0;
    mgmt_ntb_wvalid = 1'b0;
    mgmt_ntb_wdata = '0;
    mgmt_ntb_wstrb = '0;
    mgmt_ntb_bready = 1'b0;
    mgmt_ntb_arvalid = 1'b0;
    mgmt_ntb_araddr = '0;
    mgmt_ntb_arprot = '0;
    mgmt_ntb_rready = 1'b0;
    local_regs_req_valid = '0;
    local_regs_req = '0;
    ing_regs_err = '0;
    cbuf_regs_err = '0;
    egr_regs_err = '0;
    trk_regs_err = '0;
    ctl_regs_port_cfg = '0;
    msix_regs_credit = '0;
    ing_regs_drops = '0;
    egr_regs_stale_drop = '0;
    ctn_regs_event = '0;
    cbuf_regs_cell_corrected = '0;
    trk_regs_allocated = '0;
    trk_regs_quarantined = '0;
    local_regs_read_drop = '0;
    egr_regs_read_drop = '0;
    egr_regs_msix_drop = '0;
    msix_regs_write_drop = '0;
    local_regs_bar0_drop = '0;
    cbuf_regs_bar0_drop = '0;
    cbuf_regs_ecc_inject_done = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      inject_seen[p] = 0;
      // a fenced port drops its host accesses, which the status block test covers
      ctn_regs_status[p] = kntb_ctn_status_t'($urandom);
      ctn_regs_status[p].fenced = 1'b0;
      release_seen[p] = 0;
      for (int d = 0; d < NUM_PORTS; d++) begin
        for (int c = 0; c < 3; c++) m_stats[p][d][c] = {$urandom, $urandom};
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      credits_held[p] = 1'b0;
      slots_used[p] = 0;
      regs_slots_free[p] = REGS_BAR0_SLOTS;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_seg_wr_cycle[p] = 0;
      for (int i = 0; i < BAR4_SEGMENTS; i++) seg_ram[p][i] = '0;
    end
    model_reset();

    // requests wait while in reset
    mgmt_ntb_arvalid = 1'b1;
    local_regs_req_valid = '1;
    repeat (5) @(posedge clk);
    if (ntb_mgmt_awready || ntb_mgmt_wready || ntb_mgmt_arready || regs_local_req_credit != '0)
      fail("ready while in reset");
    mgmt_ntb_arvalid = 1'b0;
    local_regs_req_valid = '0;
    @(negedge clk);
    rst_n = 1'b1;

    // reset values
    for (int a = 0; a < 16'h30; a += 4) mgmt_check_read(20'(a));
    for (int a = 16'h100; a < 16'h300; a += 4) mgmt_check_read(20'(a));
    for (int e = 0; e < 16; e++) mgmt_check_read(20'h01000 + 20'(4 * e));
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int base = 20'h10000 * (p + 1);
      for (int a = 0; a < 16'h10; a += 4) mgmt_check_read(20'(base + a));
      for (int a = 16'h1800; a < 16'h1840; a += 4) mgmt_check_read(20'(base + a));
      for (int a = 16'h2000; a < 16'h2030; a += 4) mgmt_check_read(20'(base + a));
      mgmt_check_read(20'(base + 16'h1000 + 8 * $urandom_range(255, 0)));
      mgmt_check_read(20'(base + 16'h1900 + 4 * $urandom_range(31, 0)));
    end
    check_cfg("reset");
    $display("reset values checked");

    // random management accesses
    for (int n = 0; n < RANDOM_AXI_ACCESSES; n++) begin
      automatic bit [19:0] addr = random_mgmt_addr(0);
      if ($urandom_range(1, 0) == 0) begin
        automatic bit [ 3:0] strb = $urandom_range(3, 0) == 0 ? 4'($urandom) : 4'hF;
        automatic bit [31:0] value = $urandom_range(3, 0) == 0 ? $urandom_range(40, 0) : $urandom;
        mgmt_write(addr, value, strb);
      end
      mgmt_check_read(addr);
    end
    check_cfg("random management");
    $display("random management accesses checked");

    // segment entries through a port view, both halves
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int i = $urandom_range(255, 0);
      mgmt_write(20'h10000 * (p + 1) + 20'h1000 + 20'(8 * i), $urandom, 4'hF);
      mgmt_write(20'h10000 * (p + 1) + 20'h1004 + 20'(8 * i), $urandom, 4'hF);
      mgmt_check_read(20'h10000 * (p + 1) + 20'h1000 + 20'(8 * i));
      mgmt_check_read(20'h10000 * (p + 1) + 20'h1004 + 20'(8 * i));
    end

    // clear errors logged so far
    for (int p = 0; p < NUM_PORTS; p++) mgmt_write(20'h00150 + 20'(128 * p), 32'h1, 4'hF);
    mgmt_write(20'h00020, 32'hFFFF_FFFF, 4'hF);

    // host accesses, one port at a time
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int n = 0; n < 60; n++) begin
        automatic bit [15:0] off = random_bar0_offset(1);
        automatic bit two_dw = $urandom_range(1, 0);
        host_access(p, $urandom_range(1, 0), off, two_dw, 4'($urandom_range(15, 1)),
                    4'($urandom_range(15, 1)), {$urandom, $urandom});
      end
      // two-dw segment write at the low offset commits at once
      host_access(p, 1'b1, 16'h1000 + 16'(8 * $urandom_range(255, 0)), 1'b1, 4'hF, 4'hF, {
                  $urandom, $urandom});
    end
    check_cfg("host accesses");
    check_error_state();
    $display("host accesses checked");

    // lock bits
    for (int p = 0; p < NUM_PORTS; p++) begin
      mgmt_write(20'h00148 + 20'(128 * p), 32'h3, 4'hF);
      host_access(p, 1'b1, 16'h1900 + 16'(4 * $urandom_range(31, 0)), 1'b0, 4'hF, 4'h0, {
                  32'h0, $urandom});
      host_access(p, 1'b1, 16'h2000 + 16'(4 * $urandom_range(3, 0)), 1'b0, 4'hF, 4'h0, {
                  32'h0, $urandom});
      host_access(p, 1'b1, 16'h1000 + 16'(8 * $urandom_range(255, 0)), 1'b1, 4'hF, 4'hF, {
                  $urandom, $urandom});
      host_access(p, 1'b0, 16'h0008, 1'b0, 4'hF, 4'h0, 64'h0);
      mgmt_write(20'h10000 * (p + 1) + 20'h1904, $urandom, 4'hF);
      mgmt_check_read(20'h10000 * (p + 1) + 20'h1904);
      mgmt_write(20'h00148 + 20'(128 * p), 32'h0, 4'hF);
      host_access(p, 1'b1, 16'h1904, 1'b0, 4'hF, 4'h0, {32'h0, $urandom});
      host_access(p, 1'b0, 16'h1904, 1'b0, 4'hF, 4'h0, 64'h0);
    end
    check_cfg("lock bits");
    check_error_state();
    $display("lock bits checked");

    // all five requesters at once, each on its own registers
    fork
      for (int n = 0; n < CONCURRENT_ACCESSES; n++) begin
        automatic bit [19:0] addr = random_mgmt_addr(1);
        if (addr[15:0] >= 16'h100 && ((addr[15:0] - 16'h100) % 128) >= 16'h48) addr = 20'h00010;
        if (addr[15:0] == 16'h20) addr = 20'h00024;
        if ($urandom_range(1, 0) == 0) mgmt_write(addr, $urandom, 4'hF);
        mgmt_check_read(addr);
      end
      host_stream(0);
      host_stream(1);
      host_stream(2);
      host_stream(3);
    join
    check_cfg("concurrent");
    check_error_state();
    $display("concurrent accesses checked");

    // error reports, capture, counters and interrupts
    for (int p = 0; p < NUM_PORTS; p++) mgmt_write(20'h00150 + 20'(128 * p), 32'h1, 4'hF);
    mgmt_write(20'h00020, 32'hFFFF_FFFF, 4'hF);
    mgmt_write(20'h00024, 32'h0, 4'hF);
    inject_errors(50);
    check_error_state();
    if (ntb_mgmt_irq !== 1'b0) fail("interrupt with nothing enabled");
    mgmt_write(20'h00024, 32'h0000_4000, 4'hF);
    repeat (3) @(posedge clk);
    if (ntb_mgmt_irq !== m_irq_status[14]) fail("interrupt does not follow the enabled status");
    mgmt_write(20'h00020, 32'h0000_4000, 4'hF);
    repeat (3) @(posedge clk);
    if (ntb_mgmt_irq !== 1'b0) fail("interrupt after its status was cleared");
    for (int p = 0; p < NUM_PORTS; p++) begin
      mgmt_write(20'h00150 + 20'(128 * p), 32'h1, 4'hF);
      mgmt_write(20'h01000 + 20'(64 * p) + 20'(4 * $urandom_range(12, 1)), 32'h0, 4'h0);
    end
    inject_errors(5);
    check_error_state();
    $display("error capture checked");

    // doorbells, messages, scratchpads and msix
    program_msix_tables();
    for (int p = 0; p < NUM_PORTS; p++) set_msix_control(p, 1'b1, 1'b0);
    msix_settle("msix enable");
    test_doorbells();
    test_msix_masking();
    test_msix_order();
    test_messages_and_scratchpads();
    test_races();
    test_contain_and_stats();
    test_status_block();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED (timeout)");
    $fatal(1);
  end

endmodule
