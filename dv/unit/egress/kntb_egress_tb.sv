`timescale 1ns / 1ps

module kntb_egress_tb;

  import kntb_pkg::*;

  localparam int unsigned PORT = 0;
  localparam logic [ID_W-1:0] BRIDGE_BDF = 16'h0a08;
  localparam int unsigned DESC_LATENCY = 2;
  localparam int unsigned CELL_LATENCY = 2;
  localparam int unsigned FAIR_WARMUP = 2000;
  localparam int unsigned FAIR_CYCLES = 40000;
  localparam int unsigned MIXED_PER_SOURCE = 400;
  localparam int unsigned MIXED_INTERNAL = 60;
  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int unsigned BURST_TLPS = 128;
  localparam real BURST_RATE_MIN = 0.95;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;

  logic clk;
  logic rst_n;

  // dut ports
  kntb_port_cfg_t ctl_egr_port_cfg;
  kntb_cfg_t regs_egr_cfg;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty;
  logic [NUM_PORTS-1:0] egr_cbuf_pop_valid;
  kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class;
  logic [NUM_PORTS-1:0] cbuf_egr_pop_credit;
  logic [NUM_PORTS-1:0] cbuf_egr_desc_valid;
  logic [NUM_PORTS-1:0] cbuf_egr_desc_empty;
  kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class;
  kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx;
  kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc;
  logic [NUM_PORTS-1:0] egr_cbuf_rd_valid;
  kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_credit;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_valid;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag;
  kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable;
  logic [NUM_PORTS-1:0] egr_cbuf_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx;
  logic [NUM_PORTS-1:0] egr_cbuf_free_answer;
  kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq;
  logic local_egr_valid;
  kntb_internal_tlp_t local_egr_tlp;
  logic msix_egr_valid;
  kntb_internal_tlp_t msix_egr_tlp;
  logic egr_msix_pop;
  logic egr_local_pop;
  logic [NUM_PORTS-1:0] trk_egr_avail;
  kntb_trk_tag_t trk_egr_free_tag;
  logic egr_trk_alloc_valid;
  kntb_trk_entry_t egr_trk_alloc_entry;
  logic ntb_ctl_tx_valid;
  kntb_beat_t ntb_ctl_tx_data;
  logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr;
  logic ctl_ntb_tx_ready;
  kntb_credit_inc_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit;
  kntb_credit_infinite_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite;
  kntb_err_event_t egr_regs_err;

  kntb_egress #(
      .PORT(PORT)
  ) u_dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ctl_egr_port_cfg           (ctl_egr_port_cfg),
    .regs_egr_cfg               (regs_egr_cfg),
    .cbuf_egr_voq_nonempty      (cbuf_egr_voq_nonempty),
    .egr_cbuf_pop_valid         (egr_cbuf_pop_valid),
    .egr_cbuf_pop_class         (egr_cbuf_pop_class),
    .cbuf_egr_pop_credit        (cbuf_egr_pop_credit),
    .cbuf_egr_desc_valid        (cbuf_egr_desc_valid),
    .cbuf_egr_desc_empty        (cbuf_egr_desc_empty),
    .cbuf_egr_desc_class        (cbuf_egr_desc_class),
    .cbuf_egr_desc_idx          (cbuf_egr_desc_idx),
    .cbuf_egr_desc              (cbuf_egr_desc),
    .egr_cbuf_rd_valid          (egr_cbuf_rd_valid),
    .egr_cbuf_rd_ptr            (egr_cbuf_rd_ptr),
    .egr_cbuf_rd_tag            (egr_cbuf_rd_tag),
    .cbuf_egr_rd_credit         (cbuf_egr_rd_credit),
    .cbuf_egr_rd_valid          (cbuf_egr_rd_valid),
    .cbuf_egr_rd_tag            (cbuf_egr_rd_tag),
    .cbuf_egr_rd_data           (cbuf_egr_rd_data),
    .cbuf_egr_rd_uncorrectable  (cbuf_egr_rd_uncorrectable),
    .egr_cbuf_free_valid        (egr_cbuf_free_valid),
    .egr_cbuf_free_idx          (egr_cbuf_free_idx),
    .egr_cbuf_free_answer       (egr_cbuf_free_answer),
    .ing_egr_posted_enq_seq     (ing_egr_posted_enq_seq),
    .local_egr_valid            (local_egr_valid),
    .local_egr_tlp              (local_egr_tlp),
    .msix_egr_valid             (msix_egr_valid),
    .msix_egr_tlp               (msix_egr_tlp),
    .egr_msix_pop               (egr_msix_pop),
    .egr_local_pop              (egr_local_pop),
    .trk_egr_avail              (trk_egr_avail),
    .trk_egr_free_tag           (trk_egr_free_tag),
    .egr_trk_alloc_valid        (egr_trk_alloc_valid),
    .egr_trk_alloc_entry        (egr_trk_alloc_entry),
    .ntb_ctl_tx_valid           (ntb_ctl_tx_valid),
    .ntb_ctl_tx_data            (ntb_ctl_tx_data),
    .ntb_ctl_tx_sop             (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr             (ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready           (ctl_ntb_tx_ready),
    .ctl_ntb_tx_credit          (ctl_ntb_tx_credit),
    .ctl_ntb_tx_credit_infinite (ctl_ntb_tx_credit_infinite),
    .egr_regs_err               (egr_regs_err)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // expected tlp as the reference model sees it
  typedef struct {
    int source;
    int serial;
    kntb_class_e tlp_class;
    kntb_desc_t desc;
    int writes_before[NUM_PORTS];
    logic internal;
    kntb_tlp_hdr_t internal_hdr;
  } tb_tlp_t;

  typedef struct {
    kntb_class_e tlp_class;
    logic empty;
    kntb_desc_idx_t idx;
    kntb_desc_t desc;
    int delay;
  } tb_return_t;

  typedef struct {
    kntb_cell_ptr_t ptr;
    logic [CELL_RD_TAG_W-1:0] tag;
    int delay;
  } tb_cell_return_t;

  // stimulus state
  kntb_desc_t voq[NUM_PORTS][NUM_CLASSES][$];
  kntb_desc_idx_t voq_idx[NUM_PORTS][NUM_CLASSES][$];
  tb_return_t desc_pipe[NUM_PORTS][$];
  kntb_class_e pop_queue[NUM_PORTS][$];
  tb_cell_return_t read_queue[NUM_PORTS][$];
  int cells_left[NUM_PORTS][NUM_DESCS];
  int cell_owner[NUM_PORTS][NUM_CELLS];
  logic cell_busy[NUM_PORTS][NUM_CELLS];
  int empty_answers;
  tb_cell_return_t cell_pipe[NUM_PORTS][$];
  kntb_desc_idx_t free_idx[NUM_PORTS][$];
  logic idx_busy[NUM_PORTS][NUM_DESCS];
  tb_tlp_t by_id[int];
  kntb_internal_tlp_t internal_queue[$];
  kntb_internal_tlp_t msix_queue[$];
  int internal_ids[$];
  int writes_enqueued[NUM_PORTS];
  int writes_sent[NUM_PORTS];
  int serial_next;
  int cell_next;
  int cycle;
  int outstanding;
  longint fair_bytes[NUM_PORTS];
  logic measuring;
  int gnt_percent;
  int ready_percent;
  int avail_percent;
  int cell_gnt_percent;
  logic burst_active;
  int burst_count;
  int burst_first;
  int burst_last;

  // reference state at the transmit port
  int write_piece[int];
  int credit_given_hdr[NUM_CLASSES];
  int credit_given_data[NUM_CLASSES];
  int credit_used_hdr[NUM_CLASSES];
  int credit_used_data[NUM_CLASSES];
  int credit_limit_hdr;
  int credit_limit_data;
  int credit_return_hdr[NUM_CLASSES][$];
  int credit_return_data[NUM_CLASSES][$];
  kntb_trk_entry_t alloc_by_tag[int];
  int tlps_sent;
  int pieces_sent;
  int split_writes;

  function automatic int id_of(input int source, input int serial);
    return source * 65536 + serial;
  endfunction

  function automatic int lowest_set(input logic [3:0] be);
    for (int i = 0; i < 4; i++) if (be[i]) return i;
    return 0;
  endfunction

  function automatic int highest_set(input logic [3:0] be);
    for (int i = 3; i >= 0; i--) if (be[i]) return i;
    return 0;
  endfunction

  // pcie byte count of a read, from the enabled byte span
  function automatic int expected_byte_count(input int dws, input logic [3:0] first_be,
                                             input logic [3:0] last_be);
    if (dws == 1) begin
      if (first_be == 4'h0) return 1;
      return highest_set(first_be) - lowest_set(first_be) + 1;
    end
    return dws * 4 - lowest_set(first_be) - (3 - highest_set(last_be));
  endfunction

  function automatic int credits_of(input int dws);
    return (dws + 3) / 4;
  endfunction

  function automatic int mps_bytes();
    case (ctl_egr_port_cfg.max_payload)
      3'd0: return 128;
      3'd1: return 256;
      default: return 512;
    endcase
  endfunction

  // build and enqueue one tlp of a peer source
  task automatic enqueue(input int source, input kntb_class_e cls, input int dws,
                         input logic order_free);
    kntb_desc_t desc;
    tb_tlp_t tlp;
    int serial;
    int cells;
    logic [ADDR_W-1:0] byte_addr;
    logic [3:0] first_be;
    logic [3:0] last_be;

    serial = serial_next;
    serial_next++;
    desc = '0;
    first_be = 4'($urandom_range(1, 15));
    last_be = (dws == 1) ? 4'h0 : 4'($urandom_range(1, 15));
    byte_addr = {8'(source), 16'(serial), 28'h0, 12'($urandom_range(0, 4096 - dws * 4 - 1))};
    byte_addr[1:0] = 2'b00;

    desc.addr = byte_addr[ADDR_W-1:2];
    desc.length = LEN_W'(dws);
    desc.first_be = first_be;
    desc.last_be = last_be;
    desc.tc = 3'($urandom_range(0, 7));
    desc.attr.ns = 1'($urandom_range(0, 1));
    desc.requester_id = {2'(source), 14'(serial)};
    desc.tag = 10'($urandom_range(0, 1023));

    case (cls)
      CLS_P: begin
        desc.tlp_type = TLP_MWR;
        writes_enqueued[source]++;
        ing_egr_posted_enq_seq[source] = kntb_seq_t'(writes_enqueued[source]);
        desc.stamp = kntb_seq_t'(writes_enqueued[source]);
      end
      CLS_NP: begin
        desc.tlp_type = TLP_MRD;
        desc.stamp = kntb_seq_t'(writes_enqueued[source]);
      end
      default: begin
        desc.tlp_type = ($urandom_range(0, 3) == 0) ? TLP_CPL : TLP_CPLD;
        desc.stamp = kntb_seq_t'(writes_enqueued[source]);
        desc.order_free = order_free;
        desc.attr.ro = order_free;
        desc.byte_count = BC_W'($urandom_range(1, 4096));
        desc.lower_addr = LA_W'($urandom_range(0, 127));
        desc.cpl_status = CPL_SC;
        if (desc.tlp_type == TLP_CPL) desc.length = LEN_W'(1);
      end
    endcase

    cells = tlp_has_data(desc.tlp_type) ? (int'(dws) * 4 + 63) / 64 : 0;
    for (int i = 0; i < cells; i++) begin
      for (int tries = 0; cell_busy[source][cell_next]; tries++) begin
        cell_next = (cell_next + 1) % NUM_CELLS;
        if (tries % NUM_CELLS == NUM_CELLS - 1) begin
          @(posedge clk);
          #0.1;
        end
      end
      cell_busy[source][cell_next] = 1'b1;
      desc.cells[i] = CELL_W'(cell_next);
      cell_next = (cell_next + 1) % NUM_CELLS;
    end

    tlp.source = source;
    tlp.serial = serial;
    tlp.tlp_class = cls;
    tlp.desc = desc;
    tlp.internal = 1'b0;
    tlp.internal_hdr = '0;
    for (int q = 0; q < NUM_PORTS; q++) tlp.writes_before[q] = writes_enqueued[q];
    if (cls == CLS_P) tlp.writes_before[source]--;
    by_id[id_of(source, serial)] = tlp;
    outstanding++;

    voq[source][cls].push_back(desc);
    voq_idx[source][cls].push_back(free_idx[source].pop_front());
  endtask

  // internal tlps are stamped over every peer when built
  task automatic enqueue_internal(input logic msix);
    kntb_internal_tlp_t tlp;
    tb_tlp_t model;
    int serial;

    serial = serial_next;
    serial_next++;
    tlp = '0;
    if (msix) begin
      tlp.hdr.tlp_type = TLP_MWR;
      tlp.hdr.addr = {8'(PORT), 16'(serial), 28'h0, 12'hfe0};
      tlp.hdr.length = LEN_W'(1);
      tlp.hdr.first_be = 4'hf;
      tlp.data = 64'(serial);
    end else begin
      tlp.hdr.tlp_type = TLP_CPLD;
      tlp.hdr.requester_id = {2'(PORT), 14'(serial)};
      tlp.hdr.length = LEN_W'(2);
      tlp.hdr.byte_count = BC_W'(8);
      tlp.data = {32'(serial), 32'(serial)};
    end
    for (int q = 0; q < NUM_PORTS; q++) tlp.stamp[q] = SEQ_W'(writes_enqueued[q]);

    model.source = PORT;
    model.serial = serial;
    model.tlp_class = tlp_class(tlp.hdr.tlp_type);
    model.desc = '0;
    model.internal = 1'b1;
    model.internal_hdr = tlp.hdr;
    // msi-x writes of the own port count as its posted writes, so an internal
    // completion is checked against every msi-x write queued before it
    for (int q = 0; q < NUM_PORTS; q++) model.writes_before[q] = writes_enqueued[q];
    by_id[id_of(PORT, serial)] = model;
    outstanding++;
    if (msix) begin
      writes_enqueued[PORT]++;
      msix_queue.push_back(tlp);
    end else begin
      internal_queue.push_back(tlp);
    end
  endtask

  // the first error ends the run, so a broken design cannot flood the log
  task automatic fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    $display("TEST FAILED");
    $fatal(1);
  endtask

  // header seen on the link against the reference model
  task automatic check_header(input kntb_tlp_hdr_t hdr);
    int source;
    int serial;
    int key;
    tb_tlp_t tlp;
    kntb_class_e cls;
    int dws;

    cls = tlp_class(hdr.tlp_type);
    dws = (hdr.length == '0) ? 1024 : int'(hdr.length);
    if (cls == CLS_CPL) begin
      source = int'(hdr.requester_id[15:14]);
      serial = int'(hdr.requester_id[13:0]);
    end else begin
      source = int'(hdr.addr[63:56]);
      serial = int'(hdr.addr[55:40]);
    end
    key = id_of(source, serial);
    if (!by_id.exists(key)) begin
      fail($sformatf("unknown tlp type %0d addr %h rid %h", hdr.tlp_type, hdr.addr, hdr.requester_id
           ));
      return;
    end
    tlp = by_id[key];

    credit_used_hdr[cls]++;
    if (tlp_has_data(hdr.tlp_type)) credit_used_data[cls] += credits_of(dws);
    if (!ctl_ntb_tx_credit_infinite[cls].hdr && credit_used_hdr[cls] > credit_given_hdr[cls])
      fail($sformatf("header credits of class %0d exceeded", cls));
    if (!ctl_ntb_tx_credit_infinite[cls].data && credit_used_data[cls] > credit_given_data[cls])
      fail($sformatf("data credits of class %0d exceeded", cls));
    credit_return_hdr[cls].push_back(1);
    credit_return_data[cls].push_back(tlp_has_data(hdr.tlp_type) ? credits_of(dws) : 0);

    // ordering against posted writes of every pair it must not pass
    if (cls != CLS_P && !(tlp.desc.order_free)) begin
      if (tlp.internal) begin
        for (int q = 0; q < NUM_PORTS; q++)
        if (writes_sent[q] < tlp.writes_before[q])
          fail($sformatf("internal tlp %0d passed posted writes of source %0d", serial, q));
      end else if (writes_sent[source] < tlp.writes_before[source]) begin
        fail($sformatf(
             "tlp %0d of source %0d passed a posted write (%0d sent, %0d needed)",
             serial,
             source,
             writes_sent[source],
             tlp.writes_before[source]
             ));
      end
    end

    if (tlp.internal) begin
      kntb_tlp_hdr_t want;
      want = tlp.internal_hdr;
      if (cls == CLS_CPL) want.completer_id = BRIDGE_BDF;
      else want.requester_id = BRIDGE_BDF;
      if (hdr != want) fail($sformatf("internal header mismatch %0d", serial));
      if (cls == CLS_P && tlp.writes_before[PORT] != writes_sent[PORT])
        fail($sformatf("msi-x write %0d out of order", serial));
      if (cls == CLS_P) writes_sent[PORT]++;
      by_id.delete(key);
      outstanding--;
      tlps_sent++;
      pieces_sent++;
    end else if (cls == CLS_P) begin
      int piece;
      int mps_dws;
      int total;
      int pieces;
      int piece_dws;
      logic [ADDR_W-1:2] want_addr;
      logic [3:0] want_first;
      logic [3:0] want_last;

      if (tlp.writes_before[source] != writes_sent[source])
        fail($sformatf("posted write %0d of source %0d out of order", serial, source));
      piece = write_piece.exists(key) ? write_piece[key] : 0;
      mps_dws = mps_bytes() / 4;
      total = int'(tlp.desc.length);
      pieces = (total + mps_dws - 1) / mps_dws;
      piece_dws = (piece == pieces - 1) ? total - piece * mps_dws : mps_dws;
      want_addr = tlp.desc.addr + (ADDR_W - 2)'(piece * mps_dws);
      if (pieces == 1) begin
        want_first = tlp.desc.first_be;
        want_last  = tlp.desc.last_be;
      end else if (piece == 0) begin
        want_first = tlp.desc.first_be;
        want_last  = 4'hf;
      end else if (piece == pieces - 1) begin
        want_first = (piece_dws == 1) ? tlp.desc.last_be : 4'hf;
        want_last  = (piece_dws == 1) ? 4'h0 : tlp.desc.last_be;
      end else begin
        want_first = 4'hf;
        want_last  = 4'hf;
      end
      if (hdr.addr[ADDR_W-1:2] != want_addr || dws != piece_dws || hdr.first_be != want_first ||
          hdr.last_be != want_last || hdr.requester_id != BRIDGE_BDF || hdr.tc != tlp.desc.tc)
        fail($sformatf(
             "write %0d piece %0d: addr %h len %0d be %h/%h, want %h %0d %h/%h",
             serial,
             piece,
             hdr.addr,
             dws,
             hdr.first_be,
             hdr.last_be,
             {
               want_addr, 2'b00
             },
             piece_dws,
             want_first,
             want_last
             ));
      if (measuring) fair_bytes[source] += dws * 4;
      pieces_sent++;
      if (piece == pieces - 1) begin
        if (pieces > 1) split_writes++;
        write_piece.delete(key);
        writes_sent[source]++;
        by_id.delete(key);
        outstanding--;
        tlps_sent++;
      end else begin
        write_piece[key] = piece + 1;
      end
    end else if (cls == CLS_NP) begin
      kntb_trk_entry_t entry;
      if (!alloc_by_tag.exists(int'(hdr.tag))) begin
        fail($sformatf("read %0d sent with tag %h that was never allocated", serial, hdr.tag));
      end else begin
        entry = alloc_by_tag[int'(hdr.tag)];
        alloc_by_tag.delete(int'(hdr.tag));
        if (entry.source != kntb_port_t'(source) || entry.requester_id != tlp.desc.requester_id ||
            entry.tag != tlp.desc.tag || entry.tc != tlp.desc.tc || entry.attr != tlp.desc.attr ||
            int'(entry.byte_count) != expected_byte_count(
                int'(tlp.desc.length), tlp.desc.first_be, tlp.desc.last_be
            ) || entry.lower_addr != {tlp.desc.addr[6:2], 2'(lowest_set(
                tlp.desc.first_be
            ))})
          fail($sformatf("tracker entry of read %0d wrong (bc %0d)", serial, entry.byte_count));
      end
      if (hdr.requester_id != BRIDGE_BDF || hdr.addr[ADDR_W-1:2] != tlp.desc.addr ||
          hdr.length != tlp.desc.length || hdr.first_be != tlp.desc.first_be ||
          hdr.last_be != tlp.desc.last_be)
        fail($sformatf("read %0d header wrong", serial));
      by_id.delete(key);
      outstanding--;
      tlps_sent++;
      pieces_sent++;
    end else begin
      if (hdr.completer_id != BRIDGE_BDF || hdr.tag != tlp.desc.tag ||
          hdr.byte_count != tlp.desc.byte_count || hdr.lower_addr != tlp.desc.lower_addr ||
          hdr.length != tlp.desc.length || hdr.tlp_type != tlp.desc.tlp_type)
        fail($sformatf("completion %0d header wrong", serial));
      by_id.delete(key);
      outstanding--;
      tlps_sent++;
      pieces_sent++;
    end
  endtask

  // source buffers: requests enter an input register and wait in the
  // buffer's slots, one pop and one cell read granted per cycle at most
  logic [NUM_PORTS-1:0] desc_gnt_allow;
  logic [NUM_PORTS-1:0] cell_gnt_allow;

  // tracker: one allocation per cycle, generations 1 to 3
  task automatic tracker_step();
    if (egr_trk_alloc_valid) begin
      if (!trk_egr_avail[egr_trk_alloc_entry.source])
        fail("tracker allocation without an available entry");
      alloc_by_tag[int'(ctl_egr_port_cfg.tag10_enable ? trk_egr_free_tag :
                        TAG_W'(trk_egr_free_tag.index))] = egr_trk_alloc_entry;
      if (trk_egr_free_tag.index == '1) begin
        trk_egr_free_tag.generation <= (trk_egr_free_tag.generation == 2'd3) ? 2'd1 :
            trk_egr_free_tag.generation + 2'd1;
      end
      trk_egr_free_tag.index <= trk_egr_free_tag.index + 1'b1;
    end
    for (int q = 0; q < NUM_PORTS; q++) trk_egr_avail[q] <= ($urandom_range(0, 99) < avail_percent);
  endtask

  // controller: credits come back some cycles after each tlp
  task automatic controller_step();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int hdr_inc;
      int data_inc;
      hdr_inc  = 0;
      data_inc = 0;
      if (credit_given_hdr[c] - credit_used_hdr[c] < credit_limit_hdr)
        hdr_inc = (credit_limit_hdr - (credit_given_hdr[c] - credit_used_hdr[c]) > 15) ? 15 :
            credit_limit_hdr - (credit_given_hdr[c] - credit_used_hdr[c]);
      if (credit_given_data[c] - credit_used_data[c] < credit_limit_data)
        data_inc = (credit_limit_data - (credit_given_data[c] - credit_used_data[c]) > 255) ? 255 :
            credit_limit_data - (credit_given_data[c] - credit_used_data[c]);
      if ($urandom_range(0, 3) != 0) begin
        hdr_inc  = 0;
        data_inc = 0;
      end
      credit_given_hdr[c] += hdr_inc;
      credit_given_data[c] += data_inc;
      ctl_ntb_tx_credit[c].hdr  <= HDR_CREDIT_INC_W'(hdr_inc);
      ctl_ntb_tx_credit[c].data <= DATA_CREDIT_INC_W'(data_inc);
    end
    ctl_ntb_tx_ready <= ($urandom_range(0, 99) < ready_percent);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // transmit monitor
      if (ntb_ctl_tx_valid && ctl_ntb_tx_ready) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (ntb_ctl_tx_sop[slot]) check_header(ntb_ctl_tx_hdr[slot]);
          if (ntb_ctl_tx_sop[slot] && burst_active) begin
            if (burst_count == 0) burst_first = cycle;
            burst_last = cycle;
            burst_count++;
          end
        end
      end

      // descriptor pops and answers
      for (int q = 0; q < NUM_PORTS; q++) begin
        cbuf_egr_desc_valid[q] <= 1'b0;
        cbuf_egr_desc_empty[q] <= 1'b0;
        if (desc_pipe[q].size() > 0 && desc_pipe[q][0].delay == 0) begin
          tb_return_t ret;
          ret = desc_pipe[q].pop_front();
          cbuf_egr_desc_valid[q] <= 1'b1;
          cbuf_egr_desc_empty[q] <= ret.empty;
          cbuf_egr_desc_class[q] <= ret.tlp_class;
          cbuf_egr_desc_idx[q] <= ret.empty ? kntb_desc_idx_t'($urandom) : ret.idx;
          cbuf_egr_desc[q] <= ret.empty ? kntb_desc_t'({8{$urandom}}) : ret.desc;
        end
        for (int i = 0; i < desc_pipe[q].size(); i++)
        if (desc_pipe[q][i].delay > 0) desc_pipe[q][i].delay--;

        cbuf_egr_pop_credit[q] <= 1'b0;
        if (pop_queue[q].size() > 0 && desc_gnt_allow[q]) begin
          tb_return_t ret;
          ret.tlp_class = pop_queue[q].pop_front();
          ret.empty = voq[q][ret.tlp_class].size() == 0;
          ret.desc = '0;
          ret.idx = '0;
          if (ret.empty) begin
            empty_answers++;
          end else begin
            ret.desc = voq[q][ret.tlp_class].pop_front();
            ret.idx = voq_idx[q][ret.tlp_class].pop_front();
            idx_busy[q][ret.idx] = 1'b1;
            cells_left[q][ret.idx] = tlp_has_data(ret.desc.tlp_type) ?
                (int'(length_dws(ret.desc.length)) * 4 + 63) / 64 : 0;
            for (int i = 0; i < cells_left[q][ret.idx]; i++)
            cell_owner[q][ret.desc.cells[i]] = int'(ret.idx);
          end
          ret.delay = DESC_LATENCY - 1 + $urandom_range(0, 1);
          if (desc_pipe[q].size() > 0 && desc_pipe[q][$].delay > ret.delay)
            ret.delay = desc_pipe[q][$].delay;
          desc_pipe[q].push_back(ret);
          cbuf_egr_pop_credit[q] <= 1'b1;
        end
        if (egr_cbuf_pop_valid[q]) begin
          if (q == PORT) fail("descriptor pop from the own buffer");
          if (pop_queue[q].size() >= CBUF_POP_SLOTS)
            fail($sformatf("pop slots of source %0d overrun", q));
          pop_queue[q].push_back(egr_cbuf_pop_class[q]);
        end
        for (int c = 0; c < NUM_CLASSES; c++)
        cbuf_egr_voq_nonempty[q][c] <= voq[q][c].size() > 0;

        // descriptor frees
        if (egr_cbuf_free_valid[q]) begin
          if (egr_cbuf_free_answer[q]) fail("descriptor answered instead of freed");
          if (!idx_busy[q][egr_cbuf_free_idx[q]])
            fail($sformatf("descriptor %0d of source %0d freed twice", egr_cbuf_free_idx[q], q));
          if (cells_left[q][egr_cbuf_free_idx[q]] != 0)
            fail($sformatf("descriptor %0d of source %0d freed with %0d cells unread",
                           egr_cbuf_free_idx[q], q, cells_left[q][egr_cbuf_free_idx[q]]));
          idx_busy[q][egr_cbuf_free_idx[q]] = 1'b0;
          free_idx[q].push_back(egr_cbuf_free_idx[q]);
        end

        // cell reads
        cbuf_egr_rd_valid[q] <= 1'b0;
        if (cell_pipe[q].size() > 0 && cell_pipe[q][0].delay == 0) begin
          tb_cell_return_t ret;
          ret = cell_pipe[q].pop_front();
          cbuf_egr_rd_valid[q] <= 1'b1;
          cbuf_egr_rd_tag[q]   <= ret.tag;
          cbuf_egr_rd_data[q]  <= {16{23'(q), ret.ptr}};
        end
        for (int i = 0; i < cell_pipe[q].size(); i++)
        if (cell_pipe[q][i].delay > 0) cell_pipe[q][i].delay--;

        cbuf_egr_rd_credit[q] <= 1'b0;
        if (read_queue[q].size() > 0 && cell_gnt_allow[q]) begin
          tb_cell_return_t ret;
          ret = read_queue[q].pop_front();
          ret.delay = CELL_LATENCY - 1;
          if (!cell_busy[q][ret.ptr] || cells_left[q][cell_owner[q][ret.ptr]] == 0)
            fail($sformatf("cell %0d of source %0d read twice", ret.ptr, q));
          cell_busy[q][ret.ptr] = 1'b0;
          cells_left[q][cell_owner[q][ret.ptr]]--;
          cell_pipe[q].push_back(ret);
          cbuf_egr_rd_credit[q] <= 1'b1;
        end
        if (egr_cbuf_rd_valid[q]) begin
          tb_cell_return_t ret;
          if (q == PORT) fail("cell read from the own buffer");
          if (read_queue[q].size() >= CBUF_RD_SLOTS)
            fail($sformatf("read slots of source %0d overrun", q));
          ret.ptr = egr_cbuf_rd_ptr[q];
          ret.tag = egr_cbuf_rd_tag[q];
          ret.delay = 0;
          read_queue[q].push_back(ret);
        end
      end

      // internal source
      if (egr_local_pop) begin
        if (internal_queue.size() == 0) fail("internal source popped while empty");
        else void'(internal_queue.pop_front());
      end

      local_egr_valid <= internal_queue.size() > 0;
      if (internal_queue.size() > 0) local_egr_tlp <= internal_queue[0];

      if (egr_msix_pop) begin
        if (msix_queue.size() == 0) fail("msi-x queue popped while empty");
        else void'(msix_queue.pop_front());
      end
      msix_egr_valid <= msix_queue.size() > 0;
      if (msix_queue.size() > 0) msix_egr_tlp <= msix_queue[0];

      for (int q = 0; q < NUM_PORTS; q++) begin
        desc_gnt_allow[q] <= ($urandom_range(0, 99) < gnt_percent);
        cell_gnt_allow[q] <= ($urandom_range(0, 99) < cell_gnt_percent);
      end
      tracker_step();
      controller_step();
    end
  end

  task automatic wait_drain(input int limit);
    int start;
    start = cycle;
    while (outstanding > 0 && cycle - start < limit) @(posedge clk);
    if (outstanding > 0) fail($sformatf("%0d tlps never sent", outstanding));
  endtask

  task automatic keep_backlog(input int source, input int bytes, input int depth);
    while (voq[source][CLS_P].size() < depth && free_idx[source].size() > 8)
      enqueue(source, CLS_P, bytes / 4, 1'b0);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog expired with %0d tlps outstanding", outstanding));
  end

  initial begin
    int share_errors;
    longint total;

    cycle = 0;
    serial_next = 1;
    cell_next = 0;
    outstanding = 0;
    measuring = 1'b0;
    tlps_sent = 0;
    pieces_sent = 0;
    split_writes = 0;
    gnt_percent = 100;
    ready_percent = 100;
    avail_percent = 100;
    cell_gnt_percent = 90;
    burst_active = 1'b0;
    burst_count = 0;
    burst_first = 0;
    burst_last = 0;
    credit_limit_hdr = 32;
    credit_limit_data = 512;
    for (int q = 0; q < NUM_PORTS; q++) begin
      writes_enqueued[q] = 0;
      writes_sent[q] = 0;
      fair_bytes[q] = 0;
      for (int i = 0; i < NUM_DESCS; i++) begin
        free_idx[q].push_back(kntb_desc_idx_t'(i));
        idx_busy[q][i] = 1'b0;
      end
      for (int i = 0; i < NUM_CELLS; i++) cell_busy[q][i] = 1'b0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credit_given_hdr[c]  = 0;
      credit_given_data[c] = 0;
      credit_used_hdr[c]   = 0;
      credit_used_data[c]  = 0;
    end

    rst_n = 1'b0;
    ctl_egr_port_cfg = '0;
    ctl_egr_port_cfg.bdf = BRIDGE_BDF;
    ctl_egr_port_cfg.max_payload = 3'd1;
    ctl_egr_port_cfg.tag10_enable = 1'b1;
    regs_egr_cfg = '0;
    regs_egr_cfg.port[PORT].weight[1] = 4'd4;
    regs_egr_cfg.port[PORT].weight[2] = 4'd2;
    regs_egr_cfg.port[PORT].weight[3] = 4'd1;
    cbuf_egr_voq_nonempty = '0;
    cbuf_egr_pop_credit = '0;
    cbuf_egr_desc_valid = '0;
    cbuf_egr_desc_empty = '0;
    cbuf_egr_desc_class = '{default: CLS_P};
    cbuf_egr_desc_idx = '0;
    cbuf_egr_desc = '0;
    cbuf_egr_rd_credit = '0;
    cbuf_egr_rd_valid = '0;
    cbuf_egr_rd_tag = '0;
    cbuf_egr_rd_data = '0;
    cbuf_egr_rd_uncorrectable = '0;
    empty_answers = 0;
    ing_egr_posted_enq_seq = '0;
    local_egr_valid = 1'b0;
    local_egr_tlp = '0;
    msix_egr_valid = 1'b0;
    msix_egr_tlp = '0;
    trk_egr_avail = '1;
    trk_egr_free_tag = '{generation: 2'd1, index: '0};
    ctl_ntb_tx_ready = 1'b1;
    ctl_ntb_tx_credit = '0;
    ctl_ntb_tx_credit_infinite = '0;
    desc_gnt_allow = '1;
    cell_gnt_allow = '1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // shares at weights 4:2:1, 256-byte writes
    for (int n = 0; n < FAIR_WARMUP + FAIR_CYCLES; n++) begin
      @(posedge clk);
      #0.1;
      for (int q = 1; q < NUM_PORTS; q++) keep_backlog(q, 256, 6);
      measuring = (n >= FAIR_WARMUP);
    end
    measuring = 1'b0;
    wait_drain(20000);

    total = fair_bytes[1] + fair_bytes[2] + fair_bytes[3];
    share_errors = 0;
    for (int q = 1; q < NUM_PORTS; q++) begin
      real share;
      real want;
      share = real'(fair_bytes[q]) / real'(total);
      want  = real'(regs_egr_cfg.port[PORT].weight[q]) / 7.0;
      $display("source %0d share %.4f want %.4f", q, share, want);
      if (share > want * 1.05 || share < want * 0.95) share_errors++;
    end
    if (share_errors != 0) fail("weighted shares off by more than 5%");
    if (real'(total) < 0.9 * real'(FAIR_CYCLES) * 64.0)
      fail($sformatf("link utilization too low: %0d bytes in %0d cycles", total, FAIR_CYCLES));

    // mixed traffic, max payload 128, tight credits and backpressure
    @(posedge clk);
    ctl_egr_port_cfg.max_payload = 3'd0;
    regs_egr_cfg.port[PORT].weight = '0;
    regs_egr_cfg.port[PORT].bucket_rate[2] = 8'd64;
    regs_egr_cfg.port[PORT].bucket_depth[2] = 16'd1024;
    credit_limit_hdr = 6;
    credit_limit_data = 20;
    gnt_percent = 70;
    ready_percent = 75;
    avail_percent = 80;
    for (int n = 0; n < MIXED_PER_SOURCE; n++) begin
      for (int q = 1; q < NUM_PORTS; q++) begin
        int pick;
        pick = $urandom_range(0, 9);
        while (free_idx[q].size() < 16) @(posedge clk);
        #0.1;
        if (pick < 5) enqueue(q, CLS_P, $urandom_range(1, 128), 1'b0);
        else if (pick < 7)
          enqueue(q, CLS_NP, ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 128), 1'b0);
        else enqueue(q, CLS_CPL, $urandom_range(1, 32), pick == 9);
      end
      if (n % (MIXED_PER_SOURCE / MIXED_INTERNAL) == 0) enqueue_internal($urandom_range(0, 1));
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    wait_drain(TIMEOUT_CYCLES);

    // back-to-back one-dw tlps of one source and class
    credit_limit_hdr = 64;
    credit_limit_data = 512;
    gnt_percent = 100;
    ready_percent = 100;
    avail_percent = 100;
    cell_gnt_percent = 100;
    repeat (64) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real rate;
      @(posedge clk);
      #0.1;
      burst_count  = 0;
      burst_active = 1'b1;
      for (int n = 0; n < BURST_TLPS; n++) enqueue(1, kntb_class_e'(c), 1, 1'b0);
      wait_drain(20000);
      burst_active = 1'b0;
      rate = real'(burst_count) / real'(burst_last - burst_first + 1);
      $display("class %0d: %0d tlps of one source in %0d cycles, %.3f per cycle", c, burst_count,
               burst_last - burst_first + 1, rate);
      if (burst_count != BURST_TLPS || rate < BURST_RATE_MIN)
        fail($sformatf("class %0d does not send one tlp per cycle from one source", c));
    end

    $display("cycles %0d tlps %0d pieces %0d split writes %0d", cycle, tlps_sent, pieces_sent,
             split_writes);
    if (split_writes == 0) fail("no posted write was split");
    $display("TEST PASSED");
    $finish;
  end

endmodule
