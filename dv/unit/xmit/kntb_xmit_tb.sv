module kntb_xmit_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 0;
  localparam int unsigned PAYLOAD_W = MAX_PAYLOAD_BYTES * 8;
  localparam int unsigned RANDOM_PIECES = 4000;
  localparam int unsigned BULK_PIECES = 128;
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned CHAIN_PERCENT = 5;
  localparam int unsigned CHAIN_MAX_DWS = 256;
  localparam int unsigned TAIL_PERCENT = 40;
  localparam int unsigned MAX_TAIL_DWS = 31;

  typedef enum int {
    MODE_RANDOM,
    MODE_BULK_ONE,
    MODE_BULK_ROTATE,
    MODE_BULK_SHIFTED,
    MODE_BULK_JOINED
  } traffic_mode_e;

  typedef struct packed {
    kntb_tlp_hdr_t hdr;
    logic [PAYLOAD_W-1:0] payload;
    logic ecc;
  } expect_tlp_t;

  typedef struct packed {
    int id;
    kntb_desc_idx_t desc_idx;
    logic cells;
  } expect_free_t;

  typedef struct packed {
    longint unsigned due;
    logic [CELL_RD_TAG_W-1:0] tag;
    kntb_beat_t data;
    logic uncorrectable;
  } cell_return_t;

  logic clk;
  logic rst_n;

  logic sched_xmit_valid;
  kntb_piece_t sched_xmit_piece;
  logic xmit_sched_ready;
  logic [NUM_PORTS-1:0] egr_cbuf_rd_valid;
  kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag;
  logic [NUM_PORTS-1:0] egr_cbuf_rd_keep;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_credit;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_valid;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag;
  kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable;
  logic [NUM_PORTS-1:0] egr_cbuf_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx;
  logic [NUM_PORTS-1:0] egr_cbuf_free_answer;
  logic [NUM_PORTS-1:0] egr_cbuf_free_cells;
  logic ntb_ctl_tx_valid;
  kntb_beat_t ntb_ctl_tx_data;
  logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr;
  logic ctl_ntb_tx_ready;
  kntb_err_event_t xmit_regs_err;

  logic [NUM_PORTS-1:0] grant_allow;

  kntb_egress_xmit #(
      .PORT(PORT)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sched_xmit_valid           (sched_xmit_valid),
      .sched_xmit_piece           (sched_xmit_piece),
      .xmit_sched_ready           (xmit_sched_ready),
      .egr_cbuf_rd_valid          (egr_cbuf_rd_valid),
      .egr_cbuf_rd_ptr            (egr_cbuf_rd_ptr),
      .egr_cbuf_rd_tag            (egr_cbuf_rd_tag),
      .egr_cbuf_rd_keep           (egr_cbuf_rd_keep),
      .cbuf_egr_rd_credit         (cbuf_egr_rd_credit),
      .cbuf_egr_rd_valid          (cbuf_egr_rd_valid),
      .cbuf_egr_rd_tag            (cbuf_egr_rd_tag),
      .cbuf_egr_rd_data           (cbuf_egr_rd_data),
      .cbuf_egr_rd_uncorrectable  (cbuf_egr_rd_uncorrectable),
      .egr_cbuf_free_valid        (egr_cbuf_free_valid),
      .egr_cbuf_free_idx          (egr_cbuf_free_idx),
      .egr_cbuf_free_answer       (egr_cbuf_free_answer),
      .egr_cbuf_free_cells        (egr_cbuf_free_cells),
      .ntb_ctl_tx_valid           (ntb_ctl_tx_valid),
      .ntb_ctl_tx_data            (ntb_ctl_tx_data),
      .ntb_ctl_tx_sop             (ntb_ctl_tx_sop),
      .ntb_ctl_tx_hdr             (ntb_ctl_tx_hdr),
      .ctl_ntb_tx_ready           (ctl_ntb_tx_ready),
      .xmit_regs_err              (xmit_regs_err)
  );


  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // knobs of the current phase
  traffic_mode_e mode;
  int unsigned pieces_left;
  int unsigned ready_percent;
  int unsigned grant_percent;
  int unsigned valid_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned uncorrectable_permille;
  int unsigned bulk_latency;

  // behavioural cell buffers
  kntb_beat_t cell_mem[NUM_PORTS][NUM_CELLS];
  bit cell_written[NUM_PORTS][NUM_CELLS];
  bit cell_bad[NUM_PORTS][NUM_CELLS];
  int cell_piece[NUM_PORTS][NUM_CELLS];
  int cell_reads_left[NUM_PORTS][NUM_CELLS];
  bit cell_pinned[NUM_PORTS][NUM_CELLS];
  int unsigned desc_cells[NUM_PORTS][NUM_DESCS][$];
  cell_return_t return_queue[NUM_PORTS][$];
  kntb_cell_ptr_t read_ptr_queue[NUM_PORTS][$];
  logic [CELL_RD_TAG_W-1:0] read_tag_queue[NUM_PORTS][$];
  logic read_keep_queue[NUM_PORTS][$];
  longint unsigned return_last[NUM_PORTS];

  // scoreboard
  expect_tlp_t expect_queue[$];
  expect_free_t free_queue[NUM_PORTS][$];
  kntb_tlp_hdr_t error_queue[$];
  int piece_cells_needed[int];
  int piece_cells_granted[int];
  int next_piece_id;
  int piece_frees;

  // pieces of one completion cut at any dw, offered back to back
  kntb_piece_t chain_piece[$];
  expect_tlp_t chain_expect[$];
  int chain_frees[$];
  bit directed_chain_done;
  int unsigned chains_made;
  int unsigned shared_cells;
  int unsigned keep_reads;
  int join_frees;
  int unsigned tail_chains;
  int unsigned pinned_reads;
  int unsigned cell_frees;
  int unsigned pieces_cleared;
  int unsigned resets_done;
  int unsigned shifted_pieces;
  int unsigned joined_pieces;
  int rotate_source;
  int error_count;
  bit test_passed;

  // reassembly
  bit rx_active;
  kntb_tlp_hdr_t rx_hdr;
  logic [PAYLOAD_W-1:0] rx_payload;
  int rx_bytes;
  int rx_got;
  int unsigned tlps_received;
  int unsigned upper_starts;
  int unsigned ecc_events;
  int unsigned held_beats;

  // measurement
  longint unsigned cycle;
  longint unsigned last_progress;
  bit measure;
  longint unsigned measure_first;
  longint unsigned measure_last;
  longint unsigned measure_beats;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(input string message);
    error_count++;
    if (error_count <= ERROR_LIMIT) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int payload_bytes(input kntb_tlp_hdr_t hdr);
    if (!tlp_has_data(hdr.tlp_type)) begin
      return 0;
    end
    return (hdr.length == '0) ? 4096 : 4 * int'(hdr.length);
  endfunction

  function automatic kntb_tlp_hdr_t random_hdr(input kntb_tlp_type_e tlp_type,
                                               input int unsigned length);
    kntb_tlp_hdr_t hdr;
    hdr.tlp_type = tlp_type;
    hdr.addr = {$urandom, $urandom};
    hdr.requester_id = ID_W'($urandom);
    hdr.tag = TAG_W'($urandom);
    hdr.length = LEN_W'(length);
    hdr.first_be = BE_W'($urandom);
    hdr.last_be = BE_W'($urandom);
    hdr.attr = kntb_attr_t'($urandom);
    hdr.tc = TC_W'($urandom);
    hdr.poisoned = chance(3);
    hdr.completer_id = ID_W'($urandom);
    hdr.cpl_status = chance(50) ? CPL_SC : CPL_UR;
    hdr.byte_count = BC_W'($urandom);
    hdr.lower_addr = LA_W'($urandom);
    return hdr;
  endfunction

  // a descriptor index on the source with no cells held for a later free
  function automatic kntb_desc_idx_t unheld_desc_idx(input int unsigned source);
    kntb_desc_idx_t desc_idx;
    do begin
      desc_idx = DESC_W'($urandom);
    end while (desc_cells[source][desc_idx].size() != 0);
    return desc_idx;
  endfunction

  // a pinned cell is read with keep and released by its descriptor free
  function automatic void pin_cell(input int unsigned source, input int unsigned pointer,
                                   input kntb_desc_idx_t desc_idx);
    cell_pinned[source][pointer] = 1'b1;
    desc_cells[source][desc_idx].push_back(pointer);
  endfunction

  // One completion in fresh cells from dw 0, cut into pieces of any length.
  // A piece that ends inside a cell shares it with the next piece, so the
  // model counts the pieces that read each cell and expects keep on every
  // read of it but the last.
  // A completion that leaves a tail sends the dws before it with every cell
  // kept. The first piece of the next completion of the read joins the tail
  // and frees the tail descriptor together with all its cells.
  function automatic void make_chain(input int unsigned source);
    int unsigned total;
    int unsigned sent;
    int unsigned tail_dws;
    bit tail;
    int unsigned cells;
    int unsigned start;
    int unsigned length;
    int unsigned piece_count;
    int unsigned cut_length[$];
    logic [31:0] payload_dw[$];
    int unsigned pointer_of[$];
    kntb_desc_idx_t desc_idx;

    // the example of a 512-byte completion at lower address 0x20 and a
    // max payload size of 128 bytes comes first
    if (!directed_chain_done) begin
      directed_chain_done = 1'b1;
      total = 128;
      tail = 1'b0;
      tail_dws = 0;
      sent = total;
      cut_length = '{24, 32, 32, 32, 8};
    end else begin
      total = pick(2, CHAIN_MAX_DWS);
      tail = chance(TAIL_PERCENT);
      tail_dws = tail ? pick(1, (total < MAX_TAIL_DWS) ? total : MAX_TAIL_DWS) : 0;
      sent = total - tail_dws;
      start = 0;
      while (start < sent) begin
        length = chance(50) ? 8 * pick(1, 16) : pick(1, MAX_TLP_CELLS * BEAT_DWS);
        if (length > MAX_TLP_CELLS * BEAT_DWS - start % BEAT_DWS) begin
          length = MAX_TLP_CELLS * BEAT_DWS - start % BEAT_DWS;
        end
        if (length > sent - start) begin
          length = sent - start;
        end
        cut_length.push_back(length);
        start += length;
      end
    end
    chains_made++;

    for (int dw = 0; dw < int'(total); dw++) begin
      payload_dw.push_back($urandom);
    end
    cells = (total + BEAT_DWS - 1) / BEAT_DWS;
    for (int index = 0; index < int'(cells); index++) begin
      int unsigned pointer;
      kntb_beat_t  data;
      do begin
        pointer = $urandom % NUM_CELLS;
      end while (cell_written[source][pointer] || (pointer inside {pointer_of}));
      for (int word = 0; word < BEAT_DWS; word++) begin
        data[32*word+:32] = (BEAT_DWS * index + word < total) ?
            payload_dw[BEAT_DWS*index+word] : $urandom;
      end
      cell_mem[source][pointer] = data;
      cell_written[source][pointer] = 1'b1;
      cell_bad[source][pointer] = ($urandom % 1000) < uncorrectable_permille;
      cell_reads_left[source][pointer] = 0;
      cell_pinned[source][pointer] = 1'b0;
      pointer_of.push_back(pointer);
    end

    desc_idx = tail ? unheld_desc_idx(source) : DESC_W'($urandom);
    if (tail) begin
      foreach (pointer_of[index]) begin
        pin_cell(source, pointer_of[index], desc_idx);
      end
    end

    start = 0;
    piece_count = 0;
    foreach (cut_length[cut]) begin
      kntb_piece_t piece;
      expect_tlp_t expected;
      int unsigned first_cell;
      int unsigned last_cell;
      int frees;
      length = cut_length[cut];
      first_cell = start / BEAT_DWS;
      last_cell = (start + length - 1) / BEAT_DWS;
      piece = '0;
      expected = '0;
      piece.source = PORT_W'(source);
      piece.tlp_class = tlp_class(TLP_CPLD);
      piece.desc_idx = desc_idx;
      piece.hdr = random_hdr(TLP_CPLD, length);
      piece.last_piece = start + length == total;
      piece.first_dw = 4'(start % BEAT_DWS);
      piece.num_cells = TLP_CELL_CNT_W'(last_cell - first_cell + 1);
      piece.keep_cells = tail ? piece.num_cells : '0;
      frees = 0;
      for (int index = int'(first_cell); index <= int'(last_cell); index++) begin
        int unsigned pointer;
        pointer = pointer_of[index];
        piece.cells[index-first_cell] = CELL_W'(pointer);
        expected.ecc = expected.ecc || cell_bad[source][pointer];
        if (cell_reads_left[source][pointer] != 0) begin
          shared_cells++;
        end
        cell_reads_left[source][pointer]++;
        // the last piece to read a cell frees it
        if (tail || (index == int'(last_cell) && !piece.last_piece &&
                     (start + length) % BEAT_DWS != 0)) begin
          continue;
        end
        cell_piece[source][pointer] = next_piece_id + int'(piece_count);
        frees++;
      end
      for (int dw = 0; dw < int'(length); dw++) begin
        expected.payload[32*dw+:32] = payload_dw[start+dw];
      end
      expected.hdr = piece.hdr;
      expected.hdr.poisoned = piece.hdr.poisoned || expected.ecc;
      shifted_pieces += (piece.first_dw != 0);
      chain_piece.push_back(piece);
      chain_expect.push_back(expected);
      chain_frees.push_back(frees);
      start += length;
      piece_count++;
    end

    // the joining piece, its own payload from dw 0 of the cell after the tail
    if (tail) begin
      kntb_piece_t piece;
      expect_tlp_t expected;
      int unsigned first_cell;
      int unsigned join_cells;
      int unsigned own_dws;
      int unsigned own_cells;
      first_cell = sent / BEAT_DWS;
      join_cells = cells - first_cell;
      own_dws = pick(1, (MAX_TLP_CELLS - join_cells) * BEAT_DWS);
      own_cells = (own_dws + BEAT_DWS - 1) / BEAT_DWS;
      piece = '0;
      expected = '0;
      piece.source = PORT_W'(source);
      piece.tlp_class = tlp_class(TLP_CPLD);
      piece.desc_idx = DESC_W'($urandom);
      piece.hdr = random_hdr(TLP_CPLD, tail_dws + own_dws);
      piece.last_piece = 1'b1;
      piece.first_dw = 4'(sent % BEAT_DWS);
      piece.num_cells = TLP_CELL_CNT_W'(join_cells + own_cells);
      piece.join_cells = TLP_CELL_CNT_W'(join_cells);
      piece.join_dws = 5'(tail_dws);
      piece.join_desc_idx = desc_idx;
      piece.join_free = 1'b1;
      piece.join_free_cells = 1'b1;
      piece.keep_cells = TLP_CELL_CNT_W'(join_cells);

      for (int index = 0; index < int'(join_cells); index++) begin
        int unsigned pointer;
        pointer = pointer_of[first_cell+index];
        piece.cells[index] = CELL_W'(pointer);
        expected.ecc = expected.ecc || cell_bad[source][pointer];
        if (cell_reads_left[source][pointer] != 0) begin
          shared_cells++;
        end
        cell_reads_left[source][pointer]++;
      end
      for (int dw = 0; dw < int'(tail_dws); dw++) begin
        expected.payload[32*dw+:32] = payload_dw[sent+dw];
      end

      for (int index = 0; index < int'(own_cells); index++) begin
        int unsigned pointer;
        kntb_beat_t  data;
        do begin
          pointer = $urandom % NUM_CELLS;
        end while (cell_written[source][pointer]);
        for (int word = 0; word < BEAT_DWS; word++) begin
          data[32*word+:32] = $urandom;
          if (BEAT_DWS * index + word < own_dws) begin
            expected.payload[32*(tail_dws+BEAT_DWS*index+word)+:32] = data[32*word+:32];
          end
        end
        cell_mem[source][pointer] = data;
        cell_written[source][pointer] = 1'b1;
        cell_bad[source][pointer] = ($urandom % 1000) < uncorrectable_permille;
        cell_reads_left[source][pointer] = 1;
        cell_pinned[source][pointer] = 1'b0;
        cell_piece[source][pointer] = next_piece_id + int'(piece_count);
        piece.cells[join_cells+index] = CELL_W'(pointer);
        expected.ecc = expected.ecc || cell_bad[source][pointer];
      end

      expected.hdr = piece.hdr;
      expected.hdr.poisoned = piece.hdr.poisoned || expected.ecc;
      shifted_pieces += (piece.first_dw != 0);
      joined_pieces++;
      tail_chains++;
      chain_piece.push_back(piece);
      chain_expect.push_back(expected);
      chain_frees.push_back(int'(own_cells));
    end
  endfunction

  // fill fresh cells in the source buffer and build the piece that reads them
  function automatic void make_piece(output kntb_piece_t piece, output expect_tlp_t expected);
    int unsigned kind;
    int unsigned length;
    int unsigned cells;
    int unsigned source;
    kntb_tlp_type_e tlp_type;
    bit internal;

    if (chain_piece.size() == 0 && mode == MODE_RANDOM && pieces_left > CHAIN_MAX_DWS &&
        (!directed_chain_done || chance(CHAIN_PERCENT))) begin
      make_chain(pick(1, NUM_PORTS - 1));
    end
    if (chain_piece.size() != 0) begin
      piece = chain_piece.pop_front();
      expected = chain_expect.pop_front();
      piece_frees = chain_frees.pop_front();
      return;
    end

    piece = '0;
    expected = '0;
    internal = 1'b0;
    source = pick(1, NUM_PORTS - 1);
    tlp_type = TLP_MWR;
    length = 128;

    if (mode == MODE_BULK_ONE) begin
      source = 1;
    end else if (mode == MODE_BULK_SHIFTED || mode == MODE_BULK_JOINED) begin
      source   = 2;
      tlp_type = TLP_CPLD;
    end else if (mode == MODE_BULK_ROTATE) begin
      source = 1 + (rotate_source % (NUM_PORTS - 1));
      rotate_source++;
    end else begin
      kind = $urandom % 100;
      if (kind < 20) begin
        length   = pick(1, 16);
        tlp_type = chance(50) ? TLP_MWR : TLP_CPLD;
      end else if (kind < 30) begin
        length   = pick(1, 8);
        tlp_type = TLP_CPLD;
      end else if (kind < 50) begin
        length   = pick(17, 128);
        tlp_type = chance(70) ? TLP_MWR : TLP_CPLD;
      end else if (kind < 60) begin
        length = 128;
      end else if (kind < 80) begin
        length   = pick(0, 1023);
        tlp_type = chance(60) ? TLP_MRD : TLP_CPL;
      end else begin
        internal = 1'b1;
        source   = PORT;
        length   = pick(1, 2);
        tlp_type = chance(70) ? TLP_CPLD : TLP_CPL;
      end
    end

    piece.source = PORT_W'(source);
    piece.internal = internal;
    piece.tlp_class = tlp_class(tlp_type);
    piece.desc_idx = DESC_W'($urandom);
    piece.hdr = random_hdr(tlp_type, length);
    piece.last_piece = (mode == MODE_RANDOM) ? chance(70) : 1'b1;
    expected.hdr = piece.hdr;

    if (internal) begin
      piece.inline_data = {$urandom, $urandom};
      expected.payload[63:0] = piece.inline_data;
    end else if (tlp_has_data(tlp_type)) begin
      int unsigned first_dw;
      int unsigned join_cells;
      int unsigned join_dws;
      int unsigned shape;
      int unsigned position;
      logic [31:0] payload_dw[$];
      int unsigned dw_cell[$];
      int unsigned dw_slot[$];

      // payload layout in the source cells, aligned, shifted or joined
      first_dw = 0;
      join_cells = 0;
      join_dws = 0;
      shape = $urandom % 100;
      if (mode == MODE_BULK_SHIFTED) begin
        first_dw = pick(0, 7);
        length   = MAX_TLP_CELLS * BEAT_DWS - first_dw;
      end else if (mode == MODE_BULK_JOINED) begin
        join_dws = pick(25, 31);
        first_dw = pick(0, 2 * BEAT_DWS - join_dws);
        join_cells = 2;
        length = join_dws + (MAX_TLP_CELLS - join_cells) * BEAT_DWS;
      end else if (mode == MODE_RANDOM && shape < 30) begin
        first_dw = pick(1, BEAT_DWS - 1);
        if (first_dw + length > MAX_TLP_CELLS * BEAT_DWS) begin
          length = MAX_TLP_CELLS * BEAT_DWS - first_dw;
        end
      end else if (mode == MODE_RANDOM && shape < 55) begin
        first_dw   = pick(0, BEAT_DWS - 1);
        join_dws   = pick(1, (length < 31) ? length : 31);
        join_cells = (first_dw + join_dws + BEAT_DWS - 1) / BEAT_DWS;
        if (length - join_dws > (MAX_TLP_CELLS - join_cells) * BEAT_DWS) begin
          length = join_dws + (MAX_TLP_CELLS - join_cells) * BEAT_DWS;
        end
      end
      piece.hdr.length = LEN_W'(length);
      piece.first_dw = 4'(first_dw);
      piece.join_cells = TLP_CELL_CNT_W'(join_cells);
      piece.join_dws = 5'(join_dws);
      piece.join_desc_idx = DESC_W'($urandom);
      // the reader frees the joined tail's descriptor with the piece, half
      // of the random tails also with their cells, which are then kept
      piece.join_free = join_cells != 0;
      if (join_cells != 0 && mode == MODE_RANDOM && chance(50)) begin
        piece.join_desc_idx = unheld_desc_idx(source);
        piece.join_free_cells = 1'b1;
        piece.keep_cells = TLP_CELL_CNT_W'(join_cells);
      end
      expected.hdr = piece.hdr;
      shifted_pieces += (first_dw != 0);
      joined_pieces += (join_cells != 0);

      for (int dw = 0; dw < int'(length); dw++) begin
        if (join_cells == 0 || dw < int'(join_dws)) begin
          position = first_dw + dw;
        end else begin
          position = BEAT_DWS * join_cells + dw - join_dws;
        end
        payload_dw.push_back($urandom);
        dw_cell.push_back(position / BEAT_DWS);
        dw_slot.push_back(position % BEAT_DWS);
        expected.payload[32*dw+:32] = payload_dw[dw];
      end
      cells = dw_cell[length-1] + 1;
      // a lone piece that ends inside a cell must be the last of its descriptor
      if (dw_slot[length-1] != BEAT_DWS - 1) begin
        piece.last_piece = 1'b1;
      end

      piece.num_cells = TLP_CELL_CNT_W'(cells);
      for (int index = 0; index < int'(cells); index++) begin
        int unsigned pointer;
        kntb_beat_t  data;
        do begin
          pointer = $urandom % NUM_CELLS;
        end while (cell_written[source][pointer]);
        for (int word = 0; word < BEAT_DWS; word++) begin
          data[32*word+:32] = $urandom;
        end
        for (int dw = 0; dw < int'(length); dw++) begin
          if (dw_cell[dw] == index) begin
            data[32*dw_slot[dw]+:32] = payload_dw[dw];
          end
        end
        cell_mem[source][pointer] = data;
        cell_written[source][pointer] = 1'b1;
        cell_bad[source][pointer] = ($urandom % 1000) < uncorrectable_permille;
        cell_piece[source][pointer] = next_piece_id;
        cell_reads_left[source][pointer] = 1;
        cell_pinned[source][pointer] = 1'b0;
        if (piece.join_free_cells && index < int'(join_cells)) begin
          pin_cell(source, pointer, piece.join_desc_idx);
        end
        piece.cells[index] = CELL_W'(pointer);
        expected.ecc = expected.ecc || cell_bad[source][pointer];
      end
    end
    expected.hdr.poisoned = piece.hdr.poisoned || expected.ecc;
    piece_frees = int'(piece.num_cells);
    if (piece.join_free_cells) begin
      piece_frees -= int'(piece.join_cells);
    end
  endfunction

  // compare one reassembled tlp with the oldest expected one
  function automatic void check_tlp();
    expect_tlp_t expected;
    tlps_received++;
    if (expect_queue.size() == 0) begin
      fail("tlp sent that was never handed in");
      return;
    end
    expected = expect_queue.pop_front();
    if (rx_hdr !== expected.hdr) begin
      fail($sformatf("header mismatch: got %h expected %h", rx_hdr, expected.hdr));
    end
    for (int index = 0; index < rx_bytes; index++) begin
      if (rx_payload[8*index+:8] !== expected.payload[8*index+:8]) begin
        fail($sformatf(
             "payload byte %0d of %0d differs: got %h expected %h",
             index,
             rx_bytes,
             rx_payload[8*index+:8],
             expected.payload[8*index+:8]
             ));
        break;
      end
    end
  endfunction

  // take one beat apart by the beat format rules
  function automatic void receive_beat();
    int used_end;
    int take;
    bit [BEAT_BYTES-1:0] payload_byte;
    used_end = 0;
    payload_byte = '0;

    if (rx_active) begin
      if (ntb_ctl_tx_sop[0]) begin
        fail("start at byte 0 while a tlp is in progress");
      end
      take = (rx_bytes - rx_got < BEAT_BYTES) ? rx_bytes - rx_got : BEAT_BYTES;
      for (int index = 0; index < take; index++) begin
        rx_payload[8*(rx_got+index)+:8] = ntb_ctl_tx_data[8*index+:8];
        payload_byte[index] = 1'b1;
      end
      rx_got += take;
      used_end = take;
      if (rx_got == rx_bytes) begin
        rx_active = 1'b0;
        check_tlp();
      end
    end else if (ntb_ctl_tx_sop[0]) begin
      rx_hdr = ntb_ctl_tx_hdr[0];
      rx_bytes = payload_bytes(rx_hdr);
      rx_payload = '0;
      take = (rx_bytes < BEAT_BYTES) ? rx_bytes : BEAT_BYTES;
      for (int index = 0; index < take; index++) begin
        rx_payload[8*index+:8] = ntb_ctl_tx_data[8*index+:8];
        payload_byte[index] = 1'b1;
      end
      rx_got   = take;
      used_end = (rx_bytes == 0) ? SLOT_BYTES : take;
      if (rx_got == rx_bytes) begin
        check_tlp();
      end else begin
        rx_active = 1'b1;
      end
    end else if (!ntb_ctl_tx_sop[1]) begin
      fail("valid beat carries nothing");
    end

    if (ntb_ctl_tx_sop[1]) begin
      if (used_end > SLOT_BYTES || rx_active) begin
        fail("start at byte 32 over payload of an earlier tlp");
      end
      rx_hdr = ntb_ctl_tx_hdr[1];
      rx_bytes = payload_bytes(rx_hdr);
      rx_payload = '0;
      take = (rx_bytes < SLOT_BYTES) ? rx_bytes : SLOT_BYTES;
      for (int index = 0; index < take; index++) begin
        rx_payload[8*index+:8] = ntb_ctl_tx_data[8*(SLOT_BYTES+index)+:8];
        payload_byte[SLOT_BYTES+index] = 1'b1;
      end
      rx_got = take;
      if (rx_got == rx_bytes) begin
        check_tlp();
      end else begin
        rx_active = 1'b1;
      end
    end

    // every byte outside a payload is zero
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (!payload_byte[index] && ntb_ctl_tx_data[8*index+:8] !== 8'h00) begin
        fail($sformatf("unused byte %0d is %h", index, ntb_ctl_tx_data[8*index+:8]));
        break;
      end
    end
  endfunction

  // A free with cells releases every cell the buffer still holds for the
  // descriptor. Each must still be allocated and have no read outstanding.
  function automatic void release_cells(input int unsigned source, input kntb_desc_idx_t desc_idx);
    if (desc_cells[source][desc_idx].size() == 0) begin
      fail($sformatf("descriptor %0d of buffer %0d freed with cells but holds none", desc_idx,
                     source));
    end
    for (int index = 0; index < desc_cells[source][desc_idx].size(); index++) begin
      int unsigned pointer;
      pointer = desc_cells[source][desc_idx][index];
      if (!cell_written[source][pointer] || !cell_pinned[source][pointer]) begin
        fail($sformatf("cell %0d of descriptor %0d released by a read before the free", pointer,
                       desc_idx));
      end else if (cell_reads_left[source][pointer] != 0) begin
        fail($sformatf("cell %0d of descriptor %0d freed with %0d reads outstanding", pointer,
                       desc_idx, cell_reads_left[source][pointer]));
      end
      cell_written[source][pointer] = 1'b0;
      cell_pinned[source][pointer]  = 1'b0;
    end
    desc_cells[source][desc_idx].delete();
    cell_frees++;
  endfunction

  task automatic offer_piece();
    kntb_piece_t piece;
    expect_tlp_t expected;
    make_piece(piece, expected);
    piece_cells_needed[next_piece_id]  = piece_frees;
    piece_cells_granted[next_piece_id] = 0;
    next_piece_id++;
    expect_queue.push_back(expected);
    if (expected.ecc) begin
      error_queue.push_back(expected.hdr);
    end
    pieces_left--;
    sched_xmit_valid <= 1'b1;
    sched_xmit_piece <= piece;
  endtask

  // Reset in mid-traffic. The source buffers are reset with the unit, so
  // every piece, read and free in flight is forgotten. A piece is offered
  // in the first cycle after release.
  task automatic reset_mid_traffic(input int unsigned delay);
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    pieces_cleared += expect_queue.size();
    chain_piece.delete();
    chain_expect.delete();
    chain_frees.delete();
    expect_queue.delete();
    error_queue.delete();
    for (int source = 0; source < NUM_PORTS; source++) begin
      free_queue[source].delete();
      return_queue[source].delete();
      read_ptr_queue[source].delete();
      read_tag_queue[source].delete();
      read_keep_queue[source].delete();
      for (int pointer = 0; pointer < NUM_CELLS; pointer++) begin
        cell_written[source][pointer] = 1'b0;
        cell_pinned[source][pointer]  = 1'b0;
      end
      for (int desc = 0; desc < NUM_DESCS; desc++) begin
        desc_cells[source][desc].delete();
      end
    end
    cbuf_egr_rd_valid = '0;
    cbuf_egr_rd_credit = '0;
    sched_xmit_valid = 1'b0;
    rx_active = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    resets_done++;
    if (pieces_left != 0) begin
      offer_piece();
    end
  endtask

  // the whole environment advances on the rising edge
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // cell reads: a request enters the buffer's input register and waits
      // in one of its read slots, one grant per cycle at most
      for (int source = 0; source < NUM_PORTS; source++) begin
        cbuf_egr_rd_credit[source] <= 1'b0;
        if (read_ptr_queue[source].size() != 0 && grant_allow[source]) begin
          int unsigned  pointer;
          logic         keep;
          cell_return_t ret;
          pointer = int'(read_ptr_queue[source].pop_front());
          ret.tag = read_tag_queue[source].pop_front();
          keep = read_keep_queue[source].pop_front();
          cbuf_egr_rd_credit[source] <= 1'b1;
          keep_reads += keep;
          if (!cell_written[source][pointer]) begin
            fail($sformatf("cell %0d of buffer %0d read but not held", pointer, source));
          end else begin
            cell_reads_left[source][pointer]--;
            if (keep !== (cell_reads_left[source][pointer] != 0 ||
                          cell_pinned[source][pointer])) begin
              fail($sformatf(
                   "cell %0d of buffer %0d read with keep %b, %0d reads left, pinned %b",
                   pointer,
                   source,
                   keep,
                   cell_reads_left[source][pointer],
                   cell_pinned[source][pointer]
                   ));
            end
            pinned_reads += cell_pinned[source][pointer];
            if (!keep) begin
              cell_written[source][pointer] = 1'b0;
              piece_cells_granted[cell_piece[source][pointer]]++;
            end
          end
          ret.due = cycle + longint'(pick(latency_min, latency_max));
          if (ret.due <= return_last[source]) begin
            ret.due = return_last[source] + 1;
          end
          return_last[source] = ret.due;
          ret.data = cell_mem[source][pointer];
          ret.uncorrectable = cell_bad[source][pointer];
          return_queue[source].push_back(ret);
        end
        if (egr_cbuf_rd_valid[source]) begin
          if (source == PORT) begin
            fail("cell read from the own buffer");
          end
          if (read_ptr_queue[source].size() >= CBUF_RD_SLOTS) begin
            fail($sformatf("read slots of buffer %0d overrun", source));
          end
          read_ptr_queue[source].push_back(egr_cbuf_rd_ptr[source]);
          read_tag_queue[source].push_back(egr_cbuf_rd_tag[source]);
          read_keep_queue[source].push_back(egr_cbuf_rd_keep[source]);
        end
      end

      // cell returns
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (return_queue[source].size() != 0 && return_queue[source][0].due <= cycle) begin
          cell_return_t ret;
          ret = return_queue[source].pop_front();
          cbuf_egr_rd_valid[source] <= 1'b1;
          cbuf_egr_rd_tag[source] <= ret.tag;
          cbuf_egr_rd_data[source] <= ret.data;
          cbuf_egr_rd_uncorrectable[source] <= ret.uncorrectable;
        end else begin
          cbuf_egr_rd_valid[source] <= 1'b0;
          cbuf_egr_rd_data[source]  <= 'x;
        end
      end

      // descriptor frees
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (egr_cbuf_free_cells[source] !== 1'b0 && egr_cbuf_free_valid[source] !== 1'b1) begin
          fail($sformatf("cells flag on buffer %0d without a descriptor free", source));
        end
        if (egr_cbuf_free_valid[source]) begin
          expect_free_t free;
          if (egr_cbuf_free_answer[source]) begin
            fail("descriptor answered instead of freed");
          end
          last_progress = cycle;
          if (free_queue[source].size() == 0) begin
            fail($sformatf("unexpected descriptor free on buffer %0d", source));
          end else begin
            free = free_queue[source].pop_front();
            if (egr_cbuf_free_idx[source] !== free.desc_idx) begin
              fail($sformatf(
                   "freed descriptor %0d, expected %0d",
                   egr_cbuf_free_idx[source],
                   free.desc_idx
                   ));
            end
            if (egr_cbuf_free_cells[source] !== free.cells) begin
              fail($sformatf(
                   "descriptor %0d freed with cells flag %b, expected %b",
                   egr_cbuf_free_idx[source],
                   egr_cbuf_free_cells[source],
                   free.cells
                   ));
            end
            if (egr_cbuf_free_cells[source] === 1'b1) begin
              release_cells(source, egr_cbuf_free_idx[source]);
            end
            if (piece_cells_granted[free.id] != piece_cells_needed[free.id]) begin
              fail("descriptor freed before all its cells were granted");
            end
          end
        end
      end

      // error events
      if (xmit_regs_err.valid) begin
        ecc_events++;
        if (error_queue.size() == 0) begin
          fail("unexpected error event");
        end else begin
          kntb_tlp_hdr_t hdr;
          hdr = error_queue.pop_front();
          if (xmit_regs_err.code != ERR_ECC_UNCORR || xmit_regs_err.hdr !== hdr) begin
            fail("error event does not match the poisoned piece");
          end
        end
      end

      // transmit side
      if (ntb_ctl_tx_valid && ctl_ntb_tx_ready) begin
        last_progress = cycle;
        receive_beat();
        upper_starts += ntb_ctl_tx_sop[1];
        if (measure) begin
          if (measure_beats == 0) begin
            measure_first = cycle;
          end
          measure_last = cycle;
          measure_beats++;
        end
      end
      if (ntb_ctl_tx_valid && !ctl_ntb_tx_ready) begin
        held_beats++;
      end
      ctl_ntb_tx_ready <= chance(ready_percent);
      for (int source = 0; source < NUM_PORTS; source++) begin
        grant_allow[source] <= chance(grant_percent);
      end

      // piece driver
      if (sched_xmit_valid && xmit_sched_ready) begin
        expect_tlp_t expected;
        last_progress = cycle;
        expected = expect_queue[$];
        if (!sched_xmit_piece.internal && sched_xmit_piece.join_free) begin
          free_queue[sched_xmit_piece.source].push_back('{id: next_piece_id - 1,
                                                        desc_idx: sched_xmit_piece.join_desc_idx,
                                                        cells: sched_xmit_piece.join_free_cells});
          join_frees++;
        end
        if (!sched_xmit_piece.internal && sched_xmit_piece.last_piece) begin
          free_queue[sched_xmit_piece.source].push_back('{id: next_piece_id - 1,
                                                        desc_idx: sched_xmit_piece.desc_idx,
                                                        cells: 1'b0});
        end
      end
      if (!sched_xmit_valid || xmit_sched_ready) begin
        if (pieces_left != 0 && chance(valid_percent)) begin
          offer_piece();
        end else begin
          sched_xmit_valid <= 1'b0;
        end
      end

      if (cycle - last_progress > longint'(STALL_LIMIT)) begin
        fail("no progress");
        $display("TEST FAILED");
        $fatal(1, "stalled");
      end
    end
  end

  function automatic bit drained();
    bit idle;
    idle = pieces_left == 0 && !sched_xmit_valid && expect_queue.size() == 0 &&
        error_queue.size() == 0 && !ntb_ctl_tx_valid;
    for (int source = 0; source < NUM_PORTS; source++) begin
      idle = idle && free_queue[source].size() == 0 && return_queue[source].size() == 0 &&
          read_ptr_queue[source].size() == 0;
    end
    return idle;
  endfunction

  task automatic run_phase(input traffic_mode_e phase_mode, input int unsigned count);
    mode = phase_mode;
    pieces_left = count;
    do begin
      @(posedge clk);
    end while (!drained());
    repeat (4) @(posedge clk);
  endtask

  task automatic run_bulk(input traffic_mode_e phase_mode, input string name);
    real utilisation;
    ready_percent = 100;
    grant_percent = 100;
    valid_percent = 100;
    latency_min = bulk_latency;
    latency_max = bulk_latency;
    uncorrectable_permille = 0;
    measure = 1'b1;
    measure_beats = 0;
    run_phase(phase_mode, BULK_PIECES);
    measure = 1'b0;
    utilisation = real'(measure_beats) / real'(measure_last - measure_first + 1);
    $display("utilisation %s: %0d beats in %0d cycles, %.4f", name, measure_beats,
             measure_last - measure_first + 1, utilisation);
    if (measure_beats != BULK_PIECES * MAX_TLP_CELLS) begin
      fail("wrong number of beats in the bulk phase");
    end
    if (utilisation < 0.99) begin
      fail($sformatf("%s does not sustain one beat per cycle", name));
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    // grant to data, one cycle more than the buffer takes; the registers on
    // both ends of the link add two more
    if (!$value$plusargs("bulk_latency=%d", bulk_latency)) begin
      bulk_latency = 3;
    end
    void'($urandom(seed));

    rst_n = 1'b0;
    sched_xmit_valid = 1'b0;
    sched_xmit_piece = '0;
    ctl_ntb_tx_ready = 1'b0;
    grant_allow = '0;
    cbuf_egr_rd_credit = '0;
    cbuf_egr_rd_valid = '0;
    cbuf_egr_rd_tag = '0;
    cbuf_egr_rd_data = '0;
    cbuf_egr_rd_uncorrectable = '0;
    pieces_left = 0;
    cycle = 0;
    last_progress = 0;
    measure = 1'b0;
    rotate_source = 0;
    next_piece_id = 0;
    directed_chain_done = 1'b0;
    chains_made = 0;
    shared_cells = 0;
    keep_reads = 0;
    join_frees = 0;
    tail_chains = 0;
    pinned_reads = 0;
    cell_frees = 0;
    pieces_cleared = 0;
    resets_done = 0;
    shifted_pieces = 0;
    joined_pieces = 0;
    error_count = 0;
    test_passed = 1'b0;
    rx_active = 1'b0;
    tlps_received = 0;
    upper_starts = 0;
    ecc_events = 0;
    held_beats = 0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      return_last[source] = 0;
      for (int pointer = 0; pointer < NUM_CELLS; pointer++) begin
        cell_written[source][pointer] = 1'b0;
        cell_pinned[source][pointer]  = 1'b0;
      end
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // random mix with backpressure, random grants and ecc errors
    ready_percent = 70;
    grant_percent = 70;
    valid_percent = 80;
    latency_min = 1;
    latency_max = 8;
    uncorrectable_permille = 20;
    fork
      run_phase(MODE_RANDOM, RANDOM_PIECES / 2);
      reset_mid_traffic(2000);
    join
    ready_percent = 95;
    grant_percent = 95;
    valid_percent = 100;
    latency_min   = 2;
    latency_max   = 6;
    run_phase(MODE_RANDOM, RANDOM_PIECES / 2);

    run_bulk(MODE_BULK_ONE, "512-byte writes from one source");
    run_bulk(MODE_BULK_ROTATE, "512-byte writes from three sources");
    run_bulk(MODE_BULK_SHIFTED, "eight-cell completions at dw offsets 0 to 7");
    run_bulk(MODE_BULK_JOINED, "eight-cell completions with a two-cell joined tail");

    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int pointer = 0; pointer < NUM_CELLS; pointer++) begin
        if (cell_written[source][pointer]) begin
          fail($sformatf("cell %0d of buffer %0d never read", pointer, source));
        end
      end
    end
    if (tlps_received + pieces_cleared != RANDOM_PIECES + 4 * BULK_PIECES) begin
      fail($sformatf("received %0d tlps and cleared %0d", tlps_received, pieces_cleared));
    end
    if (resets_done != 1 || pieces_cleared == 0) begin
      fail("the reset in mid-traffic did not hit pieces in flight");
    end

    $display("%0d tlps checked, %0d started at byte 32, %0d poisoned by ecc, %0d beats held",
             tlps_received, upper_starts, ecc_events, held_beats);
    $display("%0d pieces at a dw offset, %0d with a joined tail, %0d dropped by the reset",
             shifted_pieces, joined_pieces, pieces_cleared);
    if (shifted_pieces == 0 || joined_pieces == 0) begin
      fail("no shifted or joined pieces were sent");
    end
    $display("%0d tail descriptors freed with joining pieces", join_frees);
    $display("%0d completions cut at any dw, %0d cells read again by the next piece",
             chains_made, shared_cells);
    $display("%0d reads with keep", keep_reads);
    if (shared_cells == 0 || keep_reads == 0) begin
      fail("no cell was shared by two pieces");
    end
    if (join_frees == 0) begin
      fail("no piece freed a joined tail");
    end
    $display("%0d completions left a tail, %0d kept reads of tail cells, %0d frees with cells",
             tail_chains, pinned_reads, cell_frees);
    if (tail_chains == 0 || pinned_reads == 0 || cell_frees == 0) begin
      fail("no tail was kept and freed with its cells");
    end
    $display("%0d errors", error_count);
    if (error_count == 0) begin
      test_passed = 1'b1;
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", error_count);
    end
  end

  final begin
    if (!test_passed && error_count == 0) begin
      $display("TEST FAILED");
    end
  end

endmodule
