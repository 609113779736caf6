module kntb_ingress_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned RANDOM_TLPS = 400;
  localparam int unsigned MAX_IN_FLIGHT = 56;
  localparam int unsigned COMMIT_DELAY = 20;
  localparam logic [63:0] BAR0_ADDR = 64'h0000_0000_fe00_0000;
  localparam logic [63:0] BAR2_ADDR = 64'h0000_0040_0000_0000;
  localparam logic [63:0] BAR4_ADDR = 64'h0000_0080_0000_0000;
  localparam int unsigned SLOT_LOG2 = 20;
  localparam int unsigned SEG_LOG2 = 12;
  localparam logic [15:0] GOOD_ID_0 = 16'h0100;
  // byte count that marks the completion cut by the fence
  localparam logic [BC_W-1:0] CUT_BYTE_COUNT = BC_W'(4092);
  localparam logic [15:0] GOOD_ID_1 = 16'h2308;
  localparam logic [15:0] GOOD_ID_2 = 16'h2a10;
  localparam logic [15:0] BAD_ID = 16'h4000;

  class tlp_c;
    kntb_tlp_hdr_t hdr;
    kntb_bar_hit_t bar_hit;
    byte unsigned payload[];
    bit force_upper;
    bit fence_queued;
    bit partial;
    // cells written before the fence, where the cut is timed exactly
    int cut_cells = -1;
    int id;
  endclass

  typedef struct {
    bit enq;
    kntb_port_t dest;
    kntb_class_e cls;
    kntb_local_kind_e local_kind;
    logic [63:0] addr;
    logic [15:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
    bit order_free;
    bit check_stamp;
    kntb_seq_t stamp;
    bit drop;
    bit cells_only;
    int num_cells;
    bit partial;
    kntb_err_code_e err;
    bit hold;
    bit completion;
    bit malformed;
    bit behind_fence_drop;
  } expect_t;

  // a tracker operation put into the result stream
  typedef struct {
    kntb_trk_result_t result;
    int lookups_before;
    // an error completion toward an unavailable requester is dropped without an enqueue
    bit skip;
    // a link toward an unavailable requester frees the held completion
    bit freed;
  } trk_op_t;

  typedef struct {
    logic [TRK_W-1:0] entry;
    kntb_desc_idx_t desc;
    bit dropped;
    int cells;
  } held_report_t;

  typedef struct {
    bit hit;
    bit hold;
    kntb_port_t source;
    logic [15:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
    bit malformed;
  } trk_entry_t;

  logic clk;
  logic rst_n;

  logic rx_valid;
  kntb_beat_t rx_data;
  logic [NUM_SLOTS-1:0] rx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] rx_hdr;
  kntb_bar_hit_t [NUM_SLOTS-1:0] rx_bar_hit;
  kntb_port_cfg_t [NUM_PORTS-1:0] port_cfg;
  kntb_cfg_t cfg;
  kntb_fw_entry_t [FW_ENTRIES-1:0] fw_table;
  kntb_table_wr_t seg_wr;
  kntb_table_wr_t seg_wr_setup;
  kntb_table_wr_t seg_wr_commit;
  logic seg_rd_req;
  logic [SEG_W-1:0] seg_rd_index;
  logic seg_rd_valid;
  logic [63:0] seg_rd_data;
  logic lookup_commit;
  kntb_cell_ptr_t [NUM_SLOTS-1:0] alloc_ptr;
  logic [NUM_SLOTS-1:0] alloc_valid;
  logic [NUM_SLOTS-1:0] cell_wr_valid;
  kntb_beat_t [NUM_SLOTS-1:0] cell_wr_data;
  logic [NUM_SLOTS-1:0] arrival_valid;
  kntb_class_e [NUM_SLOTS-1:0] arrival_class;
  logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] arrival_data_credits;
  logic enq_valid;
  logic enq_ready;
  kntb_port_t enq_dest;
  kntb_class_e enq_class;
  kntb_desc_t enq_desc;
  logic drop_valid;
  logic drop_ready;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] drop_cells;
  logic [TLP_CELL_CNT_W-1:0] drop_num_cells;
  logic drop_cells_only;
  logic trk_lookup_valid;
  logic trk_lookup_ready;
  kntb_tlp_hdr_t trk_lookup_hdr;
  logic trk_result_valid;
  kntb_trk_result_t trk_result;
  kntb_enq_op_e enq_op;
  kntb_desc_idx_t enq_link_idx;
  kntb_desc_idx_t enq_idx;
  logic synth_ready;
  logic trk_op_credit;
  logic trk_held_valid;
  logic trk_held_dropped;
  logic [TLP_CELL_CNT_W-1:0] trk_held_cells;
  logic [TRK_W-1:0] trk_held_entry;
  kntb_desc_idx_t trk_held_desc;
  kntb_seq_t [NUM_PORTS-1:0] posted_enq_seq;
  logic contain_epoch;
  kntb_err_event_t err;
  logic fenced;
  logic [NUM_PORTS-1:0] unavail;
  logic blocked;
  kntb_ing_drops_t drops;
  logic lookup_idle;

  kntb_ingress #(
      .PORT(PORT)
  ) dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctl_ntb_rx_valid             (rx_valid),
      .ctl_ntb_rx_data              (rx_data),
      .ctl_ntb_rx_sop               (rx_sop),
      .ctl_ntb_rx_hdr               (rx_hdr),
      .ctl_ntb_rx_bar_hit           (rx_bar_hit),
      .ctl_ing_port_cfg             (port_cfg),
      .regs_ing_cfg                 (cfg),
      .regs_ing_fw_table            (fw_table),
      .regs_ing_seg_wr              (seg_wr),
      .regs_ing_seg_rd_req          (seg_rd_req),
      .regs_ing_seg_rd_index        (seg_rd_index),
      .ing_regs_seg_rd_valid        (seg_rd_valid),
      .ing_regs_seg_rd_data         (seg_rd_data),
      .regs_ing_lookup_commit       (lookup_commit),
      .cbuf_ing_cell_alloc_ptr      (alloc_ptr),
      .cbuf_ing_cell_alloc_valid    (alloc_valid),
      .ing_cbuf_cell_wr_valid       (cell_wr_valid),
      .ing_cbuf_cell_wr_data        (cell_wr_data),
      .ing_cbuf_arrival_valid       (arrival_valid),
      .ing_cbuf_arrival_class       (arrival_class),
      .ing_cbuf_arrival_data_credits(arrival_data_credits),
      .ing_cbuf_enq_valid           (enq_valid),
      .cbuf_ing_enq_ready           (enq_ready),
      .ing_cbuf_enq_dest            (enq_dest),
      .ing_cbuf_enq_class           (enq_class),
      .ing_cbuf_enq_desc            (enq_desc),
      .ing_cbuf_enq_op              (enq_op),
      .ing_cbuf_enq_link_idx        (enq_link_idx),
      .cbuf_ing_enq_idx             (enq_idx),
      .cbuf_ing_synth_ready         (synth_ready),
      .ing_cbuf_drop_valid          (drop_valid),
      .cbuf_ing_drop_ready          (drop_ready),
      .ing_cbuf_drop_cells          (drop_cells),
      .ing_cbuf_drop_num_cells      (drop_num_cells),
      .ing_cbuf_drop_cells_only     (drop_cells_only),
      .ing_trk_lookup_valid         (trk_lookup_valid),
      .trk_ing_lookup_ready         (trk_lookup_ready),
      .ing_trk_lookup_hdr           (trk_lookup_hdr),
      .trk_ing_result_valid         (trk_result_valid),
      .trk_ing_result               (trk_result),
      .ctn_ing_fenced               (fenced),
      .ctn_ing_unavail              (unavail),
      .ctn_ing_blocked              (blocked),
      .ing_regs_drops               (drops),
      .ing_trk_op_credit            (trk_op_credit),
      .ing_trk_held_valid           (trk_held_valid),
      .ing_trk_held_dropped         (trk_held_dropped),
      .ing_trk_held_cells           (trk_held_cells),
      .ing_trk_held_entry           (trk_held_entry),
      .ing_trk_held_desc            (trk_held_desc),
      .ing_trk_lookup_idle          (lookup_idle),
      .ing_egr_posted_enq_seq       (posted_enq_seq),
      .ing_egr_contain_epoch        (contain_epoch),
      .ing_regs_err                 (err)
  );

  assign seg_wr = seg_wr_commit.valid ? seg_wr_commit : seg_wr_setup;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int enq_count = 0;
  int drop_count = 0;

  // containment state as the model sees it, changed only while the lookup is empty
  logic [NUM_PORTS-1:0] model_unavail = '0;
  bit model_blocked = 0;
  int expected_fence_drops = 0;
  // destinations of posted writes that the current fence dropped
  bit model_fence_write[NUM_PORTS] = '{default: 0};
  int flagged_enqueues = 0;
  int expected_block_drops = 0;
  int observed_fence_drops = 0;
  int observed_block_drops = 0;
  bit hold_ready = 0;

  // reference state
  trk_op_t ops_expected[$];
  int ops_before_lookup[$];
  held_report_t held_expected[$];
  int trk_credits = 4;
  int trk_ops_injected = 0;
  int trk_ops_done = 0;
  int lookups_pushed = 0;
  int lookups_finished = 0;
  int synth_ops = 0;
  int hold_ops = 0;
  int held_drops = 0;
  int malformed_enqueues = 0;
  bit inject_ops = 1;
  bit inject_hold = 0;
  int forced_synth = -1;
  int forced_link = -1;
  int freed_links = 0;
  int skipped_ops = 0;
  int trk_ops_credited = 0;
  tlp_c sent[$];
  tlp_c pending[$];
  expect_t current_expect;
  bit current_valid = 0;
  bit current_enq_seen;
  bit current_drop_seen;
  tlp_c current_tlp;
  int arrival_index = 0;
  kntb_err_code_e expected_errors[$];
  kntb_err_code_e observed_errors[$];
  logic [63:0] segment_model[BAR4_SEGMENTS];
  trk_entry_t trk_table[int];
  kntb_seq_t model_seq[NUM_PORTS];
  kntb_seq_t model_last[NUM_PORTS][int];
  kntb_beat_t cell_store[NUM_CELLS];
  bit cell_live[NUM_CELLS];
  int free_cells[$];
  int in_flight = 0;
  int hold_tlp_id = -1;
  bit hold_window = 0;
  int commit_countdown = -1;
  int commit_segment = -1;
  logic [63:0] commit_entry;

  // receive-credit account of the port, fed as the cell buffer feeds it
  typedef struct {
    kntb_class_e credit_class;
    kntb_class_e queue_class;
    kntb_port_t dest;
    int cells;
    int cycle;
  } queued_desc_t;

  int bank_free[NUM_BANKS] = '{default: NUM_CELLS / NUM_BANKS};
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count;
  logic credit_fenced_q;
  logic credit_fenced_prev_q;
  logic credit_enable;
  logic credit_restart;
  logic enq_header_end;
  logic header_drop_fire;
  logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0] release_valid;
  logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0] release_desc;
  kntb_class_e [kntb_cellbuf_pkg::FREE_SOURCES-1:0] release_credit_class;
  logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_cells;
  kntb_port_t [kntb_cellbuf_pkg::FREE_SOURCES-1:0] release_dest;
  kntb_class_e [kntb_cellbuf_pkg::FREE_SOURCES-1:0] release_queue_class;
  kntb_credit_inc_t [NUM_CLASSES-1:0] rx_credit;
  kntb_cellbuf_pkg::count_t committed_cells;
  kntb_cellbuf_pkg::count_t committed_headers;
  logic [kntb_cellbuf_pkg::COUNT_W-1:0] headers_in_flight;
  logic pool_overcommitted;
  queued_desc_t queued_descs[$];
  int credit_cycle = 0;
  // credits granted since reset or since the last release from a fence
  int granted_hdr[NUM_CLASSES] = '{default: 0};
  int granted_data[NUM_CLASSES] = '{default: 0};
  int reset_hdr[NUM_CLASSES];
  int reset_data[NUM_CLASSES];
  // the driver raises the fence with the beat of this number
  int cut_at_beat = -1;
  // completions received whole, each of which the tracker must see
  int expected_lookups = 0;
  int idle_checks = 0;

  function automatic int bank_of(int ptr);
    return int'(kntb_cell_ptr_t'(ptr) >> ROW_W);
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  task automatic check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // containment outcome on top of the translation model
  function automatic expect_t predict(tlp_c t);
    expect_t e;
    kntb_class_e cls;
    bit completion;
    e = predict_lookup(t);
    cls = tlp_class(t.hdr.tlp_type);
    completion = (t.hdr.tlp_type == TLP_CPL || t.hdr.tlp_type == TLP_CPLD) &&
        t.payload.size() <= MAX_PAYLOAD_BYTES;
    if (t.partial || (t.fence_queued && (!completion || e.err == ERR_UNEXPECTED))) begin
      if (!t.partial && e.enq && e.local_kind == LOCAL_NONE && t.hdr.tlp_type == TLP_MWR) begin
        model_fence_write[e.dest] = 1;
      end
      e.enq = 0;
      e.drop = 1;
      e.cells_only = 0;
      e.err = ERR_NONE;
      e.partial = t.partial;
      // only a completion received whole is looked up
      e.completion = e.completion && !t.partial;
      expected_fence_drops++;
    end else if (model_blocked && cls == CLS_NP && !completion) begin
      e.enq = 0;
      e.drop = 1;
      e.cells_only = 0;
      e.err = ERR_NONE;
      expected_block_drops++;
    end else if (e.enq && e.local_kind == LOCAL_NONE && model_unavail[e.dest]) begin
      e.err = ERR_UNAVAILABLE;
      e.check_stamp = 0;
      e.order_free = 0;
      if (cls == CLS_NP) begin
        e.dest = PORT;
        e.cls = LOCAL_QUEUE_CLASS;
        e.local_kind = LOCAL_REJECT_CA;
        e.addr = t.hdr.addr;
        e.drop = e.num_cells != 0;
        e.cells_only = 1;
      end else begin
        e.enq = 0;
        e.drop = 1;
        e.cells_only = 0;
      end
    end
    return e;
  endfunction

  // completions that the fence lets through are flagged behind a dropped write toward their requester
  function automatic expect_t predict_flag(tlp_c t);
    expect_t e;
    e = predict(t);
    e.behind_fence_drop = t.fence_queued && e.enq && e.completion && !t.hdr.attr.ro &&
        model_fence_write[e.dest];
    return e;
  endfunction

  // independent translation model
  function automatic expect_t predict_lookup(tlp_c t);
    expect_t e;
    kntb_tlp_hdr_t h;
    kntb_class_e cls;
    longint unsigned span;
    longint unsigned last;
    bit is_mem;
    h = t.hdr;
    e = '{
        enq: 0,
        dest: '0,
        cls: CLS_P,
        local_kind: LOCAL_NONE,
        addr: '0,
        requester_id: '0,
        tag: '0,
        byte_count: '0,
        lower_addr: '0,
        order_free: 0,
        check_stamp: 0,
        stamp: '0,
        drop: 0,
        cells_only: 0,
        num_cells: 0,
        partial: 0,
        err: ERR_NONE,
        hold: 0,
        completion: 0,
        malformed: 0,
        behind_fence_drop: 0
    };
    e.dest = PORT;
    e.cls = LOCAL_QUEUE_CLASS;
    e.local_kind = LOCAL_NONE;
    e.addr = h.addr;
    e.requester_id = h.requester_id;
    e.tag = h.tag;
    e.byte_count = h.byte_count;
    e.lower_addr = h.lower_addr;
    e.num_cells = (t.payload.size() + 63) / 64;
    cls = tlp_class(h.tlp_type);
    is_mem = h.tlp_type == TLP_MRD || h.tlp_type == TLP_MWR;
    span = ((h.length == 0) ? 1024 : h.length) * 4;
    last = (h.addr & ~64'd3) + span - 1;

    // oversized payload: the first cells are kept and freed by the drop
    if (t.payload.size() > MAX_PAYLOAD_BYTES) begin
      e.drop = 1;
      e.num_cells = MAX_TLP_CELLS;
      e.err = ERR_MALFORMED;
      return e;
    end

    if (h.tlp_type == TLP_CPL || h.tlp_type == TLP_CPLD) begin
      if (trk_table.exists(int'(h.tag)) && trk_table[int'(h.tag)].hit) begin
        trk_entry_t te;
        te = trk_table[int'(h.tag)];
        e.enq = 1;
        e.dest = te.source;
        e.cls = CLS_CPL;
        e.requester_id = te.requester_id;
        e.tag = te.tag;
        e.byte_count = te.byte_count;
        e.lower_addr = te.lower_addr;
        e.order_free = h.attr.ro;
        e.check_stamp = !h.attr.ro;
        e.hold = te.hold;
        e.completion = 1;
        // a completion off its completer's boundary is queued as a CA without cells
        if (te.malformed && h.tlp_type == TLP_CPLD) begin
          e.malformed = 1;
          e.err = ERR_MALFORMED;
          e.drop = e.num_cells != 0;
          e.cells_only = 1;
        end
        if (h.attr.ido) begin
          e.stamp = model_last[te.source].exists(int'(h.completer_id)) ?
              model_last[te.source][int'(h.completer_id)] : '0;
        end else begin
          e.stamp = model_seq[te.source];
        end
      end else begin
        e.drop = 1;
        e.err  = ERR_UNEXPECTED;
        e.completion = 1;
      end
      return e;
    end

    if (is_mem && t.bar_hit.bar0) begin
      if (h.length == 1 || h.length == 2) begin
        e.enq = 1;
        e.local_kind = LOCAL_BAR0;
        if (h.tlp_type == TLP_MWR) begin
          e.drop = 1;
          e.cells_only = 1;
        end
      end else begin
        e.err = ERR_BAR0_ACCESS;
        if (h.tlp_type == TLP_MRD) begin
          e.enq = 1;
          e.local_kind = LOCAL_REJECT_CA;
        end else begin
          e.drop = 1;
        end
      end
      return e;
    end

    if (is_mem && (t.bar_hit.bar2 || t.bar_hit.bar4)) begin
      bit hit;
      int peer;
      logic [63:0] translated;
      if (t.bar_hit.bar2) begin
        longint unsigned slot_size;
        int slot;
        slot_size = 64'd1 << SLOT_LOG2;
        slot = int'((h.addr % (4 * slot_size)) / slot_size);
        peer = slot;
        hit = cfg.port[PORT].bar2_window_enable[slot] && slot != PORT &&
            (last / slot_size == h.addr / slot_size);
        translated = ({cfg.port[PORT].bar2_window_base[slot], 20'd0} / slot_size) * slot_size +
            (h.addr % slot_size);
      end else begin
        longint unsigned seg_size;
        kntb_segment_t   s;
        seg_size = 64'd1 << SEG_LOG2;
        s = segment_model[(h.addr/seg_size)%256];
        peer = s.peer;
        hit = s.valid && s.peer != PORT && (last / seg_size == h.addr / seg_size);
        translated = ({s.base, 12'd0} / seg_size) * seg_size + (h.addr % seg_size);
      end
      if (!hit) begin
        e.err = ERR_XLATE_MISS;
      end else if (!cfg.partition[PORT][peer]) begin
        e.err = ERR_PARTITION;
      end else if (translated[63:12] < cfg.port[peer].aperture_base ||
          ((translated + span - 1) >> 12) > cfg.port[peer].aperture_limit) begin
        e.err = ERR_APERTURE;
      end else if (!firewall_pass(h.requester_id)) begin
        e.err = ERR_FIREWALL;
      end
      if (e.err == ERR_NONE) begin
        e.enq = 1;
        e.dest = peer;
        e.cls = cls;
        e.addr = translated;
        e.check_stamp = 1;
        if (h.tlp_type == TLP_MWR) begin
          e.stamp = model_seq[peer] + 1'b1;
        end else if (h.attr.ido) begin
          e.stamp = model_last[peer].exists(int'(h.requester_id)) ?
              model_last[peer][int'(h.requester_id)] : '0;
        end else begin
          e.stamp = model_seq[peer];
        end
      end else if (cls == CLS_NP) begin
        e.enq = 1;
        e.local_kind = LOCAL_REJECT_UR;
      end else begin
        e.drop = 1;
      end
      return e;
    end

    e.err = ERR_UNSUPPORTED;
    if (cls == CLS_NP) begin
      e.enq = 1;
      e.local_kind = LOCAL_REJECT_UR;
      e.drop = e.num_cells != 0;
      e.cells_only = 1;
    end else begin
      e.drop = 1;
    end
    return e;
  endfunction

  function automatic bit firewall_pass(logic [15:0] id);
    if (!cfg.port[PORT].firewall_enable) return 1;
    foreach (fw_table[i]) begin
      if (fw_table[i].mode == FW_ID && fw_table[i].id == id) return 1;
      if (fw_table[i].mode == FW_BUS && id[15:8] >= fw_table[i].id[15:8] &&
          id[15:8] <= fw_table[i].bus_last)
        return 1;
    end
    return 0;
  endfunction

  // compares the payload of the cells of one tlp
  task automatic check_cells(tlp_c t, logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells, int count,
                             string what);
    int want;
    want = (t.payload.size() + 63) / 64;
    if (want > MAX_TLP_CELLS) want = MAX_TLP_CELLS;
    // a tlp cut by the fence keeps the cells it had received
    if (t.partial) begin
      check(count < want, $sformatf("%s tlp %0d cut by the fence has %0d cells", what, t.id, count
            ));
      if (t.cut_cells >= 0) begin
        check(count == t.cut_cells, $sformatf(
              "%s tlp %0d cut by the fence has %0d cells, expected %0d", what, t.id, count,
              t.cut_cells));
      end
    end else begin
      check(count == want, $sformatf(
            "%s tlp %0d cell count %0d, expected %0d", what, t.id, count, want));
    end
    for (int c = 0; c < count && c < MAX_TLP_CELLS; c++) begin
      int ptr;
      ptr = int'(cells[c]);
      check(cell_live[ptr], $sformatf(
            "%s tlp %0d cell %0d pointer %0d not written", what, t.id, c, ptr));
      for (int b = 0; b < 64 && c * 64 + b < t.payload.size(); b++) begin
        if (cell_store[ptr][8*b+:8] != t.payload[c*64+b]) begin
          fail($sformatf("%s tlp %0d cell %0d byte %0d", what, t.id, c, b));
          break;
        end
      end
      cell_live[ptr] = 0;
      free_cells.push_back(ptr);
      bank_free[bank_of(ptr)]++;
    end
  endtask

  task automatic start_header();
    if (!current_valid) begin
      check(pending.size() != 0, "event without a pending header");
      current_tlp = pending.pop_front();
      current_expect = predict_flag(current_tlp);
      current_valid = 1;
      current_enq_seen = 0;
      current_drop_seen = 0;
      if (current_expect.err != ERR_NONE) expected_errors.push_back(current_expect.err);
      if (hold_window) fail($sformatf("tlp %0d left the lookup before the commit", current_tlp.id));
    end
  endtask

  task automatic finish_header();
    if (current_enq_seen == current_expect.enq && current_drop_seen == current_expect.drop) begin
      expect_t e;
      e = current_expect;
      // ordering model
      if (e.enq && e.local_kind == LOCAL_NONE && current_tlp.hdr.tlp_type == TLP_MWR) begin
        model_seq[e.dest] = model_seq[e.dest] + 1'b1;
        model_last[e.dest][int'(current_tlp.hdr.requester_id)] = model_seq[e.dest];
      end
      if (e.enq && e.local_kind == LOCAL_BAR0 && current_tlp.hdr.tlp_type == TLP_MWR &&
          current_tlp.hdr.addr[15:12] == BAR0_LOOKUP_PAGE) begin
        hold_window = 1;
        commit_countdown = COMMIT_DELAY;
      end
      if (e.completion) begin
        check(ops_before_lookup.size() != 0, "completion without a tracker result");
        // every operation takes or drops in stream order and returns its credit as it does
        check(trk_ops_credited >= ops_before_lookup.pop_front(), $sformatf(
              "tlp %0d left ahead of a tracker operation queued before its result", current_tlp.id));
        lookups_finished++;
      end
      current_valid = 0;
      in_flight--;
    end
  endtask

  // cell buffer, tracker and register models
  kntb_trk_result_t trk_pipe[$];
  int trk_delay[$];

  // the tracker model names a first entry unlike the matched one
  function automatic logic [TRK_W-1:0] first_entry_of(input logic [TAG_W-1:0] tag);
    return TRK_W'(tag / 2) ^ TRK_W'(8'h3c);
  endfunction

  // Every descriptor carries the epoch of the ingress, which starts anew
  // when the port is released from a fence. The release takes a few cycles
  // to reach the lookup stage, so enqueues in those cycles are not checked.
  logic model_epoch;
  logic fenced_before;
  int epoch_cycle;
  int release_cycle;
  int epoch_flips;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_epoch <= 1'b0;
      fenced_before <= 1'b0;
      epoch_cycle <= 0;
      release_cycle <= -100;
      epoch_flips <= 0;
    end else begin
      epoch_cycle <= epoch_cycle + 1;
      fenced_before <= fenced;
      if (fenced_before && !fenced) begin
        model_epoch <= !model_epoch;
        release_cycle <= epoch_cycle;
        epoch_flips <= epoch_flips + 1;
      end
      if (epoch_cycle > release_cycle + 4) begin
        check(contain_epoch == model_epoch, "epoch toward the egress");
        if (enq_valid && enq_ready) check(enq_desc.contain_epoch == model_epoch, "descriptor epoch");
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // cell writes
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (cell_wr_valid[slot]) begin
          int ptr;
          ptr = int'(alloc_ptr[slot]);
          check(!cell_live[ptr], $sformatf("cell %0d written twice", ptr));
          cell_store[ptr] = cell_wr_data[slot];
          cell_live[ptr]  = 1;
          bank_free[bank_of(ptr)]--;
        end
      end
      void'(free_cells.size());
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (cell_wr_valid[slot]) void'(free_cells.pop_front());
      end

      // arrivals
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (arrival_valid[slot]) begin
          tlp_c t;
          t = sent[arrival_index];
          arrival_index++;
          check(arrival_class[slot] == tlp_class(t.hdr.tlp_type), $sformatf(
                "arrival class of tlp %0d", t.id));
          check(int'(arrival_data_credits[slot]) == (t.payload.size() + 15) / 16, $sformatf(
                "arrival credits of tlp %0d: %0d for %0d bytes", t.id, arrival_data_credits[slot],
                t.payload.size()));
          if (t.hdr.tlp_type inside {TLP_CPL, TLP_CPLD} && !t.partial &&
              t.payload.size() <= MAX_PAYLOAD_BYTES) begin
            expected_lookups++;
          end
        end
      end

      // tracker operations leave in stream order
      if (enq_valid && enq_ready && enq_op inside {ENQ_LINK, ENQ_FREE, ENQ_SYNTH}) begin
        trk_op_t op;
        while (ops_expected.size() != 0 && ops_expected[0].skip) begin
          void'(ops_expected.pop_front());
          skipped_ops++;
        end
        check(ops_expected.size() != 0, "tracker operation with none outstanding");
        op = ops_expected.pop_front();
        trk_ops_done++;
        check(enq_op == (op.freed ? ENQ_FREE : kntb_ingress_pkg::trk_op_code(op.result.action)) &&
              enq_dest == op.result.source && enq_class == CLS_CPL, $sformatf(
              "tracker operation %s toward %0d", enq_op.name(), enq_dest));
        freed_links += int'(op.freed);
        check(lookups_finished >= op.lookups_before, "tracker operation ahead of an earlier result");
        if (enq_op == ENQ_SYNTH) begin
          synth_ops++;
          check(enq_desc.tlp_type == TLP_CPL && enq_desc.requester_id == op.result.requester_id &&
                enq_desc.tag == op.result.tag && enq_desc.byte_count == op.result.byte_count &&
                enq_desc.lower_addr == op.result.lower_addr &&
                enq_desc.cpl_status == op.result.cpl_status && enq_desc.attr == op.result.attr &&
                enq_desc.tc == op.result.tc && enq_desc.length == '0 &&
                enq_desc.local_kind == LOCAL_NONE && !enq_desc.order_free &&
                enq_desc.stamp == model_seq[op.result.source], "error completion descriptor");
          // the tail store of the egress finds the read by this entry
          check(enq_desc.trk_entry == op.result.entry, $sformatf(
                "error completion carries tracker entry %0d, expected %0d", enq_desc.trk_entry,
                op.result.entry));
          check(enq_desc.trk_first == op.result.first, $sformatf(
                "error completion carries first entry %0d, expected %0d", enq_desc.trk_first,
                op.result.first));
        end else begin
          check(enq_link_idx == op.result.desc_idx, "held descriptor index");
        end
      end else if (enq_valid && enq_ready) begin
        expect_t e;
        start_header();
        e = current_expect;
        enq_count++;
        check(e.enq && !current_enq_seen, $sformatf("unexpected enqueue of tlp %0d", current_tlp.id
              ));
        current_enq_seen = 1;
        check(enq_dest == e.dest && enq_class == e.cls, $sformatf(
              "tlp %0d queue %0d/%0d, expected %0d/%0d",
              current_tlp.id,
              enq_dest,
              enq_class,
              e.dest,
              e.cls
              ));
        check(enq_desc.local_kind == e.local_kind, $sformatf(
              "tlp %0d local kind %0d, expected %0d",
              current_tlp.id,
              enq_desc.local_kind,
              e.local_kind
              ));
        if (e.malformed) begin
          malformed_enqueues++;
          check(enq_desc.tlp_type == TLP_CPL && enq_desc.cpl_status == CPL_CA &&
                enq_desc.length == '0 && enq_desc.cells == '0 && !enq_desc.poisoned, $sformatf(
                "tlp %0d off its completer's boundary not queued as a CA without data",
                current_tlp.id));
        end else begin
          check(enq_desc.tlp_type == current_tlp.hdr.tlp_type, "descriptor type");
        end
        check({enq_desc.addr, 2'b00} == (e.addr & ~64'd3), $sformatf(
              "tlp %0d address %h, expected %h", current_tlp.id, {enq_desc.addr, 2'b00}, e.addr));
        check(enq_desc.requester_id == e.requester_id && enq_desc.tag == e.tag, $sformatf(
              "tlp %0d requester %h tag %h", current_tlp.id, enq_desc.requester_id, enq_desc.tag));
        check(
            (enq_desc.length == current_tlp.hdr.length || e.malformed) &&
              enq_desc.first_be == current_tlp.hdr.first_be &&
              enq_desc.last_be == current_tlp.hdr.last_be && enq_desc.attr == current_tlp.hdr.attr,
            "descriptor length, byte enables or attributes");
        if (e.cls == CLS_CPL) begin
          check(enq_desc.byte_count == e.byte_count && enq_desc.lower_addr == e.lower_addr,
                $sformatf("tlp %0d byte count or lower address", current_tlp.id));
          check(enq_desc.trk_entry == TRK_W'(current_tlp.hdr.tag / 2), $sformatf(
                "tlp %0d carries tracker entry %0d, expected %0d", current_tlp.id,
                enq_desc.trk_entry, current_tlp.hdr.tag / 2));
          check(enq_desc.trk_first == first_entry_of(current_tlp.hdr.tag), $sformatf(
                "tlp %0d carries first entry %0d", current_tlp.id, enq_desc.trk_first));
        end
        check(enq_desc.order_free == e.order_free, $sformatf("tlp %0d order free", current_tlp.id));
        check(enq_desc.behind_fence_drop == e.behind_fence_drop, $sformatf(
              "tlp %0d flagged behind a write the fence dropped: %b, expected %b", current_tlp.id,
              enq_desc.behind_fence_drop, e.behind_fence_drop));
        flagged_enqueues += int'(e.behind_fence_drop);
        check(enq_op == (e.hold ? ENQ_HOLD : ENQ_QUEUE), $sformatf(
              "tlp %0d enqueue operation %s", current_tlp.id, enq_op.name()));
        if (enq_op == ENQ_HOLD) begin
          held_expected.push_back('{entry: TRK_W'(current_tlp.hdr.tag / 2), desc: enq_idx,
                                  dropped: 1'b0, cells: 0});
          hold_ops++;
        end
        if (e.check_stamp) begin
          check(enq_desc.stamp == e.stamp, $sformatf(
                "tlp %0d stamp %0d, expected %0d", current_tlp.id, enq_desc.stamp, e.stamp));
        end
        if (e.local_kind == LOCAL_NONE && !e.malformed) begin
          check_cells(current_tlp, enq_desc.cells, e.num_cells, "enqueue");
        end else if (e.local_kind == LOCAL_BAR0 && current_tlp.hdr.tlp_type == TLP_MWR) begin
          logic [MAX_TLP_CELLS*CELL_W-1:0] flat;
          flat = enq_desc.cells;
          for (int b = 0; b < 4 * current_tlp.hdr.length; b++) begin
            check(flat[8*b+:8] == current_tlp.payload[b], $sformatf(
                  "tlp %0d bar0 data byte %0d", current_tlp.id, b));
          end
        end
        finish_header();
      end
      if (drop_valid && drop_ready) begin
        expect_t e;
        start_header();
        e = current_expect;
        drop_count++;
        check(e.drop && !current_drop_seen, $sformatf("unexpected drop of tlp %0d", current_tlp.id
              ));
        check(drop_cells_only == e.cells_only, $sformatf("tlp %0d cells-only flag", current_tlp.id
              ));
        current_drop_seen = 1;
        check_cells(current_tlp, drop_cells, int'(drop_num_cells), "drop");
        if (e.hold && !drop_cells_only) begin
          held_expected.push_back('{entry: TRK_W'(current_tlp.hdr.tag / 2), desc: '0,
                                  dropped: 1'b1, cells: e.malformed ? 0 : e.num_cells});
          held_drops++;
        end
        finish_header();
      end
      if (err.valid) begin
        observed_errors.push_back(err.code);
      end
      observed_fence_drops += int'(drops.fenced);
      observed_block_drops += int'(drops.blocked);
      if (trk_held_valid) begin
        held_report_t report;
        check(held_expected.size() != 0, "held descriptor reported without a hold");
        report = held_expected.pop_front();
        check(trk_held_dropped == report.dropped && trk_held_entry == report.entry, $sformatf(
              "held report entry %0d dropped %b, expected %0d dropped %b",
              trk_held_entry,
              trk_held_dropped,
              report.entry,
              report.dropped
              ));
        if (report.dropped) begin
          check(int'(trk_held_cells) == report.cells, $sformatf(
                "dropped held completion of entry %0d reported with %0d cells, expected %0d",
                trk_held_entry,
                trk_held_cells,
                report.cells
                ));
        end else begin
          check(trk_held_desc == report.desc, $sformatf(
                "held report entry %0d descriptor %0d", trk_held_entry, trk_held_desc));
        end
      end
      if (trk_op_credit) begin
        trk_credits++;
        trk_ops_credited++;
        check(trk_credits <= 4, "tracker operation credit returned twice");
      end

      // tracker: results in order after a short delay
      if (trk_lookup_valid && trk_lookup_ready) begin
        kntb_trk_result_t r;
        r = '0;
        check(trk_lookup_hdr.byte_count != CUT_BYTE_COUNT,
              "a completion cut by the fence was looked up in the tracker");
        if (trk_table.exists(
                int'(trk_lookup_hdr.tag)
            ) && trk_table[int'(trk_lookup_hdr.tag)].hit) begin
          trk_entry_t te;
          te = trk_table[int'(trk_lookup_hdr.tag)];
          r.action = te.hold ? TRK_DO_HOLD : TRK_DO_QUEUE;
          r.source = te.source;
          r.entry = TRK_W'(trk_lookup_hdr.tag / 2);
          r.first = first_entry_of(trk_lookup_hdr.tag);
          r.requester_id = te.requester_id;
          r.tag = te.tag;
          r.byte_count = te.byte_count;
          r.lower_addr = te.lower_addr;
          r.malformed = te.malformed && trk_lookup_hdr.tlp_type == TLP_CPLD;
          r.cpl_status = r.malformed ? CPL_CA : trk_lookup_hdr.cpl_status;
        end
        r.lookup = 1;
        trk_pipe.push_back(r);
        trk_delay.push_back(1 + $urandom_range(0, 3));
        ops_before_lookup.push_back(trk_ops_injected);
        lookups_pushed++;
      end
      foreach (trk_delay[i]) trk_delay[i]--;
      if (commit_countdown > 0) commit_countdown--;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      enq_ready <= !hold_ready && ($urandom_range(0, 3) != 0);
      drop_ready <= !hold_ready && ($urandom_range(0, 3) != 0);
      trk_lookup_ready <= ($urandom_range(0, 2) != 0);
      alloc_valid <= 2'b11;
      alloc_ptr[0] <= kntb_cell_ptr_t'(free_cells[0]);
      alloc_ptr[1] <= kntb_cell_ptr_t'(free_cells[1]);
      enq_idx <= kntb_desc_idx_t'($urandom);
      synth_ready <= $urandom_range(0, 3) != 0;
      // the tracker puts its own operations between lookup results, within its credits
      if (!inject_hold && trk_credits > 0 &&
          ((inject_ops && $urandom_range(0, 11) == 0) || forced_synth >= 0 || forced_link >= 0)) begin
        trk_op_t op;
        op.result = '0;
        op.result.source = kntb_port_t'($urandom_range(0, NUM_PORTS - 1));
        op.result.desc_idx = kntb_desc_idx_t'($urandom);
        op.result.entry = TRK_W'($urandom);
        op.result.first = TRK_W'($urandom);
        if (forced_synth >= 0) op.result.source = kntb_port_t'(forced_synth);
        if (forced_link >= 0) op.result.source = kntb_port_t'(forced_link);
        case (forced_synth >= 0 ? 2 : forced_link >= 0 ? 0 : $urandom_range(0, 2))
          0: op.result.action = TRK_DO_LINK;
          1: op.result.action = TRK_DO_FREE;
          default: begin
            op.result.action = TRK_DO_SYNTH;
            op.result.requester_id = 16'($urandom);
            op.result.tag = TAG_W'($urandom);
            op.result.byte_count = BC_W'($urandom_range(1, 4096));
            op.result.lower_addr = LA_W'($urandom);
            op.result.cpl_status = ($urandom_range(0, 1) == 1) ? CPL_CA : CPL_UR;
            op.result.attr = kntb_attr_t'($urandom);
            op.result.tc = TC_W'($urandom);
          end
        endcase
        op.lookups_before = lookups_pushed;
        op.skip = op.result.action == TRK_DO_SYNTH && model_unavail[op.result.source];
        op.freed = op.result.action == TRK_DO_LINK && model_unavail[op.result.source];
        forced_synth = -1;
        forced_link = -1;
        ops_expected.push_back(op);
        trk_ops_injected++;
        trk_credits--;
        trk_pipe.push_back(op.result);
        trk_delay.push_back(1 + $urandom_range(0, 3));
      end
      trk_result_valid <= 1'b0;
      if (trk_delay.size() != 0 && trk_delay[0] <= 0) begin
        trk_result_valid <= 1'b1;
        trk_result <= trk_pipe.pop_front();
        void'(trk_delay.pop_front());
      end
      lookup_commit <= 1'b0;
      seg_wr_commit <= '0;
      if (commit_countdown == 0) begin
        commit_countdown = -1;
        lookup_commit <= 1'b1;
        hold_window = 0;
        if (commit_segment >= 0) begin
          seg_wr_commit <= '{valid: 1'b1, index: SEG_W'(commit_segment), entry: commit_entry};
          segment_model[commit_segment] = commit_entry;
          commit_segment = -1;
        end
      end
    end
  end

  // receive driver: packs tlps into beats with up to two starts per beat
  kntb_beat_t beat_data;
  logic [NUM_SLOTS-1:0] beat_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] beat_hdr;
  kntb_bar_hit_t [NUM_SLOTS-1:0] beat_bar_hit;
  int beat_fill;

  typedef struct {
    kntb_beat_t data;
    logic [NUM_SLOTS-1:0] sop;
    kntb_tlp_hdr_t [NUM_SLOTS-1:0] hdr;
    kntb_bar_hit_t [NUM_SLOTS-1:0] bar_hit;
  } beat_t;

  beat_t beat_queue[$];
  int beats_driven = 0;

  // one process drives the receive port, with an idle beat now and then
  always @(negedge clk) begin
    if (beat_queue.size() != 0 && $urandom_range(0, 7) != 0) begin
      beat_t b;
      b = beat_queue.pop_front();
      beats_driven++;
      if (beats_driven == cut_at_beat) begin
        fenced = 1'b1;
        cut_at_beat = -1;
      end
      rx_valid <= 1'b1;
      rx_data <= b.data;
      rx_sop <= b.sop;
      rx_hdr <= b.hdr;
      rx_bar_hit <= b.bar_hit;
    end else begin
      rx_valid <= 1'b0;
      rx_sop   <= '0;
    end
  end

  task automatic flush_beat();
    if (beat_fill > 0) begin
      beat_queue.push_back('{data: beat_data, sop: beat_sop, hdr: beat_hdr,
                           bar_hit: beat_bar_hit});
      while (beat_queue.size() > 1) @(negedge clk);
    end
    beat_data = '0;
    beat_sop = '0;
    beat_hdr = '0;
    beat_bar_hit = '0;
    beat_fill = 0;
  endtask

  // a tlp sent while the port is fenced never reaches the ingress, so it is not recorded
  task automatic send(tlp_c t, bit ignored = 0);
    int pos;
    int slot;
    while (in_flight >= MAX_IN_FLIGHT || free_cells.size() < 24) @(negedge clk);
    if (ignored) begin
      t.id = -1;
      expected_fence_drops++;
    end else begin
      t.id = sent.size();
      sent.push_back(t);
      pending.push_back(t);
      in_flight++;
    end
    if (beat_fill > 32 || (beat_fill > 0 && $urandom_range(0, 3) == 0 && !t.force_upper)) begin
      flush_beat();
    end
    if (t.force_upper && beat_fill == 0) beat_fill = 32;
    slot = (beat_fill == 0) ? 0 : 1;
    beat_sop[slot] = 1'b1;
    beat_hdr[slot] = t.hdr;
    beat_bar_hit[slot] = t.bar_hit;
    pos = slot * 32;
    if (t.payload.size() == 0) begin
      beat_fill = pos + 32;
    end
    foreach (t.payload[i]) begin
      if (pos == 64) begin
        beat_fill = 64;
        flush_beat();
        pos = 0;
      end
      beat_data[8*pos+:8] = t.payload[i];
      pos++;
      beat_fill = pos;
    end
  endtask

  function automatic tlp_c make_tlp(kntb_tlp_type_e tlp_type, logic [63:0] addr, int dws,
                                    logic [15:0] requester_id, kntb_bar_hit_t bar_hit);
    tlp_c t;
    t = new();
    t.hdr = '0;
    t.hdr.tlp_type = tlp_type;
    t.hdr.addr = addr;
    t.hdr.length = LEN_W'(dws);
    t.hdr.first_be = 4'hf;
    t.hdr.last_be = (dws > 1) ? 4'hf : 4'h0;
    t.hdr.requester_id = requester_id;
    t.hdr.tag = TAG_W'($urandom);
    t.hdr.tc = 3'($urandom);
    t.bar_hit = bar_hit;
    if (tlp_has_data(tlp_type)) begin
      t.payload = new[dws * 4];
      foreach (t.payload[i]) t.payload[i] = 8'($urandom);
    end
    return t;
  endfunction

  function automatic tlp_c make_cpl(bit with_data, logic [TAG_W-1:0] tag, int dws);
    tlp_c t;
    t = make_tlp(with_data ? TLP_CPLD : TLP_CPL, '0, with_data ? dws : 0, 16'h0, '0);
    t.hdr.tag = tag;
    t.hdr.completer_id = 16'h0300;
    t.hdr.byte_count = BC_W'(dws * 4);
    return t;
  endfunction

  localparam kntb_bar_hit_t HIT_BAR0 = '{bar4: 1'b0, bar2: 1'b0, bar0: 1'b1};
  localparam kntb_bar_hit_t HIT_BAR2 = '{bar4: 1'b0, bar2: 1'b1, bar0: 1'b0};
  localparam kntb_bar_hit_t HIT_BAR4 = '{bar4: 1'b1, bar2: 1'b0, bar0: 1'b0};
  localparam kntb_bar_hit_t HIT_NONE = '0;

  function automatic logic [63:0] slot_addr(int slot, longint unsigned offset);
    return BAR2_ADDR + (longint'(slot) << SLOT_LOG2) + offset;
  endfunction

  function automatic logic [63:0] seg_addr(int segment, longint unsigned offset);
    return BAR4_ADDR + (longint'(segment) << SEG_LOG2) + offset;
  endfunction

  task automatic write_segment(int index, bit valid, int peer, logic [63:0] base);
    kntb_segment_t s;
    s = '0;
    s.valid = valid;
    s.peer = PORT_W'(peer);
    s.base = base[63:12];
    segment_model[index] = s;
    @(negedge clk);
    seg_wr_setup <= '{valid: 1'b1, index: SEG_W'(index), entry: s};
    @(negedge clk);
    seg_wr_setup <= '0;
  endtask

  task automatic random_tlp();
    tlp_c t;
    int pick;
    int dws;
    logic [15:0] id;
    logic [63:0] addr;
    pick = $urandom_range(0, 99);
    dws  = $urandom_range(1, 128);
    case ($urandom_range(
        0, 4
    ))
      0: id = GOOD_ID_0;
      1: id = GOOD_ID_1;
      2: id = GOOD_ID_2;
      3: id = BAD_ID;
      default: id = GOOD_ID_0;
    endcase
    if (pick < 35) begin
      addr = slot_addr(
          $urandom_range(
              0, 3
          ),
          64'($urandom_range(
              0, 255
          )) * 4096 + 64'($urandom_range(
              0, 1023)) * 4
      );
      t = make_tlp($urandom_range(0, 1) ? TLP_MWR : TLP_MRD, addr, dws, id, HIT_BAR2);
    end else if (pick < 70) begin
      addr = seg_addr($urandom_range(0, 7), 64'($urandom_range(0, 1023)) * 4);
      t = make_tlp($urandom_range(0, 1) ? TLP_MWR : TLP_MRD, addr, dws, id, HIT_BAR4);
    end else if (pick < 80) begin
      t = make_tlp(
          $urandom_range(
              0, 1
          ) ? TLP_MWR : TLP_MRD,
          BAR0_ADDR + 64'($urandom_range(
              0, 16383
          )) * 4,
          $urandom_range(
              1, 3
          ),
          id,
          HIT_BAR0
      );
    end else if (pick < 92) begin
      t = make_cpl($urandom_range(0, 1), TAG_W'($urandom_range(0, 15)), $urandom_range(1, 32));
      t.hdr.attr.ro = $urandom_range(0, 1);
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: t = make_tlp(TLP_MSG, '0, 0, id, HIT_NONE);
        1: t = make_tlp(TLP_MSGD, '0, $urandom_range(1, 16), id, HIT_NONE);
        2: t = make_tlp(TLP_CFGWR, '0, 1, id, HIT_NONE);
        default: t = make_tlp(TLP_MWR, 64'h1234_0000, dws, id, HIT_NONE);
      endcase
    end
    t.hdr.attr.ido = ($urandom_range(0, 3) == 0);
    send(t);
  endtask

  function automatic int unavailable_errors();
    int count;
    count = 0;
    foreach (observed_errors[i]) count += int'(observed_errors[i] == ERR_UNAVAILABLE);
    return count;
  endfunction

  task automatic wait_drained();
    flush_beat();
    while (beat_queue.size() != 0 || pending.size() != 0 || current_valid) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  function automatic bit only_skips_left();
    foreach (ops_expected[i]) begin
      if (!ops_expected[i].skip) return 0;
    end
    return trk_credits == 4;
  endfunction

  // tracker operations are let out before the availability changes, so each is known to be
  // queued or dropped
  task automatic set_containment(bit fence, logic [NUM_PORTS-1:0] unavailable, bit block);
    inject_hold = 1;
    while (ops_expected.size() != 0 && !only_skips_left()) @(negedge clk);
    skipped_ops += ops_expected.size();
    ops_expected = {};
    @(negedge clk);
    fenced = fence;
    unavail = unavailable;
    blocked = block;
    model_unavail = unavailable;
    model_blocked = block;
    if (!fence) model_fence_write = '{default: 0};
    repeat (2) @(negedge clk);
    inject_hold = 0;
  endtask

  task automatic containment_phase();
    tlp_c t;
    int   start;
    int   sent_before;

    // toward an unavailable port 0: reads get a completer abort from the local queue,
    // writes and completions are dropped, and port 2 is served as before
    wait_drained();
    set_containment(0, 4'b0001, 0);
    // an error completion of the tracker toward port 0, then one toward port 2
    forced_synth = 0;
    while (forced_synth >= 0) @(negedge clk);
    forced_synth = 2;
    while (forced_synth >= 0) @(negedge clk);
    // a held completion linked toward port 0 is freed, one linked toward port 2 is queued
    forced_link = 0;
    while (forced_link >= 0) @(negedge clk);
    forced_link = 2;
    while (forced_link >= 0) @(negedge clk);
    for (int i = 0; i < 60; i++) begin
      case (i % 6)
        0: send(make_tlp(TLP_MWR, slot_addr(0, 64'(i) * 64), 4, GOOD_ID_0, HIT_BAR2));
        1: send(make_tlp(TLP_MRD, slot_addr(0, 64'(i) * 64), 8, GOOD_ID_0, HIT_BAR2));
        2: send(make_cpl(1, TAG_W'(4 * (i % 4)), 4));
        3: send(make_cpl(0, TAG_W'(2 + 4 * (i % 4)), 0));
        4: send(make_tlp(TLP_MRD, seg_addr(6, 64'(i) * 8), 2, GOOD_ID_1, HIT_BAR4));
        default: begin
          send(make_tlp(TLP_MWR, seg_addr(6, 64'(i) * 8), 2, GOOD_ID_1, HIT_BAR4));
          send(make_tlp(TLP_MWR, seg_addr(0, 64'(i) * 8), 2, GOOD_ID_1, HIT_BAR4));
        end
      endcase
    end
    for (int i = 0; i < 100; i++) random_tlp();
    wait_drained();

    // held completions toward an unavailable port 2 go back to the tracker as dropped
    set_containment(0, 4'b0100, 0);
    for (int i = 0; i < 16; i++) begin
      send(make_cpl(i % 4 != 3, TAG_W'(2 + 4 * (i % 4)), 1 + 8 * i));
      send(make_cpl(1, TAG_W'(4 * (i % 4)), 2));
    end
    wait_drained();

    // a blocked host loses its own non-posted requests, and nothing else
    set_containment(0, 4'b0000, 1);
    for (int i = 0; i < 40; i++) begin
      case (i % 5)
        0: send(make_tlp(TLP_MRD, slot_addr(0, 64'(i) * 64), 8, GOOD_ID_0, HIT_BAR2));
        1: send(make_tlp(TLP_MRD, BAR0_ADDR + 64'h2000, 1, GOOD_ID_0, HIT_BAR0));
        2: send(make_tlp(TLP_CFGRD, '0, 1, GOOD_ID_0, HIT_NONE));
        3: send(make_tlp(TLP_MRD, seg_addr(2, 0), 1, GOOD_ID_0, HIT_BAR4));
        default: send(make_cpl(1, TAG_W'(2 * (i % 8)), 2));
      endcase
    end
    for (int i = 0; i < 100; i++) random_tlp();
    wait_drained();

    // headers already received when the fence rises: the one in the output register goes on,
    // completions go on, everything else is dropped without an error
    set_containment(0, 4'b0000, 0);
    hold_ready = 1;
    repeat (2) @(negedge clk);
    // a completion ahead of the first dropped write toward its requester is not flagged
    send(make_cpl(1, TAG_W'(0), 4));
    for (int i = 0; i < 12; i++) begin
      // a write to the lookup page holds the lookup until its commit, which never comes
      // once the fence drops it
      if (i == 1) send(make_tlp(TLP_MWR, BAR0_ADDR + 64'h1010, 2, GOOD_ID_0, HIT_BAR0));
      case (i % 4)
        0: send(make_tlp(TLP_MWR, slot_addr(0, 64'(i) * 64), 20, GOOD_ID_0, HIT_BAR2));
        1: send(make_tlp(TLP_MRD, seg_addr(6, 64'(i) * 8), 2, GOOD_ID_1, HIT_BAR4));
        2: send(make_cpl(1, TAG_W'(2 * (i % 8)), 4));
        default: send(make_cpl(1, TAG_W'(1 + 2 * (i % 8)), 4));
      endcase
    end
    // one with relaxed ordering and one toward port 2 are not flagged, until a write toward
    // port 2 is dropped as well
    t = make_cpl(1, TAG_W'(8), 4);
    t.hdr.attr.ro = 1;
    send(t);
    send(make_cpl(1, TAG_W'(6), 4));
    send(make_tlp(TLP_MWR, slot_addr(2, 64'h1000), 4, GOOD_ID_0, HIT_BAR2));
    send(make_cpl(1, TAG_W'(6), 4));
    send(make_cpl(1, TAG_W'(8), 4));
    flush_beat();
    while (beat_queue.size() != 0) @(negedge clk);
    repeat (16) @(negedge clk);
    begin
      int first_behind;
      first_behind = ((enq_valid || drop_valid) && !current_valid) ? 1 : 0;
      for (int i = first_behind; i < pending.size(); i++) pending[i].fence_queued = 1;
    end
    set_containment(1, 4'b0000, 0);
    repeat (2) @(negedge clk);
    hold_ready = 0;

    // tlps sent while fenced are ignored
    flush_beat();
    for (int i = 0; i < 10; i++) begin
      send(make_tlp(
           i % 2 ? TLP_MWR : TLP_MRD, slot_addr(0, 64'(i) * 64), 1 + i * 9, GOOD_ID_0, HIT_BAR2),
           1);
    end
    wait_drained();

    // a tlp cut by the fence is dropped with the cells it had received
    set_containment(0, 4'b0000, 0);
    t = make_tlp(TLP_MWR, slot_addr(0, 64'h8000), 128, GOOD_ID_0, HIT_BAR2);
    t.partial = 1;
    start = beats_driven;
    fork
      begin
        while (beats_driven < start + 3) @(negedge clk);
        fenced = 1'b1;
      end
    join_none
    send(t);
    send(make_tlp(TLP_MWR, slot_addr(0, 64'h9000), 4, GOOD_ID_0, HIT_BAR2), 1);
    wait_drained();

    // a completion cut by the fence is dropped before its tracker lookup
    set_containment(0, 4'b0000, 0);
    t = make_cpl(1, TAG_W'(4), 128);
    t.hdr.byte_count = CUT_BYTE_COUNT;
    t.partial = 1;
    start = beats_driven;
    fork
      begin
        while (beats_driven < start + 3) @(negedge clk);
        fenced = 1'b1;
      end
    join_none
    send(t);
    send(make_cpl(1, TAG_W'(6), 4), 1);
    wait_drained();

    // after release the rest of a tlp that began while fenced is ignored, and the next
    // tlp is taken
    flush_beat();
    start = beats_driven;
    fork
      begin
        while (beats_driven < start + 3) @(negedge clk);
        fenced = 1'b0;
      end
    join_none
    send(make_tlp(TLP_MWR, slot_addr(0, 64'ha000), 128, GOOD_ID_0, HIT_BAR2), 1);
    flush_beat();
    sent_before = sent.size();
    for (int i = 0; i < 60; i++) random_tlp();
    wait_drained();
    check(sent.size() > sent_before, "no tlp after the release");
  endtask

  // A completion received ahead of writes that the fence drops has had its lookup once it
  // leaves stage 1, so the tracker is told that the fenced ingress is idle while the writes
  // still wait for the drop port.
  localparam int unsigned BACKLOG_WRITES = 6;
  localparam int unsigned BACKLOG_IDLE_CYCLES = 8;

  task automatic fence_backlog_phase();
    int waited;
    int first_behind;
    wait_drained();
    set_containment(0, 4'b0000, 0);
    hold_ready = 1;
    repeat (2) @(negedge clk);
    send(make_cpl(1, TAG_W'(0), 4));
    for (int i = 0; i < BACKLOG_WRITES; i++) begin
      send(make_tlp(TLP_MWR, slot_addr(0, 64'h4000 + 64'(i) * 512), 128, GOOD_ID_0, HIT_BAR2));
    end
    flush_beat();
    while (beat_queue.size() != 0) @(negedge clk);
    repeat (16) @(negedge clk);
    first_behind = ((enq_valid || drop_valid) && !current_valid) ? 1 : 0;
    for (int i = first_behind; i < pending.size(); i++) pending[i].fence_queued = 1;
    set_containment(1, 4'b0000, 0);

    waited = 0;
    while (!lookup_idle && waited < BACKLOG_IDLE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(lookup_idle, $sformatf(
          "fenced ingress not idle toward the tracker %0d cycles after the fence, with its completion looked up",
          waited));
    check(pending.size() >= BACKLOG_WRITES, $sformatf(
          "only %0d headers still in the ingress, so the backlog was not reached", pending.size()));
    hold_ready = 0;
    wait_drained();
  endtask

  // cycles for the credits of an idle port to reach their limits
  localparam int unsigned CREDIT_SETTLE_CYCLES = 300;

  function automatic int header_limit(int cls);
    case (kntb_class_e'(cls))
      CLS_P:   return OUT_HDR_MAX_P;
      CLS_NP:  return OUT_HDR_MAX_NP;
      default: return OUT_HDR_MAX_CPL;
    endcase
  endfunction

  task automatic record_reset_credits();
    repeat (CREDIT_SETTLE_CYCLES) @(negedge clk);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      reset_hdr[cls]  = granted_hdr[cls];
      reset_data[cls] = granted_data[cls];
      check(reset_hdr[cls] == header_limit(cls), $sformatf(
            "class %0d: %0d header credits after reset, expected %0d", cls, reset_hdr[cls],
            header_limit(cls)));
      check(reset_data[cls] > 0, $sformatf("class %0d: no data credits after reset", cls));
    end
  endtask

  // one tlp of the given cells cut by the fence after the given beats were received
  task automatic cut_one(bit completion, bit upper, int cells, int beats);
    tlp_c t;
    set_containment(0, 4'b0000, 0);
    if (completion) begin
      t = make_cpl(1, TAG_W'(4), 16 * cells);
      t.hdr.byte_count = CUT_BYTE_COUNT;
    end else begin
      t = make_tlp(TLP_MWR, slot_addr(0, 64'h2_0000), 16 * cells, GOOD_ID_0, HIT_BAR2);
    end
    t.force_upper = upper;
    t.partial = 1;
    // a tlp that starts at byte 32 completes its first cell with its second beat
    t.cut_cells = upper ? beats - 1 : beats;
    flush_beat();
    cut_at_beat = beats_driven + beats;
    send(t);
    flush_beat();
    wait_drained();
    check(lookup_idle, $sformatf("tracker not told that the fenced ingress is idle after tlp %0d",
                                 t.id));
  endtask

  // Writes and completions of 2 to 8 cells, starting in either half of a beat, are cut at
  // every cell. Once released, the port must advertise what it did after reset.
  task automatic cut_sweep_phase();
    int cuts;
    cuts = 0;
    for (int completion = 0; completion < 2; completion++) begin
      for (int upper = 0; upper < 2; upper++) begin
        for (int cells = 2; cells <= MAX_TLP_CELLS; cells++) begin
          for (int beats = 1; beats < cells + upper; beats++) begin
            cut_one(completion[0], upper[0], cells, beats);
            cuts++;
          end
        end
      end
    end
    set_containment(0, 4'b0000, 0);
    wait_drained();
    while (queued_descs.size() != 0) @(negedge clk);
    repeat (CREDIT_SETTLE_CYCLES) @(negedge clk);

    check(idle_checks > 0, "the idle flag was never checked while fenced");
    check(tb_credit.u_account.owed_cells == '0, $sformatf(
          "%0d cells owed after %0d cuts", tb_credit.u_account.owed_cells, cuts));
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      check(tb_credit.u_account.flight_cells[cls] == '0 &&
            tb_credit.u_account.flight_headers[cls] == '0 &&
            tb_credit.u_account.queued_cells[cls] == '0 &&
            tb_credit.u_account.queued_descs[cls] == '0, $sformatf(
            "class %0d: %0d cells and %0d headers in flight, %0d cells and %0d descriptors queued",
            cls, tb_credit.u_account.flight_cells[cls], tb_credit.u_account.flight_headers[cls],
            tb_credit.u_account.queued_cells[cls], tb_credit.u_account.queued_descs[cls]));
      check(granted_hdr[cls] == reset_hdr[cls] && granted_data[cls] == reset_data[cls],
            $sformatf(
            "class %0d: %0d header and %0d data credits after %0d cuts, %0d and %0d after reset",
            cls, granted_hdr[cls], granted_data[cls], cuts, reset_hdr[cls], reset_data[cls]));
    end
    $display("credits after %0d cuts: posted %0d/%0d non-posted %0d/%0d completion %0d/%0d", cuts,
             granted_hdr[CLS_P], granted_data[CLS_P], granted_hdr[CLS_NP], granted_data[CLS_NP],
             granted_hdr[CLS_CPL], granted_data[CLS_CPL]);
  endtask

  localparam int unsigned WATCHDOG_CYCLES = 80000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(negedge clk);
    $display("ERROR watchdog expired with %0d headers pending", pending.size());
    $display("TEST FAILED");
    $fatal(1);
  end

  initial begin
    tlp_c t;
    rst_n = 1'b0;
    rx_valid = 1'b0;
    rx_sop = '0;
    rx_data = '0;
    rx_hdr = '0;
    rx_bar_hit = '0;
    port_cfg = '0;
    seg_wr_setup = '0;
    seg_wr_commit = '0;
    seg_rd_req = 1'b0;
    seg_rd_index = '0;
    lookup_commit = 1'b0;
    fenced = 1'b0;
    unavail = '0;
    blocked = 1'b0;
    enq_ready = 1'b0;
    drop_ready = 1'b0;
    trk_lookup_ready = 1'b0;
    trk_result_valid = 1'b0;
    trk_result = '0;
    enq_idx = '0;
    synth_ready = 1'b0;
    alloc_valid = '0;
    alloc_ptr = '0;
    beat_fill = 0;
    beat_data = '0;
    beat_sop = '0;
    beat_hdr = '0;
    beat_bar_hit = '0;
    for (int i = 0; i < NUM_CELLS; i++) free_cells.push_back(i);
    for (int i = 0; i < BAR4_SEGMENTS; i++) segment_model[i] = '0;
    foreach (model_seq[i]) model_seq[i] = '0;

    // configuration of port 1 and its peers
    cfg = '0;
    cfg.partition[PORT] = 4'b0101;
    cfg.port[PORT].bar2_slot_log2 = 6'(SLOT_LOG2);
    cfg.port[PORT].bar2_window_enable = 4'b1101;
    cfg.port[PORT].bar2_window_base[0] = 44'h0000_1000_0;
    cfg.port[PORT].bar2_window_base[2] = 44'h0000_2000_0;
    cfg.port[PORT].bar2_window_base[3] = 44'h0000_3000_0;
    cfg.port[PORT].bar4_segment_log2 = 5'(SEG_LOG2);
    cfg.port[PORT].firewall_enable = 1'b1;
    cfg.port[0].aperture_base = '0;
    cfg.port[0].aperture_limit = '1;
    cfg.port[2].aperture_base = 52'h0_0000_0200_0000;
    cfg.port[2].aperture_limit = 52'h0_0000_0200_0080;
    cfg.port[3].aperture_base = '0;
    cfg.port[3].aperture_limit = '1;
    fw_table = '0;
    fw_table[0] = '{mode: FW_ID, id: GOOD_ID_0, bus_last: 8'd0, reserved: '0};
    fw_table[7] = '{mode: FW_BUS, id: 16'h2000, bus_last: 8'h2f, reserved: '0};

    // tracker entries: even tags hit, and every other hit is held for a later link
    for (int tag = 0; tag < 16; tag += 2) begin
      trk_table[tag] = '{
          hit: 1,
          hold: tag % 4 == 2,
          source: PORT_W'((tag / 2) % 2 == 0 ? 0 : 2),
          requester_id: 16'h0500 + 16'(tag),
          tag: TAG_W'(tag + 100),
          byte_count: BC_W'(tag * 8),
          lower_addr: LA_W'(tag * 4),
          malformed: 0
      };
    end
    // tags 16 and 18 end off their completer's boundary, one queued and one held
    for (int tag = 16; tag < 20; tag += 2) begin
      trk_table[tag] = '{
          hit: 1,
          hold: tag == 18,
          source: PORT_W'(tag == 16 ? 0 : 2),
          requester_id: 16'h0600 + 16'(tag),
          tag: TAG_W'(tag + 100),
          byte_count: BC_W'(1000 + tag),
          lower_addr: LA_W'(tag * 4),
          malformed: 1
      };
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    record_reset_credits();

    write_segment(0, 1, 0, 64'h0000_0005_0000_0000);
    write_segment(1, 1, 2, 64'h0000_0020_0000_3000);
    write_segment(2, 0, 0, 64'h0);
    write_segment(3, 1, PORT, 64'h0000_0006_0000_0000);
    write_segment(4, 1, 3, 64'h0000_0007_0000_0000);
    write_segment(5, 1, 0, 64'h0000_0008_1234_5000);
    write_segment(6, 1, 2, 64'h0000_0020_0004_0000);
    write_segment(7, 1, 0, 64'h0000_0009_0000_0000);

    // segment read-back
    @(negedge clk);
    seg_rd_req   <= 1'b1;
    seg_rd_index <= 8'd5;
    @(negedge clk);
    seg_rd_req <= 1'b0;
    fork
      begin
        while (!seg_rd_valid) @(posedge clk);
        check(seg_rd_data == segment_model[5], "segment read-back");
      end
      begin
        repeat (20) @(posedge clk);
        fail("segment read-back timed out");
      end
    join_any
    disable fork;
    @(negedge clk);

    // straddled beats: two short writes, then a 96-byte write at byte 32
    send(make_tlp(TLP_MWR, slot_addr(0, 64'h100), 2, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MWR, slot_addr(0, 64'h200), 2, GOOD_ID_0, HIT_BAR2));
    flush_beat();
    send(make_tlp(TLP_MRD, seg_addr(1, 64'h40), 4, GOOD_ID_1, HIT_BAR4));
    t = make_tlp(TLP_MWR, seg_addr(0, 64'h80), 24, GOOD_ID_0, HIT_BAR4);
    t.force_upper = 1;
    send(t);
    t = make_tlp(TLP_MWR, slot_addr(3, 64'h300), 24, GOOD_ID_2, HIT_BAR2);
    t.force_upper = 1;
    send(t);
    for (int i = 0; i < 6; i++) begin
      send(make_tlp(TLP_MWR, seg_addr(7, 64'(i * 8)), 2, GOOD_ID_0, HIT_BAR4));
    end

    // misses and rejections
    send(make_tlp(TLP_MRD, seg_addr(2, 0), 1, GOOD_ID_0, HIT_BAR4));
    send(make_tlp(TLP_MWR, seg_addr(3, 0), 4, GOOD_ID_0, HIT_BAR4));
    send(make_tlp(TLP_MWR, seg_addr(4, 0), 4, GOOD_ID_0, HIT_BAR4));
    send(make_tlp(TLP_MWR, slot_addr(2, 64'h9_0000), 4, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MRD, slot_addr(0, 64'h1000), 4, BAD_ID, HIT_BAR2));
    send(make_tlp(TLP_MWR, slot_addr(0, 64'hf_fff0), 8, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MWR, slot_addr(2, 64'h8_0f00), 4, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MWR, slot_addr(2, 64'h8_0ff0), 8, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MRD, slot_addr(2, 64'h0_0ff0), 8, 16'h2f00, HIT_BAR2));
    send(make_tlp(TLP_MRD, slot_addr(2, 64'h0_0ff0), 8, 16'h3000, HIT_BAR2));
    send(make_tlp(TLP_MRD, slot_addr(2, 64'h0_0ff0), 8, 16'h1fff, HIT_BAR2));
    send(make_tlp(TLP_MRD, slot_addr(1, 0), 1, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MWR, 64'h1234_0000, 4, GOOD_ID_0, HIT_NONE));
    send(make_tlp(TLP_CFGRD, '0, 1, GOOD_ID_0, HIT_NONE));
    send(make_tlp(TLP_IOWR, '0, 1, GOOD_ID_0, HIT_NONE));
    send(make_tlp(TLP_MSG, '0, 0, GOOD_ID_0, HIT_NONE));

    // bar0
    send(make_tlp(TLP_MRD, BAR0_ADDR + 64'h2000, 1, GOOD_ID_0, HIT_BAR0));
    send(make_tlp(TLP_MWR, BAR0_ADDR + 64'h3008, 2, GOOD_ID_0, HIT_BAR0));
    send(make_tlp(TLP_MRD, BAR0_ADDR + 64'h2000, 4, GOOD_ID_0, HIT_BAR0));
    send(make_tlp(TLP_MWR, BAR0_ADDR + 64'h2000, 3, GOOD_ID_0, HIT_BAR0));

    // completions
    send(make_cpl(1, 10'd2, 8));
    send(make_cpl(0, 10'd4, 0));
    send(make_cpl(1, 10'd3, 4));
    t = make_cpl(1, 10'd6, 2);
    t.hdr.attr.ro = 1;
    send(t);
    send(make_cpl(1, 10'd16, 8));
    send(make_cpl(1, 10'd18, 20));
    send(make_cpl(1, 10'd16, 1));
    send(make_cpl(1, 10'd18, 33));

    // payloads above and at the largest size, starting in either half of a beat
    send(make_tlp(TLP_MWR, slot_addr(0, 64'h4000), 129, GOOD_ID_0, HIT_BAR2));
    send(make_tlp(TLP_MWR, slot_addr(0, 64'h5000), 128, GOOD_ID_0, HIT_BAR2));
    t = make_tlp(TLP_MWR, seg_addr(0, 64'h0), 200, GOOD_ID_0, HIT_BAR4);
    t.force_upper = 1;
    send(t);
    t = make_tlp(TLP_MWR, seg_addr(0, 64'h400), 128, GOOD_ID_0, HIT_BAR4);
    t.force_upper = 1;
    send(t);
    t = make_tlp(TLP_MWR, slot_addr(0, 64'h6000), 130, GOOD_ID_0, HIT_BAR2);
    t.force_upper = 1;
    send(t);
    send(make_tlp(TLP_MWR, slot_addr(0, 64'h7000), 256, GOOD_ID_0, HIT_BAR2));

    // the largest lengths, 1,024 dws among them, report up to 256 data credits at arrival
    for (int dws = 1020; dws <= 1024; dws++) begin
      t = make_tlp(TLP_MWR, slot_addr(0, 64'h1_0000), dws, GOOD_ID_0, HIT_BAR2);
      t.force_upper = dws % 2 == 1;
      send(t);
    end

    // id-based ordering after writes from the same requester
    send(make_tlp(TLP_MWR, seg_addr(5, 0), 2, GOOD_ID_1, HIT_BAR4));
    send(make_tlp(TLP_MWR, seg_addr(5, 64'h10), 2, GOOD_ID_0, HIT_BAR4));
    t = make_tlp(TLP_MRD, seg_addr(5, 64'h20), 2, GOOD_ID_1, HIT_BAR4);
    t.hdr.attr.ido = 1;
    send(t);

    // segment rewrite through bar0, then a read of that segment in the next beat
    commit_segment = 1;
    commit_entry = kntb_segment_t'{
        valid: 1'b1,
        peer: 2'd0,
        base: 52'h0000_000a_bcde_0,
        reserved: '0
    };
    send(make_tlp(TLP_MWR, BAR0_ADDR + 64'h1008, 2, GOOD_ID_0, HIT_BAR0));
    send(make_tlp(TLP_MRD, seg_addr(1, 64'h40), 4, GOOD_ID_1, HIT_BAR4));
    send(make_tlp(TLP_MWR, seg_addr(1, 64'h80), 4, GOOD_ID_1, HIT_BAR4));
    flush_beat();

    for (int i = 0; i < RANDOM_TLPS; i++) begin
      random_tlp();
      if (i == RANDOM_TLPS / 2) begin
        seg_rd_req   <= 1'b1;
        seg_rd_index <= 8'd6;
        @(negedge clk);
        seg_rd_req <= 1'b0;
      end
    end
    flush_beat();

    fork
      begin
        while (pending.size() != 0 || current_valid) @(negedge clk);
        inject_ops = 0;
        while (ops_expected.size() != 0 && !only_skips_left()) @(negedge clk);
        skipped_ops += ops_expected.size();
        ops_expected = {};
      end
      begin
        repeat (20000) @(negedge clk);
        fail("timeout waiting for the lookup to drain");
      end
    join_any
    disable fork;
    repeat (10) @(negedge clk);

    containment_phase();
    fence_backlog_phase();
    cut_sweep_phase();

    check(arrival_index == sent.size(), "arrival count");
    check(observed_fence_drops == expected_fence_drops, $sformatf(
          "fence drops %0d, expected %0d", observed_fence_drops, expected_fence_drops));
    check(observed_block_drops == expected_block_drops, $sformatf(
          "blocked drops %0d, expected %0d", observed_block_drops, expected_block_drops));
    check(observed_errors.size() == expected_errors.size(), $sformatf(
          "error events %0d, expected %0d", observed_errors.size(), expected_errors.size()));
    for (int i = 0; i < observed_errors.size() && i < expected_errors.size(); i++) begin
      check(observed_errors[i] == expected_errors[i], $sformatf(
            "error %0d code %0d, expected %0d", i, observed_errors[i], expected_errors[i]));
    end
    foreach (model_seq[d]) begin
      check(posted_enq_seq[d] == model_seq[d], $sformatf("posted counter %0d", d));
    end
    for (int i = 0; i < NUM_CELLS; i++) begin
      check(!cell_live[i], $sformatf("cell %0d never freed", i));
    end
    check(ops_expected.size() == 0 && trk_credits == 4, "tracker operations outstanding");
    check(held_expected.size() == 0, "held descriptors not reported to the tracker");
    check(malformed_enqueues == 4, $sformatf("%0d completions off their completer's boundary queued",
                                             malformed_enqueues));
    check(synth_ops > 5 && hold_ops > 5 && held_drops > 5 && trk_ops_done > 20 && skipped_ops > 0,
          $sformatf(
          "too few tracker operations: %0d error completions, %0d dropped, %0d holds, %0d held drops, %0d in all",
          synth_ops,
          skipped_ops,
          hold_ops,
          held_drops,
          trk_ops_done
          ));

    check(epoch_flips > 0, "no release from a fence");
    check(flagged_enqueues >= 4, $sformatf(
          "%0d completions flagged behind a write the fence dropped", flagged_enqueues));
    $display("cycles %0d tlps %0d enqueues %0d drops %0d checks %0d errors %0d", $time / 2,
             sent.size(), enq_count, drop_count, checks, errors);
    $display("fence drops %0d blocked drops %0d unavailable %0d", observed_fence_drops,
             observed_block_drops, unavailable_errors());
    $display("tracker operations %0d, error completions %0d, dropped toward unavailable ports %0d",
             trk_ops_done, synth_ops, skipped_ops);
    $display("held completions freed toward unavailable ports %0d", freed_links);
    check(freed_links > 0, "no held completion was linked toward an unavailable port");
    if (errors == 0 && sent.size() > 0 && checks > 1000) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  kntb_cellbuf_credit #(
      .PORT(PORT)
  ) tb_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_dest_cap        (cfg.port[PORT].dest_cap),
      .cfg_cell_reserve    (cfg.port[PORT].cell_reserve),
      .cfg_desc_reserve    (cfg.port[PORT].desc_reserve),
      .cfg_split_pool      (cfg.port[PORT].split_pool),
      .enable              (credit_enable),
      .restart             (credit_restart),
      .arrival_valid       (arrival_valid),
      .arrival_class       (arrival_class),
      .arrival_data_credits(arrival_data_credits),
      .cell_write          (cell_wr_valid),
      .enq_fire            (enq_header_end),
      .enq_queued          (enq_op == ENQ_QUEUE),
      .enq_dest            (enq_dest),
      .enq_queue_class     (enq_class),
      .enq_tlp_type        (enq_desc.tlp_type),
      .enq_length          (enq_desc.length),
      .header_drop_fire    (header_drop_fire),
      .header_drop_cells   (drop_num_cells),
      .release_valid       (release_valid),
      .release_desc        (release_desc),
      .release_credit_class(release_credit_class),
      .release_cells       (release_cells),
      .release_dest        (release_dest),
      .release_queue_class (release_queue_class),
      .bank_free_count     (bank_free_count),
      .ntb_ctl_rx_credit   (rx_credit),
      .committed_cells     (committed_cells),
      .committed_headers   (committed_headers),
      .headers_in_flight   (headers_in_flight),
      .pool_overcommitted  (pool_overcommitted)
  );

  assign enq_header_end = enq_valid && enq_ready && enq_op inside {ENQ_QUEUE, ENQ_HOLD};
  assign header_drop_fire = drop_valid && drop_ready && !drop_cells_only;
  assign credit_enable = !credit_fenced_q;
  assign credit_restart = credit_fenced_prev_q && !credit_fenced_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free_count[bank] = CELL_CNT_W'(bank_free[bank]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_fenced_q <= 1'b0;
      credit_fenced_prev_q <= 1'b0;
    end else begin
      credit_fenced_q <= fenced;
      credit_fenced_prev_q <= credit_fenced_q;
    end
  end

  // queued descriptors are freed a few cycles later, one per cycle
  always @(posedge clk) begin
    if (rst_n) begin
      credit_cycle++;
      if (enq_valid && enq_ready && enq_op == ENQ_QUEUE) begin
        queued_descs.push_back('{
            credit_class: tlp_class(enq_desc.tlp_type),
            queue_class: enq_class,
            dest: enq_dest,
            cells: tlp_has_data(enq_desc.tlp_type) ?
                (int'(data_credits(enq_desc.length)) + 3) / 4 : 0,
            cycle: credit_cycle
        });
      end
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (credit_restart) begin
          granted_hdr[cls]  = 0;
          granted_data[cls] = 0;
        end else begin
          granted_hdr[cls]  += int'(rx_credit[cls].hdr);
          granted_data[cls] += int'(rx_credit[cls].data);
        end
      end
    end
  end

  // while fenced, the idle flag means every completion received whole was looked up
  always @(negedge clk) begin
    if (rst_n && lookup_idle && credit_fenced_q && credit_fenced_prev_q) begin
      idle_checks++;
      check(lookups_pushed == expected_lookups, $sformatf(
            "ingress idle toward the tracker with %0d of %0d completions looked up",
            lookups_pushed, expected_lookups));
    end
  end

  always @(negedge clk) begin
    release_valid <= '0;
    release_desc <= '0;
    if (rst_n && queued_descs.size() != 0 && credit_cycle - queued_descs[0].cycle > 8) begin
      queued_desc_t released;
      released = queued_descs.pop_front();
      release_valid[kntb_cellbuf_pkg::INTERNAL_FREE] <= 1'b1;
      release_desc[kntb_cellbuf_pkg::INTERNAL_FREE] <= 1'b1;
      release_credit_class[kntb_cellbuf_pkg::INTERNAL_FREE] <= released.credit_class;
      release_cells[kntb_cellbuf_pkg::INTERNAL_FREE] <= TLP_CELL_CNT_W'(
          released.cells > MAX_TLP_CELLS ? MAX_TLP_CELLS : released.cells);
      release_dest[kntb_cellbuf_pkg::INTERNAL_FREE] <= released.dest;
      release_queue_class[kntb_cellbuf_pkg::INTERNAL_FREE] <= released.queue_class;
    end
  end

endmodule
