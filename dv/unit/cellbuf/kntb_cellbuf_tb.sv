module kntb_cellbuf_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 0;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int DEFAULT_CELL_RESERVE = 32;
  // the last posted write of up to MAX_TLP_CELLS cells may not fit
  localparam int FULL_POOL_SLACK = 2 * MAX_TLP_CELLS;
  localparam int CONTROLLER_DELAY = 64;
  // cycles from a destination reaching its cap until its class gets no credits
  localparam int CAP_LAG_CYCLES = 13;
  localparam int RATE_WARMUP_CYCLES = 1000;
  localparam int RATE_CYCLES = 4000;
  localparam int RATE_PERCENT = 95;
  localparam int WRITE_QUEUE_DEPTH = 8;
  localparam int STORE_SETTLE_CYCLES = 16;
  // a pop may find its queue empty while an enqueue younger than this is
  // still on its way to the links
  localparam int LINK_LAG_CYCLES = 64;
  // single free bank case: cells written by the first and the second peer, and
  // what must be free before the burst for the case to need the bank balance limit
  localparam int SINGLE_BANK = 3;
  localparam int SINGLE_BANK_FIRST_CELLS = 408;
  localparam int SINGLE_BANK_SECOND_CELLS = 88;
  localparam int SINGLE_BANK_FREE_MIN = 64;
  localparam int SINGLE_BANK_OTHERS_MAX = 8;
  // split-read pool case: pool, reservation taken, cells held, and the
  // completion credits that must remain
  localparam int SPLIT_POOL_CELLS = 64;
  localparam int SPLIT_TAKE_CELLS = 56;
  localparam int SPLIT_HELD_CELLS = 40;
  localparam int SPLIT_CREDIT_MIN_CELLS = 16;
  localparam int SYNTH_DESCS = 16;
  localparam int PURGE_CYCLES_MAX = 2048;
  localparam int PURGE_POP_DESCS = 40;
  localparam int ANSWER_FENCE_READS = 24;
  // late links: writes queued toward the peer whose purge stays open, the cycles of traffic
  // toward the second peer after its purge starts, and the purge starts between the two
  localparam int LATE_LINK_WALK_DESCS = 40;
  localparam int LATE_LINK_EARLY_CYCLES = 30;
  localparam int LATE_LINK_CYCLES = 40;
  localparam int LATE_LINK_LEADS[3] = '{1, 6, 24};
  // late link after the walk: writes queued toward the purged peer, held completions toward it,
  // and the cycles from the purge pulse to the link, swept from zero
  localparam int REJOIN_QUEUED_DESCS = 4;
  localparam int REJOIN_HELD_TLPS = 4;
  localparam int REJOIN_HOLD_CELLS = 32;
  localparam int REJOIN_WRITE_DWS = 128;
  localparam int REJOIN_DELAYS = 40;
  // link toward a peer released during the walk of another: completions without data queued
  // toward the walked peer (more when no link follows), completions held toward the released one
  // (all but one freed ahead of the link or around it), and the cycles from the first purge pulse
  // to the link, swept from zero
  localparam int RELEASE_WALK_DESCS = 24;
  localparam int RELEASE_LONG_WALK_DESCS = 96;
  localparam int RELEASE_HELD_TLPS = 3;
  localparam int RELEASE_DELAYS = 8;
  localparam int RELEASE_SETTLE_CYCLES = 16;
  localparam int OWN_ANSWER_READS = 8;
  // fenced read: pulse offsets swept on either side of the measured link, rounds of the sweep,
  // and reads that link back to back, so that some passes link reads on both sides of the detach
  localparam int FENCED_READ_SPREAD = 12;
  localparam int FENCED_READ_BURST = 4;
  localparam int FENCED_READ_ROUNDS = 3;
  localparam int FENCED_READ_WALK_WAIT = 64;
  // walk budget: two cycles per descriptor or per cell, whichever is more, and a fixed allowance
  // for the pulse, the cursor, the last list and the done pulse
  localparam int WALK_CYCLES_PER_ITEM = 2;
  localparam int WALK_FIXED_CYCLES = 32;
  // the credits that the host holds for the classes it does not send keep a few descriptors
  localparam int WALK_LOAD_DESCS_MIN = 200;
  // containment steps between the two walks of a port blocked and then reset: the settle time,
  // and the done bits, request, grant and pulse, each registered on both sides
  localparam int CONTAIN_SETTLE_CYCLES = 16;
  localparam int CONTAIN_SEQUENCE_CYCLES = 16;
  // reads with keep before the read that frees a cell
  localparam int KEEP_READS_MAX = 2;
  localparam int KEEP_CYCLES = 3000;
  // cells of a descriptor freed with its cells reach the free lists one per cycle
  localparam int DROP_SETTLE_CYCLES = 32;
  // frees of held completions beside a purge walk: the length of the posted writes the walk
  // frees, in DWs, and what an ENQ_FREE may wait. Each one takes the larger of two cycles and
  // its cells, twice that while the walk list takes turns with it, and two more for a step of
  // the walk on the read port. The enqueue stages and the list the release holds at the pulse
  // add a fixed allowance.
  localparam int FREE_WALK_WRITE_DWS = 64;
  localparam int FREE_STEP_CYCLES = 2;
  localparam int FREE_FIXED_CYCLES = 32;

  typedef enum int {
    END_ENQ,
    END_DROP,
    END_BAR0,
    END_HOLD
  } end_kind_e;

  typedef struct {
    int id;
    kntb_class_e tlp_class;
    kntb_port_t dest;
    kntb_class_e queue_class;
    int num_cells;
    int written;
    kntb_cell_ptr_t cells[MAX_TLP_CELLS];
    bit cell_read[MAX_TLP_CELLS];
    int cell_keeps[MAX_TLP_CELLS];
    kntb_desc_t desc;
    end_kind_e end_kind;
    bit dropped;
    int desc_flips;
    int enq_cycle;
    kntb_desc_idx_t idx;
    int lead;
    int lead_gone;
  } tlp_t;

  // A partly freed descriptor has its leading cells read with keep, then a partial free, then its
  // kept cells read with keep and a free with cells. A quick one gets the free with cells right
  // behind the partial free, as a held tail does when a purge flushes it. A plain one has its kept
  // cells read without keep and is freed without cells, as a joined tail is, often before the
  // buffer has taken the partial free.
  typedef struct {
    int lead;
    int phase;
    int done;
    bit quick;
    bit plain;
  } partial_t;

  localparam int PARTIAL_LEADING = 0;
  localparam int PARTIAL_QUEUED = 1;
  localparam int PARTIAL_SENT = 2;
  localparam int PARTIAL_ENDING = 3;

  typedef struct {
    kntb_cell_ptr_t ptr;
    int tag;
    int flips;
    bit keep;
    bit last;
    tlp_t tlp;
  } read_t;

  typedef struct {
    kntb_enq_op_e op;
    tlp_t tlp;
  } side_op_t;

  typedef struct {
    int ready_cycle;
    int tlp_class;
    int hdr;
    int data;
  } delayed_credit_t;

  logic clk;
  logic rst_n;
  kntb_cfg_t cfg;

  kntb_cell_ptr_t [NUM_SLOTS-1:0] alloc_ptr;
  logic [NUM_SLOTS-1:0] alloc_valid;
  logic [NUM_SLOTS-1:0] wr_valid;
  kntb_beat_t [NUM_SLOTS-1:0] wr_data;
  logic [NUM_SLOTS-1:0] arrival_valid;
  kntb_class_e [NUM_SLOTS-1:0] arrival_class;
  logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] arrival_credits;
  logic enq_valid;
  logic enq_ready;
  kntb_enq_op_e enq_op;
  kntb_desc_idx_t enq_link_idx;
  kntb_desc_idx_t enq_idx;
  logic synth_ready;
  kntb_port_t enq_dest;
  kntb_class_e enq_class;
  kntb_desc_t enq_desc;
  logic drop_valid;
  logic drop_ready;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] drop_cells;
  logic [TLP_CELL_CNT_W-1:0] drop_num_cells;
  logic drop_cells_only;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] voq_nonempty;
  logic [NUM_PORTS-1:0] pop_valid;
  kntb_class_e [NUM_PORTS-1:0] pop_class;
  logic [NUM_PORTS-1:0] pop_credit;
  logic [NUM_PORTS-1:0] desc_valid;
  logic [NUM_PORTS-1:0] desc_empty;
  kntb_class_e [NUM_PORTS-1:0] desc_class;
  kntb_desc_idx_t [NUM_PORTS-1:0] desc_idx;
  kntb_desc_t [NUM_PORTS-1:0] desc_data;
  logic [NUM_PORTS-1:0] cell_rd_valid;
  kntb_cell_ptr_t [NUM_PORTS-1:0] cell_rd_ptr;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cell_rd_tag;
  logic [NUM_PORTS-1:0] cell_rd_keep;
  logic [NUM_PORTS-1:0] cell_rd_credit;
  logic [NUM_PORTS-1:0] cell_valid;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cell_tag;
  kntb_beat_t [NUM_PORTS-1:0] cell_data;
  logic [NUM_PORTS-1:0] cell_uncorrectable;
  logic [NUM_PORTS-1:0] desc_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] desc_free_idx;
  logic [NUM_PORTS-1:0] desc_free_answer;
  logic [NUM_PORTS-1:0] desc_free_cells;
  logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] desc_free_lead;
  kntb_credit_inc_t [NUM_CLASSES-1:0] rx_credit;
  kntb_err_event_t err_event;
  logic [CELL_CNT_W-1:0] split_room;
  logic split_take_valid;
  logic [CELL_CNT_W-1:0] split_take_cells;
  logic split_return_valid;
  logic [CELL_CNT_W-1:0] split_return_cells;
  logic fenced;
  logic [NUM_PORTS-1:0] purge;
  logic [NUM_PORTS-1:0] purge_fence;
  logic [NUM_PORTS-1:0] unavail = '0;
  logic [NUM_PORTS-1:0] purge_done;
  logic enq_busy_out;
  logic [NUM_PORTS-1:0] purged_posted;

  logic [NUM_PORTS-1:0] cell_corrected_out;
  logic bar0_drop;
  kntb_ecc_inject_t ecc_inject = '0;
  logic ecc_inject_done;

  kntb_cellbuf #(
      .PORT(PORT)
  ) dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_cbuf_cfg                (cfg),
      .cbuf_ing_cell_alloc_ptr      (alloc_ptr),
      .cbuf_ing_cell_alloc_valid    (alloc_valid),
      .ing_cbuf_cell_wr_valid       (wr_valid),
      .ing_cbuf_cell_wr_data        (wr_data),
      .ing_cbuf_arrival_valid       (arrival_valid),
      .ing_cbuf_arrival_class       (arrival_class),
      .ing_cbuf_arrival_data_credits(arrival_credits),
      .ing_cbuf_enq_valid           (enq_valid),
      .cbuf_ing_enq_ready           (enq_ready),
      .ing_cbuf_enq_op              (enq_op),
      .ing_cbuf_enq_link_idx        (enq_link_idx),
      .cbuf_ing_enq_idx             (enq_idx),
      .cbuf_ing_synth_ready         (synth_ready),
      .ing_cbuf_enq_dest            (enq_dest),
      .ing_cbuf_enq_class           (enq_class),
      .ing_cbuf_enq_desc            (enq_desc),
      .ing_cbuf_drop_valid          (drop_valid),
      .cbuf_ing_drop_ready          (drop_ready),
      .ing_cbuf_drop_cells          (drop_cells),
      .ing_cbuf_drop_num_cells      (drop_num_cells),
      .ing_cbuf_drop_cells_only     (drop_cells_only),
      .egr_cbuf_pop_valid           (pop_valid),
      .egr_cbuf_pop_class           (pop_class),
      .cbuf_egr_pop_credit          (pop_credit),
      .cbuf_egr_desc_valid          (desc_valid),
      .cbuf_egr_desc_empty          (desc_empty),
      .cbuf_egr_desc_class          (desc_class),
      .cbuf_egr_desc_idx            (desc_idx),
      .cbuf_egr_desc                (desc_data),
      .cbuf_egr_voq_nonempty        (voq_nonempty),
      .egr_cbuf_rd_valid            (cell_rd_valid),
      .egr_cbuf_rd_ptr              (cell_rd_ptr),
      .egr_cbuf_rd_tag              (cell_rd_tag),
      .egr_cbuf_rd_keep             (cell_rd_keep),
      .cbuf_egr_rd_credit           (cell_rd_credit),
      .cbuf_egr_rd_valid            (cell_valid),
      .cbuf_egr_rd_tag              (cell_tag),
      .cbuf_egr_rd_data             (cell_data),
      .cbuf_egr_rd_uncorrectable    (cell_uncorrectable),
      .egr_cbuf_free_valid          (desc_free_valid),
      .egr_cbuf_free_idx            (desc_free_idx),
      .egr_cbuf_free_answer         (desc_free_answer),
      .egr_cbuf_free_cells          (desc_free_cells),
      .egr_cbuf_free_lead           (desc_free_lead),
      .cbuf_egr_split_room          (split_room),
      .egr_cbuf_split_take_valid    (split_take_valid),
      .egr_cbuf_split_take_cells    (split_take_cells),
      .trk_cbuf_split_return_valid  (split_return_valid),
      .trk_cbuf_split_return_cells  (split_return_cells),
      .ctn_fenced                   (fenced),
      .ctn_purge                    (purge),
      .ctn_purge_fence              (purge_fence),
      .ctn_unavail                  (unavail),
      .cbuf_ctn_purge_done          (purge_done),
      .cbuf_egr_purged_posted       (purged_posted),
      .cbuf_ctn_enq_busy            (enq_busy_out),
      .ntb_ctl_rx_credit            (rx_credit),
      .cbuf_regs_err                (err_event),
      .cbuf_regs_cell_corrected     (cell_corrected_out),
      .cbuf_regs_bar0_drop          (bar0_drop),
      .regs_cbuf_ecc_inject         (ecc_inject),
      .cbuf_regs_ecc_inject_done    (ecc_inject_done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // reference state
  int errors;
  int cycle;
  int hdr_balance[NUM_CLASSES];
  int data_balance[NUM_CLASSES];
  int last_credit_cycle[NUM_CLASSES];
  kntb_beat_t cell_memory[int];
  int cell_flips[int];
  int cells_held;
  int cells_owed;
  int descs_held;
  int headers_in_flight;
  int next_id;
  tlp_t arriving[$];
  tlp_t ending[$];
  tlp_t cells_only_drops[$];
  tlp_t voq[NUM_PORTS][NUM_CLASSES][$];
  tlp_t popped[NUM_PORTS][$];
  tlp_t returned[NUM_PORTS][$];
  kntb_desc_idx_t returned_idx[NUM_PORTS][$];
  int returned_ready_cycle[NUM_PORTS][$];
  int returned_cells_left[NUM_PORTS][$];
  read_t reads_in_flight[NUM_PORTS][$];
  int descs_at_client[NUM_PORTS];
  int next_tag[NUM_PORTS];
  kntb_desc_idx_t free_pending[NUM_PORTS][$];
  int free_ready_cycle[NUM_PORTS][$];
  tlp_t free_tlp[NUM_PORTS][$];
  // client link state: slots held and pops waiting for their answer
  int pop_slots[NUM_PORTS];
  int descs_popped[NUM_PORTS];
  // pop this class in every cycle a slot is free, whatever the hint says
  int pop_only_class[NUM_PORTS];
  int read_slots[NUM_PORTS];
  kntb_class_e pops_sent[NUM_PORTS][$];
  int pops_sent_cycle[NUM_PORTS][$];
  // enqueue operations on held descriptors and built completions
  side_op_t side_ops[$];
  tlp_t held[$];
  int hold_budget;
  bit hold_only;
  int synth_accepted;
  int synth_discarded = 0;
  // offer built completions without waiting for a descriptor kept for them
  bit synth_force = 1'b0;
  // descriptors answered by a free with answer, waiting in the local queue
  tlp_t answered[$];
  int answer_percent;
  bit free_stall[NUM_PORTS];
  int answers_sent;
  int answers_returned;
  int empty_answers;
  int expected_corrected;
  int expected_cell_corrected;
  int seen_cell_corrected;
  int expected_uncorrectable;
  int seen_corrected;
  int seen_uncorrectable;
  int same_bank_pairs;
  int keep_percent;
  int drop_unread_percent;
  partial_t partial_state[int];
  tlp_t quick_tlp[NUM_PORTS][$];
  int partial_percent;
  int quick_percent;
  int partial_frees_sent;
  int partial_final_frees;
  int partial_quick_frees;
  int partial_plain_frees;
  int bare_waits;

  // frees without cells that the buffer holds behind an open partial free
  always @(posedge clk) begin
    if (rst_n && |dut.u_queues.free_bare_f1) bare_waits++;
  end

  // reads linked toward peer 1, purge pulse of peer 1 and first walk step, in edges
  int edge_count = 0;
  int fenced_read_links[$];
  int fenced_read_pulse_edge;
  int fenced_read_walk_edge;
  always @(posedge clk) begin
    if (rst_n && dut.u_queues.link_fire && !dut.u_queues.relink_fire
        && int'(dut.u_queues.e2_queue) == NUM_CLASSES + int'(CLS_NP)) begin
      fenced_read_links.push_back(edge_count);
    end
    if (purge[1]) fenced_read_pulse_edge = edge_count;
    if (dut.u_queues.walk_valid && fenced_read_walk_edge < 0) fenced_read_walk_edge = edge_count;
    edge_count++;
  end
  int dropped_unread;
  int keep_reads_sent;
  int plain_reads_sent;
  int write_queue_peak;
  bit bursting;
  int tlps_done;
  int cells_written;
  int empty_tlps;

  // credits pass the controller model after credit_delay cycles; until then
  // they are held but cannot be used
  int credit_delay;
  delayed_credit_t delayed_credits[$];
  int delayed_hdr[NUM_CLASSES];
  int delayed_data[NUM_CLASSES];
  bit beat_rate;

  // destination cap: what the credits held could still bring while the
  // buffer may not yet see the cap
  int cap_watch;
  int cap_below_cycle;
  int cap_reach;

  // traffic controls
  bit send_enable;
  int send_percent;
  bit class_enable[NUM_CLASSES];
  bit dest_enable[NUM_PORTS];
  int min_length;
  int max_length;
  bit one_dw_pairs;
  bit cpl_without_data;
  int drop_percent;
  int local_percent;
  int inject_percent;
  bit client_enable[NUM_PORTS];
  int read_bank_only[NUM_PORTS];
  int read_limit[NUM_PORTS];
  int descs_per_client;
  int np_data_percent;

  // ecc injection into the bank and descriptor macro models
  event inject_event;
  logic inject_valid[2];
  logic inject_next[2];
  int inject_bank[2];
  int inject_row[2];
  int inject_bit[2];
  logic desc_inject_valid;
  int desc_inject_bit;

  // both channels always name the same cell, so one mask per macro word
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_inject_bank
    for (genvar column = 0; column < 9; column++) begin : gen_inject_column
      always @(inject_event) begin
        logic [63:0] mask;
        mask = '0;
        for (int channel = 0; channel < 2; channel++) begin
          if (inject_valid[channel] && inject_bank[channel] == bank
              && inject_bit[channel] / 64 == column) begin
            mask[inject_bit[channel]%64] = 1'b1;
          end
        end
        if (mask != '0) begin
          dut.u_cells.gen_bank[bank].u_ram.gen_macro.gen_row[0].gen_column[column]
              .gen_fakeram7_128x64.u_macro.memory[inject_row[0]] =
              dut.u_cells.gen_bank[bank].u_ram.gen_macro.gen_row[0].gen_column[column]
              .gen_fakeram7_128x64.u_macro.memory[inject_row[0]] ^ mask;
        end
      end
    end
  end

  for (genvar row = 0; row < 2; row++) begin : gen_inject_desc_row
    for (genvar column = 0; column < 4; column++) begin : gen_inject_desc_column
      always @(inject_event) begin
        if (desc_inject_valid && desc_inject_bit / 64 == column) begin
          for (int entry = 0; entry < 128; entry++) begin
            dut.u_queues.u_store.gen_macro.gen_row[row].gen_column[column]
                .gen_fakeregfile_128x64.u_macro.memory[entry][desc_inject_bit%64] ^= 1'b1;
          end
        end
      end
    end
  end

  // cells corrected per reading client, never for the own port
  always @(posedge clk) begin
    if (rst_n) begin
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (cell_corrected_out[client]) begin
          seen_cell_corrected++;
          if (client == PORT) begin
            fail("corrected cell reported for the own port");
          end
        end
      end
    end
  end

  // injection requested through the register file: the first cell written after it arrives
  bit inject_watch = 1'b0;
  int inject_done_seen = 0;
  kntb_cell_ptr_t inject_ptr;
  kntb_beat_t inject_data;
  int inject_write_cycle;
  int inject_done_cycle;

  always @(posedge clk) begin
    if (rst_n && inject_watch && wr_valid[0]) begin
      inject_watch <= 1'b0;
      inject_ptr <= alloc_ptr[0];
      inject_data <= wr_data[0];
      inject_write_cycle <= cycle;
    end
    if (rst_n && ecc_inject_done) begin
      inject_done_seen++;
      inject_done_cycle <= cycle;
    end
  end

  // (72,64) codeword as the register manual lays it out, written apart from the design's encoder
  function automatic logic [ECC_WORD_W-1:0] reference_codeword(input logic [63:0] data);
    logic [ECC_WORD_W-1:0] word;
    int position;
    word = '0;
    word[63:0] = data;
    position = 3;
    for (int index = 0; index < 64; index++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int check = 0; check < 7; check++) begin
        if (position & (1 << check)) word[64+check] ^= data[index];
      end
      position++;
    end
    word[71] = ^word[70:0];
    return word;
  endfunction

  // a copy of one stored cell word, taken from the bank macro models on request
  event snapshot_event;
  int snapshot_row;
  logic [63:0] snapshot[NUM_BANKS][9];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_snapshot_bank
    for (genvar column = 0; column < 9; column++) begin : gen_snapshot_column
      always @(snapshot_event) begin
        snapshot[bank][column] = dut.u_cells.gen_bank[bank].u_ram.gen_macro.gen_row[0]
            .gen_column[column].gen_fakeram7_128x64.u_macro.memory[snapshot_row];
      end
    end
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int tlp_cells(input int length);
    return (length + 15) / 16;
  endfunction

  function automatic kntb_beat_t random_beat();
    kntb_beat_t beat;
    for (int word = 0; word < 16; word++) begin
      beat[32*word+:32] = $urandom;
    end
    return beat;
  endfunction

  function automatic void reset_model();
    partial_state.delete();
    for (int client = 0; client < NUM_PORTS; client++) begin
      quick_tlp[client].delete();
    end
    expected_corrected = 0;
    expected_cell_corrected = 0;
    seen_cell_corrected = 0;
    expected_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr_balance[cls] = 0;
      data_balance[cls] = 0;
      delayed_hdr[cls] = 0;
      delayed_data[cls] = 0;
      last_credit_cycle[cls] = cycle;
    end
    delayed_credits.delete();
    cell_memory.delete();
    cell_flips.delete();
    cells_held = 0;
    cells_owed = 0;
    descs_held = 0;
    headers_in_flight = 0;
    arriving.delete();
    ending.delete();
    cells_only_drops.delete();
    answered.delete();
    side_ops.delete();
    held.delete();
    for (int client = 0; client < NUM_PORTS; client++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        voq[client][cls].delete();
      end
      popped[client].delete();
      returned[client].delete();
      returned_idx[client].delete();
      returned_ready_cycle[client].delete();
      returned_cells_left[client].delete();
      reads_in_flight[client].delete();
      free_pending[client].delete();
      free_ready_cycle[client].delete();
      free_tlp[client].delete();
      pops_sent[client].delete();
      pops_sent_cycle[client].delete();
      pop_slots[client] = CBUF_POP_SLOTS;
      read_slots[client] = CBUF_RD_SLOTS;
      descs_at_client[client] = 0;
      descs_popped[client] = 0;
      next_tag[client] = 0;
    end
  endfunction

  // ingress side: a new tlp within the credits held
  function automatic bit make_tlp(output tlp_t tlp);
    kntb_class_e cls;
    int length;
    int credits;
    bit has_data;
    int dests[$];
    int classes[$];
    for (int candidate = 0; candidate < NUM_CLASSES; candidate++) begin
      if (class_enable[candidate] && hdr_balance[candidate] - delayed_hdr[candidate] > 0
          && (!one_dw_pairs || data_balance[candidate] > 0)) begin
        classes.push_back(candidate);
      end
    end
    if (classes.size() == 0) begin
      return 1'b0;
    end
    cls = kntb_class_e'(classes[$urandom_range(classes.size()-1)]);
    has_data = (cls == CLS_P) || (cls == CLS_CPL && !cpl_without_data
        && (one_dw_pairs || $urandom_range(9) != 0)) ||
        (cls == CLS_NP && $urandom_range(99) < np_data_percent);
    length = (one_dw_pairs || (cls == CLS_NP && has_data)) ? 1 :
        $urandom_range(max_length, min_length);
    if ($urandom_range(3) == 0 && !one_dw_pairs) begin
      length = max_length;
    end
    credits = has_data ? int'(data_credits(LEN_W'(length))) : 0;
    if (data_balance[cls] - delayed_data[cls] < credits) begin
      return 1'b0;
    end
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (dest != PORT && dest_enable[dest]) begin
        dests.push_back(dest);
      end
    end
    if (dests.size() == 0) begin
      return 1'b0;
    end
    tlp.id = next_id++;
    tlp.tlp_class = cls;
    tlp.dest = kntb_port_t'(dests[$urandom_range(dests.size()-1)]);
    tlp.queue_class = cls;
    tlp.num_cells = has_data ? tlp_cells(length) : 0;
    tlp.written = 0;
    tlp.cell_read = '{default: 1'b0};
    tlp.cell_keeps = '{default: 0};
    tlp.dropped = 1'b0;
    tlp.lead = 0;
    tlp.lead_gone = 0;
    tlp.end_kind = END_ENQ;
    tlp.desc_flips = 0;
    tlp.desc = '0;
    tlp.desc.tlp_type = (cls == CLS_P) ? TLP_MWR : (cls == CLS_NP) ? (has_data ? TLP_IOWR : TLP_MRD)
        : has_data ? TLP_CPLD : TLP_CPL;
    tlp.desc.addr = {$urandom, $urandom};
    tlp.desc.requester_id = ID_W'($urandom);
    tlp.desc.tag = TAG_W'($urandom);
    tlp.desc.length = LEN_W'(length);
    tlp.desc.first_be = 4'hf;
    tlp.desc.last_be = (length > 1) ? 4'hf : 4'h0;
    tlp.desc.stamp = SEQ_W'($urandom);
    tlp.desc.byte_count = BC_W'($urandom);
    if ($urandom_range(99) < drop_percent) begin
      tlp.end_kind = END_DROP;
    end else if ($urandom_range(99) < local_percent) begin
      tlp.dest = PORT;
      tlp.queue_class = LOCAL_QUEUE_CLASS;
      tlp.desc.local_kind = (cls == CLS_P && has_data && length <= 2) ? LOCAL_BAR0
          : LOCAL_REJECT_UR;
      if (has_data) begin
        tlp.end_kind = END_BAR0;
      end
    end
    if (hold_only && (cls != CLS_CPL || !has_data || tlp.num_cells > hold_budget)) begin
      return 1'b0;
    end
    if (cls == CLS_CPL && has_data && tlp.num_cells <= hold_budget && tlp.end_kind == END_ENQ) begin
      tlp.end_kind = END_HOLD;
      hold_budget -= tlp.num_cells;
    end
    hdr_balance[cls] -= 1;
    data_balance[cls] -= credits;
    if (tlp.num_cells == 0) begin
      empty_tlps++;
    end
    cells_owed += tlp.num_cells;
    headers_in_flight++;
    return 1'b1;
  endfunction

  // worst-case cells the credits held for one class can bring
  function automatic int credit_cells(input int cls);
    int with_data;
    int spread;
    // at most min(headers, data) tlps carry data
    with_data = (hdr_balance[cls] < data_balance[cls]) ? hdr_balance[cls] : data_balance[cls];
    if (with_data <= 0) begin
      return 0;
    end
    spread = with_data + (data_balance[cls] - with_data) / 4;
    // no tlp is longer than MAX_TLP_CELLS cells
    return (spread < MAX_TLP_CELLS * with_data) ? spread : MAX_TLP_CELLS * with_data;
  endfunction

  // credit accounting against the reference state
  function automatic void check_credits();
    int worst_cells;
    int headers;
    worst_cells = cells_owed;
    headers = headers_in_flight;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (hdr_balance[cls] < 0 || data_balance[cls] < 0) begin
        fail($sformatf("negative credit balance class %0d", cls));
      end
      worst_cells += credit_cells(cls);
      headers += hdr_balance[cls];
    end
    if (worst_cells > NUM_CELLS - cells_held) begin
      fail($sformatf(
           "cells over-granted: %0d committed, %0d free", worst_cells, NUM_CELLS - cells_held));
    end
    if (headers > HDR_QUEUE_DEPTH) begin
      fail($sformatf("headers over-granted: %0d", headers));
    end
    if (headers + descs_held > NUM_DESCS) begin
      fail($sformatf("descriptors over-granted: %0d in flight, %0d held", headers, descs_held));
    end
  endfunction

  int pending_read_desc[NUM_PORTS];
  int pending_read_pick[NUM_PORTS];
  tlp_t sent_free_tlp[NUM_PORTS];
  int purge_cycles;
  int drops_done;
  int side_taken_cycle;
  int posted_purged_seen[NUM_PORTS] = '{default: 0};
  int purge_done_seen[NUM_PORTS] = '{default: 0};

  // one clock of the testbench: check what happened, then drive the next cycle
  function automatic void forget_returned(input int client, input int idx);
    for (int index = 0; index < returned_idx[client].size(); index++) begin
      if (int'(returned_idx[client][index]) == idx) begin
        returned[client].delete(index);
        returned_idx[client].delete(index);
        returned_ready_cycle[client].delete(index);
        returned_cells_left[client].delete(index);
        break;
      end
    end
  endfunction

  function automatic void queue_last_free(input int client, input tlp_t tlp, input int delay);
    tlp_t last;
    last = tlp;
    last.lead_gone = partial_state[int'(tlp.idx)].lead;
    last.lead = 0;
    last.dropped = !partial_state[int'(tlp.idx)].plain;
    if (partial_state[int'(tlp.idx)].plain) begin
      partial_plain_frees++;
    end
    partial_state[int'(tlp.idx)].phase = PARTIAL_ENDING;
    forget_returned(client, int'(tlp.idx));
    free_pending[client].push_back(tlp.idx);
    free_ready_cycle[client].push_back(cycle + delay);
    free_tlp[client].push_back(last);
  endfunction

  // a keep read of a partly freed descriptor has returned
  function automatic void partial_progress(input int client, input tlp_t tlp);
    int key;
    key = int'(tlp.idx);
    partial_state[key].done++;
    if (partial_state[key].phase == PARTIAL_LEADING
        && partial_state[key].done == partial_state[key].lead) begin
      tlp_t part;
      part = tlp;
      part.lead = partial_state[key].lead;
      part.dropped = 1'b0;
      partial_state[key].phase = PARTIAL_QUEUED;
      free_pending[client].push_back(tlp.idx);
      free_ready_cycle[client].push_back(cycle + $urandom_range(5));
      free_tlp[client].push_back(part);
    end else if (partial_state[key].phase == PARTIAL_SENT
        && partial_state[key].done == tlp.num_cells) begin
      queue_last_free(client, tlp, $urandom_range(5));
    end
  endfunction

  // the partial free leaves now, and the kept cells may be read
  function automatic void partial_sent(input int client, input tlp_t tlp);
    int key;
    key = int'(tlp.idx);
    partial_state[key].phase = PARTIAL_SENT;
    if (partial_state[key].quick) begin
      partial_quick_frees++;
      quick_tlp[client].push_back(tlp);
    end
  endfunction

  task automatic step();
    logic [NUM_SLOTS-1:0] next_wr_valid;
    kntb_beat_t [NUM_SLOTS-1:0] next_wr_data;
    logic [NUM_SLOTS-1:0] next_arrival_valid;
    kntb_class_e [NUM_SLOTS-1:0] next_arrival_class;
    logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] next_arrival_credits;
    logic [NUM_PORTS-1:0] next_pop_valid;
    kntb_class_e [NUM_PORTS-1:0] next_pop_class;
    logic [NUM_PORTS-1:0] next_cell_rd_valid;
    kntb_cell_ptr_t [NUM_PORTS-1:0] next_cell_rd_ptr;
    logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] next_cell_rd_tag;
    logic [NUM_PORTS-1:0] next_cell_rd_keep;
    int read_pick[NUM_PORTS];
    int read_desc[NUM_PORTS];
    logic [NUM_PORTS-1:0] next_free_valid;
    kntb_desc_idx_t [NUM_PORTS-1:0] next_free_idx;
    logic [NUM_PORTS-1:0] next_free_answer;
    logic [NUM_PORTS-1:0] next_free_cells;
    logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] next_free_lead;
    kntb_cell_ptr_t written_ptr[NUM_SLOTS];
    bit pair_ready;
    bit enq_taken;
    bit drop_taken;

    @(posedge clk);
    cycle++;
    inject_next = '{default: 1'b0};
    for (int port = 0; port < NUM_PORTS; port++) begin
      posted_purged_seen[port] += int'(purged_posted[port]);
      purge_done_seen[port] += int'(purge_done[port]);
    end

    // receive credits
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (rx_credit[cls].hdr != '0 || rx_credit[cls].data != '0) begin
        last_credit_cycle[cls] = cycle;
      end
      hdr_balance[cls] += int'(rx_credit[cls].hdr);
      data_balance[cls] += int'(rx_credit[cls].data);
      if (credit_delay > 0 && (rx_credit[cls].hdr != '0 || rx_credit[cls].data != '0)) begin
        delayed_credits.push_back('{cycle + credit_delay, cls, int'(rx_credit[cls].hdr),
                                  int'(rx_credit[cls].data)});
        delayed_hdr[cls] += int'(rx_credit[cls].hdr);
        delayed_data[cls] += int'(rx_credit[cls].data);
      end
    end
    while (delayed_credits.size() > 0 && delayed_credits[0].ready_cycle <= cycle) begin
      delayed_hdr[delayed_credits[0].tlp_class] -= delayed_credits[0].hdr;
      delayed_data[delayed_credits[0].tlp_class] -= delayed_credits[0].data;
      void'(delayed_credits.pop_front());
    end

    // cell writes of the cycle that ends now
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      written_ptr[slot] = alloc_ptr[slot];
      if (wr_valid[slot]) begin
        if (!alloc_valid[slot]) begin
          fail("cell write without an allocated pointer");
        end
        if (cell_memory.exists(int'(alloc_ptr[slot]))) begin
          fail($sformatf("cell %0d allocated while held", alloc_ptr[slot]));
        end
        // a write clears a flip left from the cell's previous contents, which some free paths keep
        cell_memory[int'(alloc_ptr[slot])] = wr_data[slot];
        cell_flips.delete(int'(alloc_ptr[slot]));
        cells_written++;
        cells_held++;
        cells_owed--;
      end
    end
    if (wr_valid[1] && alloc_ptr[0][CELL_W-1-:BANK_W] == alloc_ptr[1][CELL_W-1-:BANK_W]) begin
      same_bank_pairs++;
    end
    if (int'(dut.wq_count) > write_queue_peak) begin
      write_queue_peak = int'(dut.wq_count);
    end

    // header ends and operations on held descriptors
    enq_taken  = enq_valid && enq_ready;
    drop_taken = drop_valid && drop_ready;
    if (enq_taken) begin
      tlp_t tlp;
      if (enq_op inside {ENQ_QUEUE, ENQ_HOLD}) begin
        tlp = ending.pop_front();
        headers_in_flight--;
        descs_held++;
      end else begin
        tlp = side_ops.pop_front().tlp;
        side_taken_cycle = cycle;
      end
      tlp.enq_cycle = cycle;
      case (enq_op)
        ENQ_QUEUE: begin
          voq[tlp.dest][tlp.queue_class].push_back(tlp);
          if (tlp.end_kind == END_BAR0) begin
            cells_only_drops.push_back(tlp);
          end
        end
        ENQ_HOLD: begin
          tlp.idx = enq_idx;
          held.push_back(tlp);
        end
        ENQ_LINK: begin
          tlp.queue_class = CLS_CPL;
          voq[tlp.dest][CLS_CPL].push_back(tlp);
        end
        ENQ_FREE: begin
          for (int cell_num = 0; cell_num < tlp.num_cells; cell_num++) begin
            cell_memory.delete(int'(tlp.cells[cell_num]));
            cells_held--;
          end
          descs_held--;
          tlps_done++;
        end
        default: begin
          // a built completion toward an unavailable port is discarded
          if (unavail[tlp.dest]) begin
            synth_discarded++;
          end else begin
            voq[tlp.dest][CLS_CPL].push_back(tlp);
            descs_held++;
            synth_accepted++;
          end
        end
      endcase
    end
    if (drop_taken) begin
      tlp_t tlp;
      if (drop_cells_only) begin
        tlp = cells_only_drops.pop_front();
      end else begin
        tlp = ending.pop_front();
        headers_in_flight--;
        tlps_done++;
        drops_done++;
      end
      for (int cell_num = 0; cell_num < tlp.num_cells; cell_num++) begin
        cell_memory.delete(int'(tlp.cells[cell_num]));
        cells_held--;
      end
    end

    // slots given back by the buffer
    for (int client = 0; client < NUM_PORTS; client++) begin
      pop_slots[client] += int'(pop_credit[client]);
      read_slots[client] += int'(cell_rd_credit[client]);
      if (pop_slots[client] > CBUF_POP_SLOTS || read_slots[client] > CBUF_RD_SLOTS) begin
        fail($sformatf("client %0d got back more slots than it spent", client));
      end
    end

    // descriptor returns, in pop order per client
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (desc_valid[client]) begin
        tlp_t tlp;
        kntb_class_e cls;
        bit found;
        found = 1'b0;
        if (pops_sent[client].size() == 0) begin
          fail($sformatf("descriptor return without pop, client %0d", client));
          continue;
        end
        cls = pops_sent[client].pop_front();
        void'(pops_sent_cycle[client].pop_front());
        if (desc_class[client] !== cls) begin
          fail($sformatf(
               "client %0d pop of class %0d answered for class %0d", client, cls, desc_class[client]
               ));
        end
        if (desc_empty[client]) begin
          bit late;
          empty_answers++;
          // legal only while the model queue is empty or its oldest entry is
          // still on its way to the links
          late = voq[client][cls].size() > 0
              && cycle - voq[client][cls][0].enq_cycle > LINK_LAG_CYCLES;
          if (client == PORT && cls == LOCAL_QUEUE_CLASS && answered.size() > 0
              && cycle - answered[0].enq_cycle > LINK_LAG_CYCLES) begin
            late = 1'b1;
          end
          if (late) begin
            fail($sformatf(
                 "client %0d class %0d answered empty with a queued descriptor", client, cls));
          end
          continue;
        end
        // answered descriptors may reach the local queue between enqueues
        if (client == PORT && cls == LOCAL_QUEUE_CLASS
            && desc_data[client].local_kind == LOCAL_REJECT_CA) begin
          foreach (answered[index]) begin
            if (answered[index].desc === desc_data[client]) begin
              tlp = answered[index];
              answered.delete(index);
              answers_returned++;
              found = 1'b1;
              break;
            end
          end
        end
        if (!found) begin
          if (voq[client][cls].size() == 0) begin
            fail($sformatf("descriptor returned for empty queue %0d/%0d", client, cls));
            continue;
          end
          tlp = voq[client][cls].pop_front();
          descs_popped[client]++;
        end
        tlp.idx = desc_idx[client];
        if (tlp.desc_flips == 1) begin
          expected_corrected++;
        end else if (tlp.desc_flips >= 2) begin
          expected_uncorrectable++;
        end
        if (tlp.desc_flips < 2
            && (desc_data[client] !== tlp.desc || desc_class[client] !== tlp.queue_class)) begin
          fail($sformatf(
               "descriptor mismatch client %0d tlp %0d: kind %0d/%0d type %0d/%0d length %0d/%0d",
               client,
               tlp.id,
               desc_data[client].local_kind,
               tlp.desc.local_kind,
               desc_data[client].tlp_type,
               tlp.desc.tlp_type,
               desc_data[client].length,
               tlp.desc.length
               ));
        end
        if (client != PORT) begin
          // single and double bit errors in one of its cells
          if (tlp.num_cells > 0 && $urandom_range(99) < inject_percent) begin
            int cell_num;
            int flips;
            int first_bit;
            cell_num = $urandom_range(tlp.num_cells - 1);
            flips = $urandom_range(2, 1);
            first_bit = $urandom_range(BANK_WORD_W - 1);
            for (int channel = 0; channel < flips; channel++) begin
              inject_next[channel] = 1'b1;
              inject_bank[channel] = int'(tlp.cells[cell_num][CELL_W-1-:BANK_W]);
              inject_row[channel] = int'(tlp.cells[cell_num][ROW_W-1:0]);
              inject_bit[channel] = (channel == 0) ? first_bit
                  : (first_bit / ECC_WORD_W) * ECC_WORD_W
                    + (first_bit % ECC_WORD_W + 1 + $urandom_range(ECC_WORD_W - 2)) % ECC_WORD_W;
            end
            cell_flips[int'(tlp.cells[cell_num])] = flips;
          end
          if (tlp.num_cells == 0) begin
            free_pending[client].push_back(desc_idx[client]);
            free_ready_cycle[client].push_back(cycle + $urandom_range(4));
            free_tlp[client].push_back(tlp);
          end else if (drop_unread_percent > 0 && $urandom_range(99) < drop_unread_percent) begin
            // dropped unread, as an egress does for a contained port
            tlp.dropped = 1'b1;
            free_pending[client].push_back(desc_idx[client]);
            free_ready_cycle[client].push_back(cycle + $urandom_range(4));
            free_tlp[client].push_back(tlp);
          end else begin
            if (client != PORT && partial_percent > 0 && tlp.num_cells >= 2
                && $urandom_range(99) < partial_percent) begin
              partial_t part;
              part.lead = $urandom_range(tlp.num_cells - 1, 1);
              part.phase = PARTIAL_LEADING;
              part.done = 0;
              part.quick = $urandom_range(99) < quick_percent;
              part.plain = !part.quick && $urandom_range(1) == 0;
              partial_state[int'(desc_idx[client])] = part;
            end
            returned[client].push_back(tlp);
            returned_idx[client].push_back(desc_idx[client]);
            returned_ready_cycle[client].push_back(cycle + 3);
            returned_cells_left[client].push_back(tlp.num_cells);
          end
        end else begin
          free_pending[client].push_back(desc_idx[client]);
          free_ready_cycle[client].push_back(cycle + $urandom_range(6));
          free_tlp[client].push_back(tlp);
        end
      end
    end

    // cell reads and returns; a descriptor is freed only once the data of
    // its last cell has returned
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (cell_rd_valid[client]) begin
        read_t read;
        int index;
        index = pending_read_desc[client];
        if (cell_rd_keep[client]) begin
          returned[client][index].cell_keeps[pending_read_pick[client]]++;
          if (!partial_state.exists(int'(returned_idx[client][index]))) begin
            keep_reads_sent++;
          end
        end else begin
          returned[client][index].cell_read[pending_read_pick[client]] = 1'b1;
          returned_cells_left[client][index]--;
          plain_reads_sent++;
        end
        next_tag[client] = (next_tag[client] + 1) % (1 << CELL_RD_TAG_W);
        read_slots[client]--;
        if (read_limit[client] > 0) begin
          read_limit[client]--;
        end
        read.ptr = cell_rd_ptr[client];
        read.tag = int'(cell_rd_tag[client]);
        read.flips = cell_flips.exists(int'(read.ptr)) ? cell_flips[int'(read.ptr)] : 0;
        read.keep = cell_rd_keep[client];
        read.last = !read.keep && returned_cells_left[client][index] == 0;
        read.tlp = returned[client][index];
        read.tlp.idx = returned_idx[client][index];
        if (read.last) begin
          returned[client].delete(index);
          returned_idx[client].delete(index);
          returned_ready_cycle[client].delete(index);
          returned_cells_left[client].delete(index);
        end
        reads_in_flight[client].push_back(read);
      end
      if (cell_valid[client]) begin
        read_t read;
        if (reads_in_flight[client].size() == 0) begin
          fail($sformatf("cell return without read, client %0d", client));
        end else begin
          read = reads_in_flight[client].pop_front();
          if (int'(cell_tag[client]) != read.tag) begin
            fail($sformatf("cell tag %0d, expected %0d", cell_tag[client], read.tag));
          end
          if (read.flips == 2) begin
            expected_uncorrectable++;
            if (!cell_uncorrectable[client]) begin
              fail("double-bit error not flagged");
            end
          end else begin
            if (read.flips == 1) begin
              expected_corrected++;
              expected_cell_corrected++;
            end
            if (cell_uncorrectable[client]) begin
              fail("cell flagged uncorrectable");
            end
            if (cell_data[client] !== cell_memory[int'(read.ptr)]) begin
              fail($sformatf("cell %0d data mismatch (flips %0d)", read.ptr, read.flips));
            end
          end
          if (partial_state.exists(int'(read.tlp.idx))) begin
            partial_progress(client, read.tlp);
          end
          if (read.keep) begin
            continue;
          end
          cell_memory.delete(int'(read.ptr));
          cell_flips.delete(int'(read.ptr));
          cells_held--;
          if (read.last) begin
            free_pending[client].push_back(read.tlp.idx);
            free_ready_cycle[client].push_back(cycle + $urandom_range(5));
            free_tlp[client].push_back(read.tlp);
          end
        end
      end
    end

    // quick frees of the kept cells, queued once this cycle's reads have used their picks
    for (int client = 0; client < NUM_PORTS; client++) begin
      while (quick_tlp[client].size() > 0) begin
        queue_last_free(client, quick_tlp[client].pop_front(), 0);
      end
    end

    // errors reported by the buffer
    if (err_event.valid) begin
      if (err_event.code == ERR_ECC_CORR) begin
        seen_corrected++;
      end else if (err_event.code == ERR_ECC_UNCORR) begin
        seen_uncorrectable++;
      end else begin
        fail("unexpected error code");
      end
    end

    // descriptor frees of the cycle that ends now; an answered descriptor
    // moves to the local queue as a Completer Abort request
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (desc_free_valid[client]) begin
        tlp_t tlp;
        tlp = sent_free_tlp[client];
        if (desc_free_answer[client]) begin
          tlp.desc.local_kind = LOCAL_REJECT_CA;
          tlp.dest = PORT;
          tlp.queue_class = LOCAL_QUEUE_CLASS;
          tlp.enq_cycle = cycle;
          answered.push_back(tlp);
          answers_sent++;
        end else if (desc_free_lead[client] != '0) begin
          for (int cell_num = 0; cell_num < tlp.lead; cell_num++) begin
            cell_memory.delete(int'(tlp.cells[cell_num]));
            cell_flips.delete(int'(tlp.cells[cell_num]));
            cells_held--;
          end
          partial_frees_sent++;
        end else begin
          if (desc_free_cells[client]) begin
            for (int cell_num = tlp.lead_gone; cell_num < tlp.num_cells; cell_num++) begin
              cell_memory.delete(int'(tlp.cells[cell_num]));
              cell_flips.delete(int'(tlp.cells[cell_num]));
              cells_held--;
            end
            if (tlp.lead_gone == 0) begin
              dropped_unread++;
            end
          end
          if (tlp.lead_gone > 0) begin
            partial_final_frees++;
            partial_state.delete(int'(tlp.idx));
          end
          descs_held--;
          tlps_done++;
        end
      end
    end

    if (rst_n) begin
      check_credits();
    end
    if (cap_watch > 0) begin
      if (cells_held < cap_watch) begin
        cap_below_cycle = cycle;
      end
      if (cycle - cap_below_cycle <= CAP_LAG_CYCLES) begin
        int reach;
        reach = cells_held + cells_owed + credit_cells(CLS_P);
        cap_reach = (reach > cap_reach) ? reach : cap_reach;
      end
    end

    // drive the next cycle from the state after the edge; error injection
    // happens here, away from the clock edge at which the macros write
    @(negedge clk);
    inject_valid = inject_next;
    if (desc_inject_valid) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          foreach (voq[dest][cls][index]) begin
            voq[dest][cls][index].desc_flips++;
          end
        end
      end
    end
    ->inject_event;
    #0;
    desc_inject_valid = 1'b0;

    // next cycle: arrivals and cell writes
    next_arrival_valid = '0;
    next_arrival_class = '{default: CLS_P};
    next_arrival_credits = '0;
    next_wr_valid = '0;
    next_wr_data = '0;
    begin
      int slot;
      slot = 0;
      while (slot < NUM_SLOTS && arriving.size() > 0) begin
        if (arriving[0].written == arriving[0].num_cells) begin
          ending.push_back(arriving.pop_front());
        end else if (!alloc_valid[slot]) begin
          fail("no allocated pointer for a credited cell");
          break;
        end else begin
          next_wr_valid[slot] = 1'b1;
          next_wr_data[slot] = random_beat();
          arriving[0].cells[arriving[0].written] = alloc_ptr[slot];
          arriving[0].written++;
          // one 64-byte beat per cycle at the full beat rate
          if (beat_rate || (!one_dw_pairs && $urandom_range(3) == 0)) begin
            break;
          end
          slot++;
        end
      end
      while (arriving.size() > 0 && arriving[0].written == arriving[0].num_cells
             && arriving[0].num_cells == 0) begin
        ending.push_back(arriving.pop_front());
      end
    end
    // new headers after the cell writes, so a header never ends in its arrival cycle
    // one-dw pairs go out only two at a time, so every beat completes two cells
    begin
      int pairs;
      pairs = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (class_enable[cls]) begin
          pairs += (hdr_balance[cls] < data_balance[cls]) ? hdr_balance[cls] : data_balance[cls];
        end
      end
      // credits are hoarded until the buffer stops granting, then sent in one
      // burst of pairs; a lone credit goes out alone
      begin
        int newest;
        newest = 0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          newest = (last_credit_cycle[cls] > newest) ? last_credit_cycle[cls] : newest;
        end
        if (pairs >= 2 && cycle - newest > 40) begin
          bursting = 1'b1;
        end
        if (pairs < 2) begin
          bursting = 1'b0;
        end
        pair_ready = bursting || (pairs == 1 && cycle - newest > 40);
      end
    end
    if (rst_n && send_enable && (!one_dw_pairs || pair_ready)) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        tlp_t tlp;
        // a header starts with its first beat, right after the last beat of the
        // tlp before it
        if (beat_rate) begin
          int unwritten;
          unwritten = 0;
          for (int index = 0; index < arriving.size(); index++) begin
            unwritten += arriving[index].num_cells - arriving[index].written;
          end
          if (slot > 0 || unwritten > 0) begin
            break;
          end
        end
        if ((one_dw_pairs || $urandom_range(99) < send_percent) && make_tlp(tlp)) begin
          next_arrival_valid[slot]   = 1'b1;
          next_arrival_class[slot]   = tlp.tlp_class;
          next_arrival_credits[slot] = (tlp.num_cells > 0) ? data_credits(tlp.desc.length) : '0;
          arriving.push_back(tlp);
        end
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (next_wr_valid[slot] && !next_wr_valid[0]) begin
        fail("testbench wrote slot 1 alone");
      end
    end

    // next cycle: header end, in arrival order
    begin
      bit hold_enq;
      bit hold_drop;
      bit drop_used;
      // a request stays until the edge that takes it, whatever its ready shows after that edge
      hold_enq  = enq_valid && !enq_taken;
      hold_drop = drop_valid && !drop_taken;
      drop_used = hold_drop;
      if (!hold_enq) begin
        enq_valid = 1'b0;
      end
      if (!hold_drop) begin
        drop_valid = 1'b0;
      end
      if (!hold_enq && side_ops.size() > 0 && (ending.size() == 0 || $urandom_range(
              1
          ) == 0) && (side_ops[0].op != ENQ_SYNTH || synth_ready || synth_force)) begin
        enq_valid = 1'b1;
        enq_op = side_ops[0].op;
        enq_dest = side_ops[0].tlp.dest;
        enq_class = CLS_CPL;
        enq_desc = side_ops[0].tlp.desc;
        enq_link_idx = side_ops[0].tlp.idx;
      end else if (!hold_enq && !hold_drop && ending.size() > 0 && $urandom_range(3) != 0) begin
        if (ending[0].end_kind == END_DROP) begin
          drop_used = 1'b1;
          drop_valid = 1'b1;
          drop_cells_only = 1'b0;
          drop_num_cells = TLP_CELL_CNT_W'(ending[0].num_cells);
          for (int cell_num = 0; cell_num < MAX_TLP_CELLS; cell_num++) begin
            drop_cells[cell_num] = ending[0].cells[cell_num];
          end
        end else begin
          kntb_desc_t desc;
          desc = ending[0].desc;
          if (ending[0].dest != PORT) begin
            for (int cell_num = 0; cell_num < MAX_TLP_CELLS; cell_num++) begin
              desc.cells[cell_num] = (cell_num < ending[0].num_cells) ? ending[0].cells[cell_num]
                  : CELL_W'($urandom);
            end
          end else begin
            desc.cells = {$urandom, $urandom};
          end
          ending[0].desc = desc;
          enq_valid = 1'b1;
          enq_op = (ending[0].end_kind == END_HOLD) ? ENQ_HOLD : ENQ_QUEUE;
          enq_dest = ending[0].dest;
          enq_class = ending[0].queue_class;
          enq_desc = desc;
        end
      end
      if (!drop_used && cells_only_drops.size() > 0) begin
        drop_valid = 1'b1;
        drop_cells_only = 1'b1;
        drop_num_cells = TLP_CELL_CNT_W'(cells_only_drops[0].num_cells);
        for (int cell_num = 0; cell_num < MAX_TLP_CELLS; cell_num++) begin
          drop_cells[cell_num] = cells_only_drops[0].cells[cell_num];
        end
      end
    end

    // next cycle: clients
    next_pop_valid = '0;
    next_pop_class = '{default: CLS_P};
    next_cell_rd_valid = '0;
    next_cell_rd_ptr = '0;
    next_cell_rd_tag = '0;
    next_cell_rd_keep = '0;
    next_free_valid = '0;
    next_free_idx = '0;
    next_free_answer = '0;
    next_free_cells = '0;
    next_free_lead = '0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      int cls;
      read_pick[client] = -1;
      read_desc[client] = -1;
      if (!rst_n || !client_enable[client]) begin
        continue;
      end
      // mostly on the nonempty hint, sometimes on any class
      cls = (pop_only_class[client] >= 0) ? pop_only_class[client] :
          $urandom_range(NUM_CLASSES - 1);
      if (pop_slots[client] > 0
          && returned[client].size() + pops_sent[client].size() < descs_per_client
          && (voq_nonempty[client][cls] || pop_only_class[client] >= 0 || $urandom_range(
              9
          ) == 0) && $urandom_range(
              3
          ) != 0) begin
        next_pop_valid[client] = 1'b1;
        next_pop_class[client] = kntb_class_e'(cls);
        pop_slots[client]--;
        pops_sent[client].push_back(kntb_class_e'(cls));
        pops_sent_cycle[client].push_back(cycle);
      end
      if (client != PORT && read_slots[client] > 0 && $urandom_range(4) != 0) begin
        for (int index = 0; index < returned[client].size() && read_pick[client] < 0; index++) begin
          if (returned_ready_cycle[client][index] <= cycle) begin
            for (int cell_num = 0; cell_num < returned[client][index].num_cells; cell_num++) begin
              kntb_cell_ptr_t ptr;
              bit eligible;
              int key;
              ptr = returned[client][index].cells[cell_num];
              key = int'(returned_idx[client][index]);
              if (partial_state.exists(key)) begin
                eligible = returned[client][index].cell_keeps[cell_num] == 0 &&
                    !returned[client][index].cell_read[cell_num] &&
                    ((partial_state[key].phase == PARTIAL_LEADING && cell_num < partial_state[key].lead)
                    || (partial_state[key].phase == PARTIAL_SENT && cell_num >= partial_state[key].lead
                    && !partial_state[key].quick));
              end else begin
                eligible = !returned[client][index].cell_read[cell_num];
              end
              if (eligible && (read_bank_only[client] < 0
                  || int'(ptr[CELL_W-1-:BANK_W]) == read_bank_only[client])
                  && read_limit[client] != 0) begin
                read_pick[client] = cell_num;
                read_desc[client] = index;
                break;
              end
            end
          end
        end
        if (read_pick[client] >= 0) begin
          next_cell_rd_valid[client] = 1'b1;
          next_cell_rd_ptr[client] = returned[client][read_desc[client]].cells[read_pick[client]];
          next_cell_rd_tag[client] = CELL_RD_TAG_W'(next_tag[client]);
          next_cell_rd_keep[client] = partial_state.exists(int'(returned_idx[client][read_desc[client]]))
              ? !(partial_state[int'(returned_idx[client][read_desc[client]])].plain
              && partial_state[int'(returned_idx[client][read_desc[client]])].phase == PARTIAL_SENT)
              : (keep_percent > 0 && $urandom_range(99) < keep_percent &&
              returned[client][read_desc[client]].cell_keeps[read_pick[client]] < KEEP_READS_MAX);
        end
      end
      if (!free_stall[client] && free_pending[client].size() > 0
          && free_ready_cycle[client][0] <= cycle) begin
        next_free_valid[client] = 1'b1;
        next_free_idx[client]   = free_pending[client].pop_front();
        void'(free_ready_cycle[client].pop_front());
        sent_free_tlp[client] = free_tlp[client].pop_front();
        // a read toward a contained port is answered by the local unit
        next_free_answer[client] = client != PORT && sent_free_tlp[client].tlp_class == CLS_NP
            && sent_free_tlp[client].num_cells == 0 && $urandom_range(99) < answer_percent;
        next_free_cells[client] = sent_free_tlp[client].dropped;
        next_free_lead[client] = TLP_CELL_CNT_W'(sent_free_tlp[client].lead);
        if (sent_free_tlp[client].lead > 0) begin
          partial_sent(client, sent_free_tlp[client]);
        end
      end
    end

    cell_rd_valid = next_cell_rd_valid;
    cell_rd_ptr = next_cell_rd_ptr;
    cell_rd_tag = next_cell_rd_tag;
    cell_rd_keep = next_cell_rd_keep;
    pending_read_desc = read_desc;
    pending_read_pick = read_pick;
    pop_valid = next_pop_valid;
    pop_class = next_pop_class;
    desc_free_valid = next_free_valid;
    desc_free_idx = next_free_idx;
    desc_free_answer = next_free_answer;
    desc_free_cells = next_free_cells;
    desc_free_lead = next_free_lead;
    wr_valid = next_wr_valid;
    wr_data = next_wr_data;
    arrival_valid = next_arrival_valid;
    arrival_class = next_arrival_class;
    arrival_credits = next_arrival_credits;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      step();
    end
  endtask

  // run until no class has been granted credits for QUIET_CYCLES
  task automatic run_until_quiet(input int limit);
    int start;
    start = cycle;
    forever begin
      int newest;
      step();
      newest = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        newest = (last_credit_cycle[cls] > newest) ? last_credit_cycle[cls] : newest;
      end
      if (newest < start) begin
        newest = start;
      end
      if (cycle - newest > QUIET_CYCLES && arriving.size() == 0 && ending.size() == 0) begin
        break;
      end
      if (cycle - start > limit) begin
        fail("credits never settled");
        break;
      end
    end
  endtask

  // The enqueue path shows busy for every cycle that an enqueue is offered, one cycle later, and
  // is idle once the model holds nothing on its way to the queues.
  int enq_offered_cycles = 0;
  int enq_busy_cycles = 0;
  int enq_uncovered = 0;
  logic enq_valid_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && enq_valid_q && !enq_busy_out) enq_uncovered++;
    enq_offered_cycles += int'(rst_n && enq_valid);
    enq_busy_cycles += int'(enq_busy_out);
    enq_valid_q <= rst_n && enq_valid;
  end

  task automatic check_enq_idle();
    repeat (4) step();
    if (enq_busy_out) begin
      fail("enqueue path busy with nothing on its way to the queues");
    end
  endtask

  // run until every queue, read and free has drained
  task automatic drain(input int limit);
    int start;
    start = cycle;
    forever begin
      bit busy;
      step();
      busy = arriving.size() > 0 || ending.size() > 0 || cells_only_drops.size() > 0
          || descs_held > 0 || cells_held > 0;
      for (int client = 0; client < NUM_PORTS; client++) begin
        busy |= reads_in_flight[client].size() > 0 || free_pending[client].size() > 0
            || pops_sent[client].size() > 0 || side_ops.size() > 0;
      end
      if (!busy) begin
        if (!send_enable) check_enq_idle();
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("no drain: %0d cells, %0d descriptors held", cells_held, descs_held));
        break;
      end
    end
  endtask

  // run until every header has ended, then long enough for the last enqueue to
  // reach the descriptor store, so an injected error hits every queued descriptor
  task automatic settle_ingress(input int limit);
    int start;
    start = cycle;
    while (arriving.size() > 0 || ending.size() > 0) begin
      step();
      if (cycle - start > limit) begin
        fail("ingress never settled");
        break;
      end
    end
    run(STORE_SETTLE_CYCLES);
  endtask

  // run until the credited cells reach a count or the credits stop
  task automatic fill_cells(input int target);
    int start;
    start = cycle;
    while (cells_held + cells_owed < target) begin
      int newest;
      step();
      newest = start;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        newest = (last_credit_cycle[cls] > newest) ? last_credit_cycle[cls] : newest;
      end
      if (cycle - newest > QUIET_CYCLES) begin
        break;
      end
    end
  endtask

  task automatic set_traffic(input bit enable, input int percent, input int min_len,
                             input int max_len);
    send_enable  = enable;
    send_percent = percent;
    min_length   = min_len;
    max_length   = max_len;
  endtask

  task automatic all_clients(input bit enable);
    for (int client = 0; client < NUM_PORTS; client++) begin
      client_enable[client] = enable;
      pop_only_class[client] = -1;
      read_bank_only[client] = -1;
      read_limit[client] = -1;
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    wr_valid <= '0;
    arrival_valid <= '0;
    enq_valid <= 1'b0;
    drop_valid <= 1'b0;
    pop_valid <= '0;
    cell_rd_valid <= '0;
    desc_free_valid <= '0;
    repeat (4) @(posedge clk);
    reset_model();
    rst_n <= 1'b1;
  endtask

  // credits appear only after the free lists are built, and within 1,024 cycles
  task automatic check_initial_credits();
    int start;
    start = cycle;
    while (hdr_balance[CLS_P] == 0 && cycle - start < 1100) begin
      step();
    end
    if (cycle - start < NUM_DESCS || cycle - start > 1024) begin
      fail($sformatf("first credits %0d cycles after reset", cycle - start));
    end
  endtask

  // sustained receive rate of one class at the full beat rate, with every
  // client reading as soon as it can and the credits delayed by the controller
  task automatic measure_rate(input kntb_class_e cls, input int length);
    int start_beats;
    int beats;
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    descs_per_client = 16;
    all_clients(1'b1);
    class_enable = '{default: 1'b0};
    class_enable[cls] = 1'b1;
    dest_enable = '{default: 1'b1};
    credit_delay = CONTROLLER_DELAY;
    beat_rate = 1'b1;
    set_traffic(1'b1, 100, length, length);
    run(RATE_WARMUP_CYCLES);
    start_beats = cells_written + empty_tlps;
    run(RATE_CYCLES);
    beats = cells_written + empty_tlps - start_beats;
    $display("  class %0d, %0d-byte tlps: %0d beats in %0d cycles", cls, 4 * length, beats,
             RATE_CYCLES);
    if (beats * 100 < RATE_PERCENT * RATE_CYCLES) begin
      fail($sformatf(
           "receive rate %0d beats in %0d cycles, under %0d%%", beats, RATE_CYCLES, RATE_PERCENT));
    end
    set_traffic(1'b0, 0, 1, 128);
    beat_rate = 1'b0;
    credit_delay = 0;
    class_enable = '{default: 1'b1};
    drain(20000);
    drop_percent = 5;
    local_percent = 5;
    inject_percent = 3;
    descs_per_client = 6;
  endtask


  // one-cycle pulses on the split pool ports, driven between two steps
  task automatic split_take(input int cells);
    split_take_valid = 1'b1;
    split_take_cells = CELL_CNT_W'(cells);
    step();
    split_take_valid = 1'b0;
  endtask

  task automatic split_return(input int cells);
    split_return_valid = 1'b1;
    split_return_cells = CELL_CNT_W'(cells);
    step();
    split_return_valid = 1'b0;
  endtask

  task automatic check_split_room(input int expected);
    run(4);
    if (int'(split_room) != expected) begin
      fail($sformatf("split pool room %0d, expected %0d", split_room, expected));
    end
  endtask

  // completions of later sub-requests are held, then linked or freed
  task automatic split_read_phase();
    int credits_before;
    int linked;
    $display("phase: held completions and the split-read pool");
    cfg.port[PORT].split_pool = CELL_CNT_W'(SPLIT_POOL_CELLS);
    cfg.port[PORT].cell_reserve = {CELL_CNT_W'(0), CELL_CNT_W'(1), CELL_CNT_W'(1)};
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    check_split_room(SPLIT_POOL_CELLS);
    split_take(SPLIT_TAKE_CELLS);
    check_split_room(SPLIT_POOL_CELLS - SPLIT_TAKE_CELLS);
    // posted writes for a stalled peer fill the credit pool first
    all_clients(1'b0);
    class_enable = '{1'b1, 1'b0, 1'b0};
    dest_enable  = '{1'b0, 1'b1, 1'b0, 1'b0};
    set_traffic(1'b1, 80, 16, 16);
    run_until_quiet(40000);
    // then completions are held up to the reservation; charged to the class
    // they would use up its reserve and stop its credits
    class_enable = '{1'b0, 1'b0, 1'b1};
    dest_enable = '{1'b0, 1'b0, 1'b1, 1'b1};
    hold_budget = SPLIT_HELD_CELLS;
    hold_only = 1'b1;
    set_traffic(1'b1, 80, 16, 16);
    run_until_quiet(40000);
    hold_only = 1'b0;
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    run(QUIET_CYCLES);
    $display("  %0d completions held, %0d cells, completion credits for %0d cells", held.size(),
             SPLIT_HELD_CELLS - hold_budget, credit_cells(CLS_CPL));
    if (hold_budget != 0) begin
      fail("not every planned completion was held");
    end
    if (credit_cells(CLS_CPL) < SPLIT_CREDIT_MIN_CELLS) begin
      fail($sformatf(
           "held completions took the completion credits: %0d cells left", credit_cells(CLS_CPL)));
    end
    // link every other held descriptor in order and free the rest
    linked = 0;
    foreach (held[index]) begin
      side_ops.push_back('{(index % 2 == 0) ? ENQ_LINK : ENQ_FREE, held[index]});
      linked += (index % 2 == 0) ? 1 : 0;
    end
    held.delete();
    run(200);
    split_return(SPLIT_TAKE_CELLS - SPLIT_HELD_CELLS);
    all_clients(1'b1);
    dest_enable  = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    drain(40000);
    $display("  %0d linked", linked);
    check_split_room(SPLIT_POOL_CELLS);

    // completions built by the bridge take only the descriptors kept for them
    all_clients(1'b0);
    synth_accepted = 0;
    for (int index = 0; index < 2 * SYNTH_DESCS; index++) begin
      tlp_t tlp;
      tlp.id = next_id++;
      tlp.num_cells = 0;
      tlp.written = 0;
      tlp.cells = '{default: '0};
      tlp.cell_read = '{default: 1'b0};
      tlp.desc = '0;
      tlp.desc_flips = 0;
      tlp.enq_cycle = 0;
      tlp.idx = '0;
      tlp.tlp_class = CLS_CPL;
      tlp.dest = kntb_port_t'(1 + index % 3);
      tlp.queue_class = CLS_CPL;
      tlp.end_kind = END_ENQ;
      tlp.desc.tlp_type = TLP_CPL;
      tlp.desc.cpl_status = CPL_CA;
      tlp.desc.requester_id = ID_W'($urandom);
      tlp.desc.tag = TAG_W'(index);
      tlp.desc.byte_count = BC_W'($urandom);
      side_ops.push_back('{ENQ_SYNTH, tlp});
    end
    run(300);
    $display("  %0d built completions accepted while no client reads", synth_accepted);
    if (synth_accepted != SYNTH_DESCS || synth_ready) begin
      fail($sformatf(
           "%0d built completions accepted, %0d descriptors kept for them",
           synth_accepted,
           SYNTH_DESCS
           ));
    end
    all_clients(1'b1);
    drain(20000);
    if (synth_accepted != 2 * SYNTH_DESCS) begin
      fail("built completions were not accepted again after their descriptors were freed");
    end
    cfg.port[PORT].split_pool = '0;
    cfg.port[PORT].cell_reserve = '0;
    drop_percent = 5;
    local_percent = 5;
    inject_percent = 3;
  endtask

  // fill every queue with no client reading
  task automatic fill_queues();
    all_clients(1'b0);
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    drop_percent = 0;
    inject_percent = 0;
    local_percent = 10;
    np_data_percent = 0;
    set_traffic(1'b1, 60, 1, 64);
    run(1500);
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
  endtask

  // purge of one port in this buffer; the model predicts what is freed, what
  // is answered from the local queue and the posted writes reported
  task automatic purge_port(input int target, input bit with_fence);
    int expected_posted[NUM_PORTS];
    int seen_posted[NUM_PORTS];
    int expected_bar0;
    int seen_bar0;
    int done_count;
    int start;
    int total_free;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      expected_posted[dest] = 0;
      seen_posted[dest] = 0;
    end
    expected_bar0 = 0;
    seen_bar0 = 0;
    purge = NUM_PORTS'(1) << target;
    purge_fence = with_fence ? purge : '0;
    step();
    purge = '0;
    start = cycle;
    done_count = 0;
    // pops granted up to the pulse are still answered from the queues
    repeat (2) begin
      step();
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        seen_posted[dest] += int'(purged_posted[dest]);
      end
      seen_bar0 += int'(bar0_drop);
      done_count += int'(purge_done[target]) + 2 * int'((purge_done & ~(NUM_PORTS'(1) << target)) != '0);
    end
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        bit freed;
        bit answered_read;
        answered_read = target != PORT && dest == target && cls == CLS_NP;
        if (target != PORT) begin
          freed = dest == target && !answered_read;
        end else begin
          freed = (dest != PORT && cls == CLS_NP)
              || (with_fence && dest != PORT && cls == CLS_P)
              || (with_fence && dest == PORT && cls == LOCAL_QUEUE_CLASS);
        end
        while (voq[dest][cls].size() > 0 && (freed || answered_read)) begin
          tlp_t tlp;
          tlp = voq[dest][cls].pop_front();
          if (answered_read) begin
            tlp.desc.local_kind = LOCAL_REJECT_CA;
            tlp.dest = PORT;
            tlp.queue_class = LOCAL_QUEUE_CLASS;
            tlp.enq_cycle = cycle;
            answered.push_back(tlp);
            continue;
          end
          if (cls == CLS_P && dest != PORT) begin
            expected_posted[dest]++;
          end
          if (dest == PORT && tlp.desc.local_kind == LOCAL_BAR0) begin
            expected_bar0++;
          end
          // local descriptors gave their cells back at the enqueue
          for (int cell_num = 0; cell_num < tlp.num_cells && dest != PORT; cell_num++) begin
            cell_memory.delete(int'(tlp.cells[cell_num]));
            cells_held--;
          end
          descs_held--;
          tlps_done++;
        end
      end
    end
    if (target == PORT && with_fence) begin
      answered.delete();
    end
    while (cycle - start < PURGE_CYCLES_MAX) begin
      step();
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        seen_posted[dest] += int'(purged_posted[dest]);
      end
      seen_bar0 += int'(bar0_drop);
      done_count += int'(purge_done[target]) + 2 * int'((purge_done & ~(NUM_PORTS'(1) << target)) != '0);
      if (done_count > 0 && cycle - start > 16) begin
        break;
      end
    end
    purge_cycles = cycle - start;
    $display("  purge of port %0d%0s done after %0d cycles, %0d BAR0 requests freed", target,
             with_fence ? " with fence" : "", cycle - start, seen_bar0);
    // traffic that ran during the walk ends before the cells are counted
    if (send_enable) begin
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      run(DROP_SETTLE_CYCLES);
    end
    if (seen_bar0 != expected_bar0) begin
      fail($sformatf("purge freed %0d BAR0 requests, expected %0d", seen_bar0, expected_bar0));
    end
    if (done_count != 1) begin
      fail($sformatf("purge of port %0d ended with %0d done pulses", target, done_count));
    end
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (seen_posted[dest] != expected_posted[dest]) begin
        fail($sformatf(
             "purge reported %0d posted writes toward %0d, expected %0d",
             seen_posted[dest],
             dest,
             expected_posted[dest]
             ));
      end
    end
    // reads of descriptors popped before the pulse finish first
    read_limit = '{default: 0};
    while (reads_in_flight[1].size() > 0 || reads_in_flight[2].size() > 0
           || reads_in_flight[3].size() > 0) begin
      step();
    end
    run(2);
    total_free = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      total_free += int'(dut.bank_free_count[bank]);
    end
    if (total_free != NUM_CELLS - cells_held) begin
      fail($sformatf(
           "%0d cells free after the purge, expected %0d", total_free, NUM_CELLS - cells_held));
    end
  endtask

  // A block of the own port frees the reads its host queued toward every
  // peer and keeps its posted writes, completions and local queue. The queues
  // it walked stay empty until the port is available again.
  task automatic block_phase();
    int reads;
    $display("phase: block of the own port");
    fill_queues();
    reads = 0;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (dest != PORT) reads += voq[dest][CLS_NP].size();
    end
    if (reads == 0) fail("no read was queued at the block");
    unavail[PORT] = 1'b1;
    purge_port(PORT, 1'b0);
    run(20);
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      if (dest != PORT && voq_nonempty[dest][CLS_NP]) begin
        fail($sformatf("a read toward port %0d is still queued after the block purge", dest));
      end
    end
    $display("  block purge freed %0d queued reads", reads);
    unavail[PORT] = 1'b0;
    all_clients(1'b1);
    drain(40000);
  endtask

  task automatic purge_phase();
    $display("phase: purge");
    fill_queues();
    purge_port(1, 1'b1);
    all_clients(1'b0);
    client_enable[PORT] = 1'b1;
    run(300);
    if (answered.size() != 0) begin
      fail("answered reads did not reach the local queue");
    end
    // short local writes first, so the walk of the local queue frees BAR0 requests
    all_clients(1'b0);
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    local_percent = 40;
    set_traffic(1'b1, 60, 1, 2);
    run(300);
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    fill_queues();
    // the own port is fenced: no credits, its posted and non-posted queues and
    // the local queue are freed, its completions stay
    fenced = 1'b1;
    run(4);
    begin
      int granted;
      int start;
      granted = 0;
      start   = cycle;
      purge_port(PORT, 1'b1);
      while (cycle - start < 200) begin
        step();
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          granted += int'(rx_credit[cls].hdr) + int'(rx_credit[cls].data);
        end
      end
      if (granted != 0) begin
        fail("credits granted while the port was fenced");
      end
    end
    purge_port(PORT, 1'b0);
    // the host starts from zero credits after release
    fenced = 1'b0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr_balance[cls]  = 0;
      data_balance[cls] = 0;
      delayed_hdr[cls]  = 0;
      delayed_data[cls] = 0;
    end
    delayed_credits.delete();
    run(100);
    if (hdr_balance[CLS_P] == 0 || hdr_balance[CLS_NP] == 0 || hdr_balance[CLS_CPL] == 0) begin
      fail("credits did not restart after release");
    end
    all_clients(1'b1);
    drain(40000);
    purge_with_pops();
    answer_fence_phase();
    late_link_phase();
    rejoin_phase();
    late_synth_phase();
    release_hold_phase();
    own_answer_phase();
    fenced_read_phase();
    drop_percent = 5;
    local_percent = 5;
    inject_percent = 3;
    np_data_percent = 20;
  endtask

  // the port's own buffer walks a queue that its client keeps popping on the
  // hint; pops granted after the pulse must be answered empty
  task automatic purge_with_pops();
    int queued;
    int start;
    int popped_before;
    int popped_total;
    all_clients(1'b0);
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
    class_enable = '{1'b1, 1'b0, 1'b0};
    set_traffic(1'b1, 60, 1, 16);
    start = cycle;
    while (voq[1][CLS_P].size() + ending.size() + arriving.size() < PURGE_POP_DESCS
           && cycle - start < 20000) begin
      step();
    end
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    queued = voq[1][CLS_P].size();
    descs_per_client = NUM_DESCS;
    client_enable[1] = 1'b1;
    pop_only_class[1] = int'(CLS_P);
    fenced = 1'b1;
    popped_before = descs_popped[1];
    run(8);
    purge_port(PORT, 1'b1);
    popped_total = descs_popped[1] - popped_before;
    run(100);
    if (descs_popped[1] - popped_before != popped_total) begin
      fail("a walked queue returned a descriptor after the purge");
    end
    $display("  client 1 took %0d of %0d queued posted writes, the walk freed the other %0d",
             popped_total, queued, queued - popped_total);
    if (queued < PURGE_POP_DESCS || popped_total == 0) begin
      fail("the purge with client pops was not set up");
    end
    fenced = 1'b0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr_balance[cls]  = 0;
      data_balance[cls] = 0;
      delayed_hdr[cls]  = 0;
      delayed_data[cls] = 0;
    end
    delayed_credits.delete();
    descs_per_client = 6;
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    all_clients(1'b1);
    drain(40000);
  endtask

  // The fence purge of the own port lands while the walk of a peer purge is
  // still answering its reads. An answer linked after the local queue was
  // detached would stay there and be popped, so every answer not yet linked
  // must be freed, and the local client must see nothing after the detach.
  task automatic answer_fence_phase();
    int start;
    int queued;
    int popped;
    int popped_total;
    int dones;
    int freed_answers;
    freed_answers = 0;
    for (int delay = 2; delay < 14; delay++) begin
      all_clients(1'b0);
      drop_percent = 0;
      local_percent = 0;
      inject_percent = 0;
      np_data_percent = 0;
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
      class_enable = '{1'b0, 1'b1, 1'b0};
      set_traffic(1'b1, 60, 1, 16);
      start = cycle;
      while (voq[1][CLS_NP].size() + ending.size() + arriving.size() < ANSWER_FENCE_READS
             && cycle - start < 20000) begin
        step();
      end
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      queued = voq[1][CLS_NP].size();
      if (queued < ANSWER_FENCE_READS) fail("the reads toward port 1 were not queued");
      client_enable[PORT] = 1'b1;
      pop_only_class[PORT] = int'(LOCAL_QUEUE_CLASS);
      popped = answers_returned;

      purge = NUM_PORTS'(1) << 1;
      purge_fence = purge;
      step();
      purge = '0;
      while (voq[1][CLS_NP].size() > 0) begin
        tlp_t tlp;
        tlp = voq[1][CLS_NP].pop_front();
        tlp.desc.local_kind = LOCAL_REJECT_CA;
        tlp.dest = PORT;
        tlp.queue_class = LOCAL_QUEUE_CLASS;
        tlp.enq_cycle = cycle;
        answered.push_back(tlp);
      end
      run(delay);

      fenced = 1'b1;
      purge = NUM_PORTS'(1) << PORT;
      purge_fence = purge;
      step();
      purge = '0;
      // pops granted up to the pulse are still answered
      run(2);
      popped_total = answers_returned - popped;
      foreach (answered[index]) begin
        descs_held--;
        tlps_done++;
        freed_answers++;
      end
      answered.delete();
      start = cycle;
      dones = 0;
      while (cycle - start < PURGE_CYCLES_MAX && dones < 2) begin
        step();
        dones += int'(purge_done[1]) + int'(purge_done[PORT]);
      end
      run(100);
      if (dones != 2) fail($sformatf("the two purges ended with %0d done pulses", dones));
      if (answers_returned - popped != popped_total) begin
        fail("an answered read reached the local client after the own fence purge");
      end
      if (int'(dut.desc_free_count) != NUM_DESCS - descs_held) begin
        fail($sformatf("%0d descriptors free after the purges, expected %0d", dut.desc_free_count,
                       NUM_DESCS - descs_held));
      end

      fenced = 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_balance[cls]  = 0;
        data_balance[cls] = 0;
        delayed_hdr[cls]  = 0;
        delayed_data[cls] = 0;
      end
      delayed_credits.delete();
      dest_enable = '{default: 1'b1};
      class_enable = '{default: 1'b1};
      all_clients(1'b1);
      drain(40000);
    end
    $display("  answers freed by the own fence purge: %0d", freed_answers);
  endtask

  // The host keeps sending toward peer 1 in the cycles around the start of its purge, while
  // the purge of peer 2 is still walking, as the ingress does with TLPs whose lookup ended
  // before the peer became unavailable. A TLP linked after its queue was detached would stay
  // in the live queue, so every TLP toward peer 1 must be walked, and the read among them
  // answered.
  task automatic late_link_phase();
    int start;
    int pulse_cycle;
    int early_links;
    int late_links;
    int total_free;
    int expected_posted[NUM_PORTS];
    int posted_before[NUM_PORTS];
    int dones_before[NUM_PORTS];
    $display("phase: enqueues around a purge start");
    foreach (LATE_LINK_LEADS[lead]) begin
      all_clients(1'b0);
      drop_percent = 0;
      local_percent = 0;
      inject_percent = 0;
      np_data_percent = 0;
      dest_enable = '{1'b0, 1'b0, 1'b1, 1'b0};
      class_enable = '{1'b1, 1'b0, 1'b0};
      set_traffic(1'b1, 60, 1, 16);
      start = cycle;
      while (voq[2][CLS_P].size() + ending.size() + arriving.size() < LATE_LINK_WALK_DESCS
             && cycle - start < 20000) begin
        step();
      end
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      if (voq[2][CLS_P].size() < LATE_LINK_WALK_DESCS)
        fail("the writes toward port 2 were not queued");

      posted_before = posted_purged_seen;
      dones_before = purge_done_seen;
      unavail = (NUM_PORTS'(1) << 1) | (NUM_PORTS'(1) << 2);
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
      class_enable = '{1'b1, 1'b1, 1'b0};
      set_traffic(1'b1, 90, 1, 4);
      run(LATE_LINK_EARLY_CYCLES);
      purge = NUM_PORTS'(1) << 2;
      step();
      purge = '0;
      run(LATE_LINK_LEADS[lead]);
      purge = NUM_PORTS'(1) << 1;
      step();
      purge = '0;
      pulse_cycle = cycle;
      run(LATE_LINK_CYCLES);
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      start = cycle;
      while (purge_done_seen[1] == dones_before[1] || purge_done_seen[2] == dones_before[2]) begin
        if (cycle - start > PURGE_CYCLES_MAX) begin
          fail("the purges of ports 1 and 2 did not end");
          break;
        end
        step();
      end
      run(DROP_SETTLE_CYCLES);

      // everything toward the two peers is gone, the reads toward port 1 as answers
      early_links = 0;
      late_links = 0;
      expected_posted = '{default: 0};
      for (int dest = 1; dest <= 2; dest++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          while (voq[dest][cls].size() > 0) begin
            tlp_t tlp;
            tlp = voq[dest][cls].pop_front();
            early_links += int'(dest == 1 && tlp.enq_cycle <= pulse_cycle);
            late_links += int'(dest == 1 && tlp.enq_cycle > pulse_cycle);
            if (cls == CLS_NP) begin
              tlp.desc.local_kind = LOCAL_REJECT_CA;
              tlp.dest = PORT;
              tlp.queue_class = LOCAL_QUEUE_CLASS;
              tlp.enq_cycle = cycle;
              answered.push_back(tlp);
              continue;
            end
            expected_posted[dest] += int'(cls == CLS_P);
            for (int cell_num = 0; cell_num < tlp.num_cells; cell_num++) begin
              cell_memory.delete(int'(tlp.cells[cell_num]));
              cells_held--;
            end
            descs_held--;
            tlps_done++;
          end
        end
      end
      $display(
          "  purge starts %0d cycles apart: %0d TLPs toward port 1 enqueued before its purge began, %0d after",
          LATE_LINK_LEADS[lead] + 1, early_links, late_links);
      if (early_links == 0 || late_links == 0)
        fail("the enqueues around the purge start were not set up");
      if (voq_nonempty[1] != '0 || voq_nonempty[2] != '0) begin
        fail("a queue toward a purged port still holds a descriptor");
      end
      for (int dest = 1; dest <= 2; dest++) begin
        if (purge_done_seen[dest] - dones_before[dest] != 1) begin
          fail($sformatf(
               "the purge of port %0d ended with %0d done pulses",
               dest,
               purge_done_seen[dest] - dones_before[dest]
               ));
        end
        if (posted_purged_seen[dest] - posted_before[dest] != expected_posted[dest]) begin
          fail($sformatf(
               "purge reported %0d posted writes toward %0d, expected %0d",
               posted_purged_seen[dest] - posted_before[dest],
               dest,
               expected_posted[dest]
               ));
        end
      end
      total_free = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        total_free += int'(dut.bank_free_count[bank]);
      end
      if (total_free != NUM_CELLS - cells_held) begin
        fail($sformatf(
             "%0d cells free after the purges, expected %0d", total_free, NUM_CELLS - cells_held));
      end

      // the answers leave through the local client
      client_enable[PORT]  = 1'b1;
      pop_only_class[PORT] = int'(LOCAL_QUEUE_CLASS);
      run(300);
      if (answered.size() != 0) fail("answered reads did not reach the local queue");
      if (int'(dut.desc_free_count) != NUM_DESCS - descs_held) begin
        fail($sformatf(
             "%0d descriptors free after the purges, expected %0d",
             dut.desc_free_count,
             NUM_DESCS - descs_held
             ));
      end

      unavail = '0;
      dest_enable = '{default: 1'b1};
      class_enable = '{default: 1'b1};
      all_clients(1'b1);
      drain(40000);
    end
  endtask

  // A completion held before the purge of its requester and linked in the cycles after the walk
  // has taken every list of that port must send the port back to the walk, so the purge is still
  // answered and the completion is freed with the writes already queued.
  task automatic rejoin_phase();
    int start;
    int drain_starts;
    int drain_hits;
    int expected_posted;
    int total_free;
    int posted_before;
    int dones_before;
    bit draining;
    tlp_t late_tlp;
    $display("phase: late link while a purge drains");
    cfg.port[PORT].split_pool = CELL_CNT_W'(SPLIT_POOL_CELLS);
    run(4);
    drain_hits = 0;
    for (int delay = 0; delay < REJOIN_DELAYS; delay++) begin
      all_clients(1'b0);
      drop_percent = 0;
      local_percent = 0;
      inject_percent = 0;
      np_data_percent = 0;

      // completions toward port 1 held at the enqueue port, in cells taken from the split pool
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
      class_enable = '{1'b0, 1'b0, 1'b1};
      split_take(REJOIN_HOLD_CELLS);
      hold_budget = REJOIN_HOLD_CELLS;
      hold_only = 1'b1;
      set_traffic(1'b1, 80, REJOIN_WRITE_DWS, REJOIN_WRITE_DWS);
      start = cycle;
      while (held.size() + ending.size() + arriving.size() < REJOIN_HELD_TLPS
             && cycle - start < 20000) begin
        step();
      end
      hold_only = 1'b0;
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      split_return(hold_budget);
      hold_budget = 0;
      if (held.size() == 0) begin
        fail("no completion toward port 1 was held");
        break;
      end

      // a few long writes queued toward port 1, so the drain lasts while their cells are released
      class_enable = '{1'b1, 1'b0, 1'b0};
      set_traffic(1'b1, 60, REJOIN_WRITE_DWS, REJOIN_WRITE_DWS);
      start = cycle;
      while (voq[1][CLS_P].size() + ending.size() + arriving.size() < REJOIN_QUEUED_DESCS
             && cycle - start < 20000) begin
        step();
      end
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      if (voq[1][CLS_P].size() < REJOIN_QUEUED_DESCS) begin
        fail("the writes toward port 1 were not queued");
      end

      // purge, then after a swept delay the frees of the other held completions, whose cells
      // keep the port draining, and the link behind them
      posted_before = posted_purged_seen[1];
      dones_before = purge_done_seen[1];
      unavail = NUM_PORTS'(1) << 1;
      purge = NUM_PORTS'(1) << 1;
      step();
      purge = '0;
      run(delay);
      late_tlp = held.pop_back();
      while (held.size() > 0) begin
        side_ops.push_back('{ENQ_FREE, held.pop_front()});
      end
      side_ops.push_back('{ENQ_LINK, late_tlp});

      // the purge must be answered within the walk budget
      drain_starts = 0;
      draining = 1'b0;
      start = cycle;
      while (purge_done_seen[1] == dones_before || side_ops.size() > 0) begin
        if (cycle - start > PURGE_CYCLES_MAX) begin
          fail($sformatf("the purge of port 1 was not answered, link %0d cycles after the pulse",
                         delay));
          break;
        end
        step();
        drain_starts += int'(dut.u_queues.u_purge.port_drain_q[1] && !draining);
        draining = dut.u_queues.u_purge.port_drain_q[1];
      end
      drain_hits += int'(drain_starts > 1);
      run(DROP_SETTLE_CYCLES);

      // the writes and the late completion are gone, none of them popped
      if (voq[1][CLS_CPL].size() != 1 || voq[1][CLS_CPL][0].id != late_tlp.id) begin
        fail("the late completion is not the one linked toward port 1");
      end
      expected_posted = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        while (voq[1][cls].size() > 0) begin
          tlp_t tlp;
          tlp = voq[1][cls].pop_front();
          expected_posted += int'(cls == CLS_P);
          for (int cell_num = 0; cell_num < tlp.num_cells; cell_num++) begin
            cell_memory.delete(int'(tlp.cells[cell_num]));
            cells_held--;
          end
          descs_held--;
          tlps_done++;
        end
      end
      if (voq_nonempty[1] != '0) fail("a queue toward port 1 still holds a descriptor");
      if (purge_done_seen[1] - dones_before != 1) begin
        fail($sformatf("the purge of port 1 ended with %0d done pulses",
                       purge_done_seen[1] - dones_before));
      end
      if (posted_purged_seen[1] - posted_before != expected_posted) begin
        fail($sformatf("purge reported %0d posted writes toward 1, expected %0d",
                       posted_purged_seen[1] - posted_before, expected_posted));
      end
      total_free = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        total_free += int'(dut.bank_free_count[bank]);
      end
      if (total_free != NUM_CELLS - cells_held) begin
        fail($sformatf("%0d cells free after the purge, expected %0d", total_free,
                       NUM_CELLS - cells_held));
      end
      if (int'(dut.desc_free_count) != NUM_DESCS - descs_held) begin
        fail($sformatf("%0d descriptors free after the purge, expected %0d", dut.desc_free_count,
                       NUM_DESCS - descs_held));
      end

      // port 1 pops again and must find its queues empty
      unavail = '0;
      client_enable[1] = 1'b1;
      run(300);
      dest_enable = '{default: 1'b1};
      class_enable = '{default: 1'b1};
      all_clients(1'b1);
      drain(40000);
    end
    $display("  %0d of %0d late links landed while port 1 drained", drain_hits, REJOIN_DELAYS);
    check_split_room(SPLIT_POOL_CELLS);
    cfg.port[PORT].split_pool = '0;
  endtask

  function automatic bit link_waiting();
    return (enq_valid && enq_op == ENQ_LINK)
        || (dut.u_queues.e1_valid && dut.u_queues.e1_op == ENQ_LINK)
        || (dut.u_queues.e2_valid && dut.u_queues.e2_op == ENQ_LINK);
  endfunction

  // A completion toward peer 1 waits in the enqueue stages behind frees that yield to the long
  // walk of peer 2. Peer 1 becomes unavailable, is purged and is released as soon as the buffer
  // answers. The walked completions hold no cells, so one free can pass in the cycle the drain of
  // port 1 ends, and the walk takes the store again before the next. The late completion must
  // reach the links before port 1 is answered, be freed, and never reach the live queue toward
  // peer 1. A second kind of pass has one free ahead of it instead of two, so it waits in the
  // first enqueue stage with no link at the enqueue port. A third has no link at all and a longer
  // walk of peer 2, and the frees toward peer 1 must not hold its purge past the walk budget.
  task automatic release_hold_phase();
    int start;
    int waited;
    int expected_posted;
    int total_free;
    int posted_before;
    int dones_before[NUM_PORTS];
    bit link_held;
    bit link_late;
    bit linked;
    tlp_t late_tlp;
    $display("phase: link toward a peer released during the walk of another");
    cfg.port[PORT].split_pool = CELL_CNT_W'(SPLIT_POOL_CELLS);
    run(4);
    waited = 0;
    for (int pass = 0; pass < 3 * RELEASE_DELAYS; pass++) begin
      int delay;
      int ahead;
      int walk_descs;
      int held_descs;
      int held_cells;

      delay = pass / 3;
      ahead = RELEASE_HELD_TLPS - 1 - pass % 3;
      linked = ahead > 0;
      walk_descs = linked ? RELEASE_WALK_DESCS : RELEASE_LONG_WALK_DESCS;
      all_clients(1'b0);
      drop_percent = 0;
      local_percent = 0;
      inject_percent = 0;
      np_data_percent = 0;

      // completions toward port 1 held at the enqueue port
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
      class_enable = '{1'b0, 1'b0, 1'b1};
      split_take(REJOIN_HOLD_CELLS);
      hold_budget = REJOIN_HOLD_CELLS;
      hold_only = 1'b1;
      set_traffic(1'b1, 80, 1, 8);
      start = cycle;
      while (held.size() + ending.size() + arriving.size() < RELEASE_HELD_TLPS
             && cycle - start < 20000) begin
        step();
      end
      hold_only = 1'b0;
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      split_return(hold_budget);
      hold_budget = 0;
      if (held.size() < RELEASE_HELD_TLPS) begin
        fail("the completions toward port 1 were not held");
        break;
      end

      // completions without data toward port 2, whose walk leaves the cell release idle
      dest_enable = '{1'b0, 1'b0, 1'b1, 1'b0};
      class_enable = '{1'b0, 1'b0, 1'b1};
      cpl_without_data = 1'b1;
      set_traffic(1'b1, 60, 1, 16);
      start = cycle;
      while (voq[2][CLS_CPL].size() + ending.size() + arriving.size() < walk_descs
             && cycle - start < 20000) begin
        step();
      end
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      cpl_without_data = 1'b0;
      if (voq[2][CLS_CPL].size() < walk_descs) begin
        fail("the completions toward port 2 were not queued");
      end

      // the frees yield to the walk of port 2 and the link waits behind them
      posted_before = posted_purged_seen[2];
      dones_before = purge_done_seen;
      unavail = NUM_PORTS'(1) << 2;
      purge = NUM_PORTS'(1) << 2;
      step();
      purge = '0;
      run(delay);
      held_descs = held.size();
      held_cells = 0;
      foreach (held[index]) held_cells += held[index].num_cells;
      if (linked) begin
        late_tlp = held.pop_back();
        for (int index = 0; index < ahead; index++) begin
          side_ops.push_back('{ENQ_FREE, held.pop_front()});
        end
        side_ops.push_back('{ENQ_LINK, late_tlp});
      end
      while (held.size() > 0) begin
        side_ops.push_back('{ENQ_FREE, held.pop_front()});
      end
      run(RELEASE_SETTLE_CYCLES);

      // port 1 is purged and released as soon as this buffer answers
      unavail[1] = 1'b1;
      link_held = link_waiting();
      run(RELEASE_SETTLE_CYCLES);
      purge = NUM_PORTS'(1) << 1;
      step();
      purge = '0;
      start = cycle;
      link_late = 1'b0;
      while (purge_done_seen[1] == dones_before[1]) begin
        if (cycle - start > PURGE_CYCLES_MAX) begin
          fail("the purge of port 1 was not answered");
          break;
        end
        link_late = link_waiting();
        step();
      end
      if (link_late) fail("port 1 was answered before the late completion reached the links");
      if (!linked) begin
        purge_cycles = cycle - start;
        check_walk("purge of port 1 behind frees toward it", held_descs, held_cells);
      end
      unavail[1] = 1'b0;
      waited += int'(link_held);
      start = cycle;
      while (purge_done_seen[2] == dones_before[2] || side_ops.size() > 0 || link_waiting()) begin
        if (cycle - start > PURGE_CYCLES_MAX) begin
          fail("the purge of port 2 was not answered");
          break;
        end
        step();
      end
      run(DROP_SETTLE_CYCLES);

      if (voq_nonempty[1] != '0) begin
        fail($sformatf(
             "a completion reached the queue toward port 1 after its release, link %0d cycles late",
             delay));
      end
      if (linked && (voq[1][CLS_CPL].size() != 1 || voq[1][CLS_CPL][0].id != late_tlp.id)) begin
        fail("the late completion is not the one linked toward port 1");
      end
      if (!linked && voq[1][CLS_CPL].size() != 0) fail("a completion was linked toward port 1");
      expected_posted = 0;
      for (int dest = 1; dest <= 2; dest++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          while (voq[dest][cls].size() > 0) begin
            tlp_t tlp;
            tlp = voq[dest][cls].pop_front();
            expected_posted += int'(dest == 2 && cls == CLS_P);
            for (int cell_num = 0; cell_num < tlp.num_cells; cell_num++) begin
              cell_memory.delete(int'(tlp.cells[cell_num]));
              cells_held--;
            end
            descs_held--;
            tlps_done++;
          end
        end
      end
      if (voq_nonempty[2] != '0) fail("a queue toward port 2 still holds a descriptor");
      for (int dest = 1; dest <= 2; dest++) begin
        if (purge_done_seen[dest] - dones_before[dest] != 1) begin
          fail($sformatf("the purge of port %0d ended with %0d done pulses", dest,
                         purge_done_seen[dest] - dones_before[dest]));
        end
      end
      if (posted_purged_seen[2] - posted_before != expected_posted) begin
        fail($sformatf("purge reported %0d posted writes toward 2, expected %0d",
                       posted_purged_seen[2] - posted_before, expected_posted));
      end
      total_free = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        total_free += int'(dut.bank_free_count[bank]);
      end
      if (total_free != NUM_CELLS - cells_held) begin
        fail($sformatf("%0d cells free after the purges, expected %0d", total_free,
                       NUM_CELLS - cells_held));
      end

      if (int'(dut.desc_free_count) != NUM_DESCS - descs_held) begin
        fail($sformatf("%0d descriptors free after the purges, expected %0d", dut.desc_free_count,
                       NUM_DESCS - descs_held));
      end

      unavail = '0;
      client_enable[1] = 1'b1;
      run(300);
      dest_enable = '{default: 1'b1};
      class_enable = '{default: 1'b1};
      all_clients(1'b1);
      drain(40000);
    end
    $display("  %0d of %0d links still waited when port 1 was purged", waited, 3 * RELEASE_DELAYS);
    if (waited == 0) fail("no link waited for the walk of port 2");
    check_split_room(SPLIT_POOL_CELLS);
    cfg.port[PORT].split_pool = '0;
  endtask

  // A peer egress popped reads of the host before the host was fenced and answers them only after
  // the own fence purge was answered. Every such answer is freed until the port is available
  // again, because the reads were sent before the host was reset.
  task automatic own_answer_phase();
    int start;
    int dones_before[NUM_PORTS];
    int returned_before;
    $display("phase: answers toward the own port after its fence purge");
    all_clients(1'b0);
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    np_data_percent = 0;
    dest_enable = '{1'b0, 1'b0, 1'b1, 1'b0};
    class_enable = '{1'b0, 1'b1, 1'b0};
    set_traffic(1'b1, 60, 1, 16);
    start = cycle;
    while (voq[2][CLS_NP].size() + ending.size() + arriving.size() < OWN_ANSWER_READS
           && cycle - start < 20000) begin
      step();
    end
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    if (voq[2][CLS_NP].size() < OWN_ANSWER_READS) fail("the reads toward port 2 were not queued");

    // client 2 pops every read and holds its frees
    free_stall[2] = 1'b1;
    client_enable[2] = 1'b1;
    pop_only_class[2] = int'(CLS_NP);
    start = cycle;
    while (voq[2][CLS_NP].size() > 0 && cycle - start < 2000) begin
      step();
    end
    run(20);
    if (free_pending[2].size() < OWN_ANSWER_READS) fail("client 2 did not pop the reads");

    // port 2 and the own port are purged and answered while the frees wait
    dones_before = purge_done_seen;
    unavail = (NUM_PORTS'(1) << PORT) | (NUM_PORTS'(1) << 2);
    fenced = 1'b1;
    run(RELEASE_SETTLE_CYCLES);
    purge = NUM_PORTS'(1) << 2;
    step();
    purge = NUM_PORTS'(1) << PORT;
    purge_fence = purge;
    step();
    purge = '0;
    purge_fence = '0;
    start = cycle;
    while (purge_done_seen[PORT] == dones_before[PORT] || purge_done_seen[2] == dones_before[2])
    begin
      if (cycle - start > PURGE_CYCLES_MAX) begin
        fail("the purges of port 2 and the own port did not end");
        break;
      end
      step();
    end
    run(4);

    // the answers come after the done pulse and must all be freed
    answer_percent = 100;
    free_stall[2] = 1'b0;
    start = cycle;
    while (free_pending[2].size() > 0 && cycle - start < 2000) begin
      step();
    end
    run(100);
    if (answered.size() != OWN_ANSWER_READS) fail("client 2 did not answer every read");
    if (voq_nonempty[PORT] != '0) begin
      fail("an answer reached the local queue while its port was unavailable");
    end
    foreach (answered[index]) begin
      descs_held--;
      tlps_done++;
    end
    answered.delete();
    if (int'(dut.desc_free_count) != NUM_DESCS - descs_held) begin
      fail($sformatf("%0d descriptors free after the answers, expected %0d", dut.desc_free_count,
                     NUM_DESCS - descs_held));
    end
    returned_before = answers_returned;
    client_enable[PORT] = 1'b1;
    pop_only_class[PORT] = int'(LOCAL_QUEUE_CLASS);
    run(100);
    if (answers_returned != returned_before) fail("the local client popped an answer");

    answer_percent = 0;
    fenced = 1'b0;
    unavail = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr_balance[cls]  = 0;
      data_balance[cls] = 0;
      delayed_hdr[cls]  = 0;
      delayed_data[cls] = 0;
    end
    delayed_credits.delete();
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    all_clients(1'b1);
    drain(40000);
  endtask

  // Reads of the host wait behind frees that yield to the walk of peer 2 while the own port is
  // fenced and purged, and the own port is released in the cycle of the purge pulse of peer 1.
  // A read that links up to the detach cycle of peer 1 was closed by the own fence and must be
  // freed. One that links later is answered toward the released host.
  task automatic fenced_read_phase();
    int start;
    int walk_start;
    int link_offset;
    int pulse_offset;
    int reads;
    int hits;
    int answers;
    int straddles;
    int freed_here;
    bit answer_due;
    int dones_before[NUM_PORTS];
    tlp_t read;
    $display("phase: read of the fenced host linked as peer 1 is purged");
    cfg.port[PORT].split_pool = CELL_CNT_W'(SPLIT_POOL_CELLS);
    run(4);
    link_offset = -1;
    hits = 0;
    answers = 0;
    straddles = 0;
    for (int pass = 0; pass <= FENCED_READ_ROUNDS * (2 * FENCED_READ_SPREAD + 1); pass++) begin
      bit calibrate;
      calibrate = pass == 0;
      if (!calibrate && link_offset < 0) break;
      // a pulse set k cycles into the walk detaches at edge k + 2 of the walk
      pulse_offset = link_offset - 2 - FENCED_READ_SPREAD
          + (pass - 1) % (2 * FENCED_READ_SPREAD + 1);
      all_clients(1'b0);
      drop_percent = 0;
      local_percent = 0;
      inject_percent = 0;
      np_data_percent = 0;

      // completions toward port 1 held at the enqueue port
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
      class_enable = '{1'b0, 1'b0, 1'b1};
      split_take(REJOIN_HOLD_CELLS);
      hold_budget = REJOIN_HOLD_CELLS;
      hold_only = 1'b1;
      set_traffic(1'b1, 80, 1, 8);
      start = cycle;
      while (held.size() + ending.size() + arriving.size() < RELEASE_HELD_TLPS
             && cycle - start < 20000) begin
        step();
      end
      hold_only = 1'b0;
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      split_return(hold_budget);
      hold_budget = 0;
      if (held.size() < RELEASE_HELD_TLPS) begin
        fail("the completions toward port 1 were not held");
        break;
      end

      // completions without data toward port 2
      dest_enable = '{1'b0, 1'b0, 1'b1, 1'b0};
      class_enable = '{1'b0, 1'b0, 1'b1};
      cpl_without_data = 1'b1;
      set_traffic(1'b1, 60, 1, 16);
      start = cycle;
      while (voq[2][CLS_CPL].size() + ending.size() + arriving.size() < RELEASE_WALK_DESCS
             && cycle - start < 20000) begin
        step();
      end
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      cpl_without_data = 1'b0;

      // frees behind the walk of port 2, and reads toward port 1 behind them
      dones_before = purge_done_seen;
      unavail = NUM_PORTS'(1) << 2;
      purge = NUM_PORTS'(1) << 2;
      fenced_read_walk_edge = -1;
      step();
      purge = '0;
      start = cycle;
      while (fenced_read_walk_edge < 0 && cycle - start < FENCED_READ_WALK_WAIT) step();
      walk_start = cycle;
      if (fenced_read_walk_edge < 0) fail("the walk of port 2 did not start");
      for (int index = 0; index < RELEASE_HELD_TLPS; index++) begin
        side_ops.push_back('{ENQ_FREE, held.pop_front()});
      end
      start = cycle;
      while (!(side_ops.size() == 1 && enq_valid) && cycle - start < RELEASE_SETTLE_CYCLES) begin
        step();
      end
      if (side_ops.size() != 1) fail("the frees did not wait for the walk of port 2");
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
      class_enable = '{1'b0, 1'b1, 1'b0};
      set_traffic(1'b1, 30, 1, 16);
      while (ending.size() + arriving.size() < FENCED_READ_BURST && cycle - start < 2000) step();
      set_traffic(1'b0, 0, 1, 128);
      while (arriving.size() > 0 && cycle - start < 2000) step();
      reads = ending.size();
      if (reads < FENCED_READ_BURST || side_ops.size() != 1) begin
        fail("the reads toward port 1 did not wait behind the frees");
      end

      // the own port is fenced and purged while the reads wait
      fenced_read_links.delete();
      fenced_read_pulse_edge = -1;
      unavail = (NUM_PORTS'(1) << PORT) | (NUM_PORTS'(1) << 1) | (NUM_PORTS'(1) << 2);
      fenced = 1'b1;
      purge = NUM_PORTS'(1) << PORT;
      purge_fence = purge;
      step();
      purge = '0;
      purge_fence = '0;

      // release of the own port in the cycle of the pulse of port 1, after the link when measuring
      start = cycle;
      while (purge_done_seen[PORT] == dones_before[PORT]
             || (calibrate ? fenced_read_links.size() == 0 : cycle - walk_start < pulse_offset))
      begin
        if (cycle - start > PURGE_CYCLES_MAX) begin
          fail("the own fence purge did not end");
          break;
        end
        step();
      end
      if (!calibrate && cycle - walk_start != pulse_offset) begin
        fail($sformatf("the own fence purge ended after the pulse offset %0d", pulse_offset));
      end
      unavail[PORT] = 1'b0;
      fenced = 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_balance[cls]  = 0;
        data_balance[cls] = 0;
        delayed_hdr[cls]  = 0;
        delayed_data[cls] = 0;
      end
      delayed_credits.delete();
      purge = NUM_PORTS'(1) << 1;
      step();
      purge = '0;
      if (calibrate) begin
        link_offset = fenced_read_links[0] - fenced_read_walk_edge;
        $display("  read linked %0d cycles after the walk of port 2 began", link_offset);
      end

      // held completions left over are freed behind the reads
      start = cycle;
      while (fenced_read_links.size() < reads && cycle - start < PURGE_CYCLES_MAX) step();
      while (held.size() > 0 || purge_done_seen[1] == dones_before[1]
             || purge_done_seen[2] == dones_before[2] || side_ops.size() > 0 || link_waiting())
      begin
        if (cycle - start > PURGE_CYCLES_MAX) begin
          fail("the purges of port 1 and port 2 did not end");
          break;
        end
        while (held.size() > 0) begin
          side_ops.push_back('{ENQ_FREE, held.pop_front()});
        end
        step();
      end
      run(DROP_SETTLE_CYCLES);

      // freed up to the detach cycle, answered after it
      if (voq[1][CLS_NP].size() != reads || fenced_read_links.size() != reads) begin
        fail($sformatf("%0d reads queued toward port 1 and %0d linked, expected %0d",
                       voq[1][CLS_NP].size(), fenced_read_links.size(), reads));
      end
      answer_due = 1'b0;
      freed_here = 0;
      while (voq[1][CLS_NP].size() > 0 && fenced_read_links.size() > 0) begin
        int link_edge;
        read = voq[1][CLS_NP].pop_front();
        link_edge = fenced_read_links.pop_front();
        hits += int'(link_edge == fenced_read_pulse_edge + 1);
        if (link_edge > fenced_read_pulse_edge + 1) begin
          read.desc.local_kind = LOCAL_REJECT_CA;
          read.dest = PORT;
          read.queue_class = LOCAL_QUEUE_CLASS;
          read.enq_cycle = cycle;
          answered.push_back(read);
          answers++;
          answer_due = 1'b1;
        end else begin
          descs_held--;
          tlps_done++;
          freed_here++;
        end
      end
      straddles += int'(answer_due && freed_here > 0);
      if (answer_due && voq_nonempty[PORT] != (NUM_CLASSES'(1) << LOCAL_QUEUE_CLASS)) begin
        fail("a read linked after the detach was not answered");
      end
      if (!answer_due && voq_nonempty[PORT] != '0) begin
        fail($sformatf("a read of the fenced host was answered, pulse %0d cycles into the walk",
                       pulse_offset));
      end
      while (voq[2][CLS_CPL].size() > 0) begin
        void'(voq[2][CLS_CPL].pop_front());
        descs_held--;
        tlps_done++;
      end
      if (voq_nonempty[1] != '0 || voq_nonempty[2] != '0) begin
        fail("a queue toward port 1 or port 2 still holds a descriptor");
      end
      if (int'(dut.desc_free_count) != NUM_DESCS - descs_held) begin
        fail($sformatf("%0d descriptors free after the purges, expected %0d", dut.desc_free_count,
                       NUM_DESCS - descs_held));
      end

      unavail = '0;
      dest_enable = '{default: 1'b1};
      class_enable = '{default: 1'b1};
      all_clients(1'b1);
      drain(40000);
    end
    $display("  %0d reads linked in the detach cycle, %0d answered after it, %0d passes on both sides",
             hits, answers, straddles);
    if (hits == 0) fail("no read linked in the cycle port 1 detached its queue");
    if (straddles == 0) fail("no pass linked reads on both sides of the detach");
    check_split_room(SPLIT_POOL_CELLS);
    cfg.port[PORT].split_pool = '0;
  endtask

  function automatic tlp_t built_completion(input kntb_port_t dest, input int tag);
    tlp_t tlp;
    tlp.id = next_id++;
    tlp.num_cells = 0;
    tlp.written = 0;
    tlp.cells = '{default: '0};
    tlp.cell_read = '{default: 1'b0};
    tlp.desc = '0;
    tlp.desc_flips = 0;
    tlp.enq_cycle = 0;
    tlp.idx = '0;
    tlp.tlp_class = CLS_CPL;
    tlp.dest = dest;
    tlp.queue_class = CLS_CPL;
    tlp.end_kind = END_ENQ;
    tlp.desc.tlp_type = TLP_CPL;
    tlp.desc.cpl_status = CPL_CA;
    tlp.desc.requester_id = ID_W'($urandom);
    tlp.desc.tag = TAG_W'(tag);
    tlp.desc.byte_count = BC_W'($urandom);
    return tlp;
  endfunction

  // A built completion that the ingress took while a descriptor was kept for it can still be
  // waiting when its requester becomes unavailable, and then must not wait for a descriptor
  // that only the purge of that requester would free.
  task automatic late_synth_phase();
    $display("phase: built completion toward a port that becomes unavailable");
    all_clients(1'b0);
    synth_accepted  = 0;
    synth_discarded = 0;
    for (int index = 0; index < SYNTH_DESCS; index++) begin
      side_ops.push_back('{ENQ_SYNTH, built_completion(3, index)});
    end
    run(100);
    if (synth_accepted != SYNTH_DESCS || synth_ready) begin
      fail("the descriptors kept for built completions were not all taken");
    end
    synth_force = 1'b1;
    side_ops.push_back('{ENQ_SYNTH, built_completion(1, SYNTH_DESCS)});
    run(50);
    if (side_ops.size() != 1) begin
      fail("a built completion was accepted with no descriptor kept for it");
    end
    unavail = NUM_PORTS'(1) << 1;
    run(10);
    if (side_ops.size() != 0 || synth_discarded != 1) begin
      fail("a built completion toward an unavailable port waited for a descriptor");
    end
    if (voq_nonempty[1] != '0 || int'(dut.synth_held) != SYNTH_DESCS) begin
      fail("a built completion toward an unavailable port was queued");
    end
    synth_force = 1'b0;
    unavail = '0;
    all_clients(1'b1);
    drain(20000);
  endtask

  // descriptors and cells that the purge of a port will walk, from the model queues
  function automatic void walk_load(input int target, input bit with_fence, output int descs,
                                    output int cells);
    descs = 0;
    cells = 0;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        bit walked;
        walked = (target != PORT) ? dest == target : with_fence && ((dest != PORT && cls != CLS_CPL)
            || (dest == PORT && cls == LOCAL_QUEUE_CLASS));
        if (walked) begin
          descs += voq[dest][cls].size();
          foreach (voq[dest][cls][index]) begin
            cells += (dest != PORT) ? voq[dest][cls][index].num_cells : 0;
          end
        end
      end
    end
  endfunction

  function automatic int walk_budget(input int descs, input int cells);
    return WALK_CYCLES_PER_ITEM * ((descs > cells) ? descs : cells) + WALK_FIXED_CYCLES;
  endfunction

  task automatic check_walk(input string name, input int descs, input int cells);
    $display("  %s: %0d descriptors, %0d cells, walked in %0d cycles, budget %0d", name, descs,
             cells, purge_cycles, walk_budget(descs, cells));
    if (purge_cycles > walk_budget(descs, cells)) begin
      fail($sformatf(
           "%s took %0d cycles, over its budget of %0d",
           name,
           purge_cycles,
           walk_budget(
               descs, cells
           )
           ));
    end
  endtask

  // fill the queues toward the enabled peers with tlps of the enabled classes, as many as the
  // credits allow
  task automatic fill_tlps(input int min_len, input int max_len);
    all_clients(1'b0);
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    np_data_percent = 0;
    set_traffic(1'b1, 100, min_len, max_len);
    run_until_quiet(40000);
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
  endtask

  // block purge of peer 1 while the host sends 512-byte writes toward it, which the ingress
  // drops, so every cycle of the cell release is contended
  task automatic peer_walk(input string name, input int min_len, input int max_len,
                           input int descs_min, output int walk_cycles);
    int descs;
    int cells;
    int drops_before;
    dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
    fill_tlps(min_len, max_len);
    walk_load(1, 1'b0, descs, cells);
    if (descs < descs_min) begin
      fail($sformatf("only %0d tlps queued toward the blocked peer", descs));
    end
    drops_before = drops_done;
    drop_percent = 100;
    class_enable = '{1'b1, 1'b0, 1'b0};
    set_traffic(1'b1, 100, 128, 128);
    purge_port(1, 1'b0);
    drop_percent = 0;
    walk_cycles  = purge_cycles;
    check_walk(name, descs, cells);
    $display("  %0d writes dropped by the ingress during the walk", drops_done - drops_before);
    if (drops_done == drops_before) begin
      fail("no drop competed with the walk for the cell release");
    end
    all_clients(1'b1);
    drain(40000);
  endtask

  // Purge walks at their worst load. A peer is blocked while this buffer holds one-cell writes
  // toward it in every descriptor that the credits give, and the host goes on sending
  // 512-byte writes toward it, which the ingress drops. Then the own port is blocked with its
  // buffer full in the same way and reset one cycle after its block purge, so its fence purge
  // follows at once. In the bridge the fence purge of a port waits for the block walks of the
  // other buffers, so the two walks and the steps around them must fit in the containment limit.
  task automatic walk_load_phase();
    int peer_cycles;
    int long_cycles;
    int own_descs;
    int own_cells;
    int block_cycles;
    int total;
    $display("phase: purge walks at their worst load");
    cfg.port[PORT].desc_reserve[CLS_NP]  = DESC_CNT_W'(1);
    cfg.port[PORT].desc_reserve[CLS_CPL] = DESC_CNT_W'(1);
    run(20);

    class_enable = '{default: 1'b1};
    peer_walk("block walk of a peer, one-cell tlps", 1, 16, WALK_LOAD_DESCS_MIN, peer_cycles);
    class_enable = '{1'b1, 1'b0, 1'b0};
    peer_walk("block walk of a peer, 512-byte writes", 128, 128, 1, long_cycles);
    peer_cycles  = (long_cycles > peer_cycles) ? long_cycles : peer_cycles;

    dest_enable  = '{1'b0, 1'b1, 1'b1, 1'b1};
    class_enable = '{1'b1, 1'b0, 1'b0};
    fill_tlps(1, 16);
    walk_load(PORT, 1'b1, own_descs, own_cells);
    if (own_descs < WALK_LOAD_DESCS_MIN) begin
      fail($sformatf("only %0d writes queued toward the peers", own_descs));
    end
    purge_port(PORT, 1'b0);
    block_cycles = purge_cycles;
    fenced = 1'b1;
    purge_port(PORT, 1'b1);
    check_walk("fence walk of the own port after its block purge", own_descs, own_cells);
    // the block purge of the own buffer runs beside the block walks of the other buffers
    total = ((block_cycles > peer_cycles) ? block_cycles : peer_cycles) + CONTAIN_SETTLE_CYCLES
        + CONTAIN_SEQUENCE_CYCLES + purge_cycles;
    $display("  block walk, settle time, sequencing and fence walk: %0d cycles", total);
    if (total > PURGE_CYCLES_MAX) begin
      fail($sformatf(
           "the walks of a blocked port reset after its block purge take %0d cycles", total));
    end
    fenced = 1'b0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr_balance[cls]  = 0;
      data_balance[cls] = 0;
      delayed_hdr[cls]  = 0;
      delayed_data[cls] = 0;
    end
    delayed_credits.delete();
    cfg.port[PORT].desc_reserve = '0;
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    all_clients(1'b1);
    drain(40000);
    drop_percent = 5;
    local_percent = 5;
    inject_percent = 3;
    np_data_percent = 20;
  endtask

  // Held completions are freed, and one linked behind them, from the cycle of a purge pulse, while
  // the walk frees 256-byte posted writes. The tracker sends such frees during its own walks, and
  // its operations behind them must not wait for the walk of the buffer.
  task automatic free_beside_walk(input int target, input bit with_fence);
    int frees;
    int free_cells;
    int walk_descs;
    int walk_cells;
    int pulse_cycle;
    int wait_cycles;
    int budget;
    tlp_t linked;
    cfg.port[PORT].split_pool = CELL_CNT_W'(SPLIT_POOL_CELLS);
    cfg.port[PORT].cell_reserve = {CELL_CNT_W'(0), CELL_CNT_W'(1), CELL_CNT_W'(1)};
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    check_split_room(SPLIT_POOL_CELLS);
    split_take(SPLIT_TAKE_CELLS);
    all_clients(1'b0);
    class_enable = '{1'b0, 1'b0, 1'b1};
    dest_enable = '{1'b0, 1'b0, 1'b1, 1'b1};
    hold_budget = SPLIT_HELD_CELLS;
    hold_only = 1'b1;
    set_traffic(1'b1, 80, 1, 16);
    run_until_quiet(40000);
    hold_only = 1'b0;
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    run(QUIET_CYCLES);
    if (held.size() < 2) begin
      fail($sformatf("only %0d completions held", held.size()));
    end

    class_enable = '{1'b1, 1'b0, 1'b0};
    if (target == PORT) begin
      dest_enable = '{1'b0, 1'b1, 1'b1, 1'b1};
    end else begin
      dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
    end
    fill_tlps(FREE_WALK_WRITE_DWS, FREE_WALK_WRITE_DWS);
    walk_load(target, with_fence, walk_descs, walk_cells);

    // every held completion is freed but the last, which is linked behind them
    frees = 0;
    free_cells = 0;
    budget = FREE_FIXED_CYCLES;
    linked = held.pop_back();
    foreach (held[index]) begin
      side_ops.push_back('{ENQ_FREE, held[index]});
      frees++;
      free_cells += held[index].num_cells;
      budget += (with_fence ? 1 : 2) * ((held[index].num_cells > 2) ? held[index].num_cells : 2)
          + FREE_STEP_CYCLES;
    end
    side_ops.push_back('{ENQ_LINK, linked});
    held.delete();
    fenced = with_fence;
    pulse_cycle = cycle;
    side_taken_cycle = 0;
    purge_port(target, with_fence);
    wait_cycles = side_taken_cycle - pulse_cycle;
    $display("  %0s: %0d frees of %0d cells and a link taken %0d cycles after the pulse, budget %0d",
             with_fence ? "fence walk of the own port" : "block walk of a peer", frees, free_cells,
             wait_cycles, budget);
    $display("  the walk freed %0d descriptors of %0d cells in %0d cycles", walk_descs, walk_cells,
             purge_cycles);
    if (walk_cells < 4 * (frees + 1)) begin
      fail("the walk held too few cells to compete with the frees");
    end
    if (side_ops.size() != 0 || wait_cycles > budget) begin
      fail($sformatf(
           "the frees of held completions waited %0d cycles for the walk, budget %0d",
           wait_cycles,
           budget
           ));
    end
    check_walk(with_fence ? "fence walk beside the frees" : "block walk beside the frees",
               walk_descs + frees, walk_cells + free_cells);

    // the credits outstanding at the fence are void once it falls
    if (with_fence) begin
      fenced = 1'b0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_balance[cls]  = 0;
        data_balance[cls] = 0;
        delayed_hdr[cls]  = 0;
        delayed_data[cls] = 0;
      end
      delayed_credits.delete();
    end
    split_return(SPLIT_TAKE_CELLS - SPLIT_HELD_CELLS + hold_budget);
    hold_budget = 0;
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    all_clients(1'b1);
    drain(40000);
    check_split_room(SPLIT_POOL_CELLS);
    cfg.port[PORT].split_pool = '0;
    cfg.port[PORT].cell_reserve = '0;
    drop_percent = 5;
    local_percent = 5;
    inject_percent = 3;
  endtask

  task automatic free_walk_phase();
    $display("phase: frees of held completions beside a purge walk");
    free_beside_walk(PORT, 1'b1);
    free_beside_walk(1, 1'b0);
  endtask

  // cells read with keep return their data and stay allocated until the
  // read without keep, so the free count comes back to every cell
  task automatic keep_phase();
    int total_free;
    $display("phase: cell reads with keep");
    keep_reads_sent = 0;
    plain_reads_sent = 0;
    keep_percent = 100;
    inject_percent = 0;
    all_clients(1'b1);
    set_traffic(1'b1, 60, 1, 128);
    run(KEEP_CYCLES);
    set_traffic(1'b0, 0, 1, 128);
    drain(20000);
    keep_percent = 0;
    run(4);
    total_free = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      total_free += int'(dut.bank_free_count[bank]);
    end
    $display("  %0d reads with keep, %0d without, %0d cells free", keep_reads_sent,
             plain_reads_sent, total_free);
    if (plain_reads_sent == 0 || keep_reads_sent != KEEP_READS_MAX * plain_reads_sent) begin
      fail("not every cell was read twice with keep before its last read");
    end
    if (total_free != NUM_CELLS) begin
      fail($sformatf("%0d cells free after reads with keep, expected %0d", total_free, NUM_CELLS));
    end
    inject_percent = 3;
  endtask

  // descriptors dropped by the client without a read free their cells through
  // the buffer, so the free count comes back to every cell
  // injection through the register file port: the bit positions of the stored word, the done pulse and the
  // outcome of the read
  task automatic inject_phase();
    int saved_percent;
    $display("phase: cell error injection");
    saved_percent = inject_percent;
    inject_percent = 0;
    for (int n = 0; n < 16; n++) begin
      int bit_a;
      int bit_b;
      bit two;
      int expected_flips;
      int word_a;
      int word_b;
      int start;
      logic [BANK_WORD_W-1:0] expected;
      logic [BANK_WORD_W-1:0] seen;
      word_a = $urandom_range(ECC_WORDS - 1);
      word_b = (word_a + $urandom_range(ECC_WORDS - 1, 1)) % ECC_WORDS;
      two = 1'b1;
      bit_b = 0;
      case (n % 8)
        0: begin
          bit_a = ECC_WORD_W * word_a + $urandom_range(63);
          two = 1'b0;
          bit_b = $urandom_range(1023);
          expected_flips = 1;
        end
        1: begin
          bit_a = ECC_WORD_W * word_a + 64 + $urandom_range(6);
          two = 1'b0;
          expected_flips = 1;
        end
        2: begin
          bit_a = ECC_WORD_W * word_a + 71;
          two = 1'b0;
          expected_flips = 1;
        end
        3: begin
          int offset;
          offset = $urandom_range(71);
          bit_a = ECC_WORD_W * word_a + offset;
          bit_b = ECC_WORD_W * word_a + (offset + $urandom_range(71, 1)) % ECC_WORD_W;
          expected_flips = 2;
        end
        4: begin
          bit_a = ECC_WORD_W * word_a + $urandom_range(71);
          bit_b = ECC_WORD_W * word_b + $urandom_range(71);
          expected_flips = 1;
        end
        5: begin
          bit_a = BANK_WORD_W + $urandom_range(1023 - BANK_WORD_W);
          bit_b = BANK_WORD_W + $urandom_range(1023 - BANK_WORD_W);
          expected_flips = 0;
        end
        6: begin
          bit_a = ECC_WORD_W * word_a + $urandom_range(71);
          bit_b = bit_a;
          expected_flips = 0;
        end
        default: begin
          bit_a = ECC_WORD_W * word_a + $urandom_range(63);
          bit_b = ECC_WORD_W * word_a + 71;
          expected_flips = 2;
        end
      endcase

      // arm with the ingress quiet and no client reading
      all_clients(1'b0);
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      inject_done_seen = 0;
      ecc_inject <= '{valid: 1'b1, two: two, bit_b: ECC_BIT_W'(bit_b), bit_a: ECC_BIT_W'(bit_a)};
      run(1);
      ecc_inject <= '0;
      run(4);
      if (inject_done_seen != 0) begin
        fail("injection done without a cell write");
      end

      // one short burst; the first cell written carries the injection
      inject_watch = 1'b1;
      set_traffic(1'b1, 100, 1, 32);
      start = cycle;
      while (inject_watch && cycle - start < 2000) begin
        step();
      end
      set_traffic(1'b0, 0, 1, 128);
      settle_ingress(2000);
      if (inject_watch) begin
        fail("no cell written after the injection was armed");
        inject_watch = 1'b0;
        continue;
      end
      if (inject_done_seen != 1 || inject_done_cycle != inject_write_cycle + 1) begin
        fail($sformatf("%0d done pulses, cell written at %0d, done at %0d", inject_done_seen,
                       inject_write_cycle, inject_done_cycle));
      end

      // the stored word is the reference code of the data with the named bits inverted
      for (int word = 0; word < ECC_WORDS; word++) begin
        expected[ECC_WORD_W*word+:ECC_WORD_W] = reference_codeword(inject_data[64*word+:64]);
      end
      if (bit_a < BANK_WORD_W) begin
        expected[bit_a] = !expected[bit_a];
      end
      if (two && bit_b < BANK_WORD_W) begin
        expected[bit_b] = !expected[bit_b];
      end
      snapshot_row = int'(inject_ptr[ROW_W-1:0]);
      ->snapshot_event;
      run(1);
      for (int column = 0; column < 9; column++) begin
        seen[64*column+:64] = snapshot[int'(inject_ptr[CELL_W-1-:BANK_W])][column];
      end
      if (seen !== expected) begin
        fail($sformatf("case %0d: stored word differs from the reference in bits %h", n % 8,
                       seen ^ expected));
      end

      // the read is checked against the data written and the expected flag
      if (expected_flips == 0) begin
        cell_flips.delete(int'(inject_ptr));
      end else begin
        cell_flips[int'(inject_ptr)] = expected_flips;
      end
      all_clients(1'b1);
      drain(20000);
    end
    inject_percent = saved_percent;
    run(4);
    if (seen_cell_corrected != expected_cell_corrected) begin
      fail($sformatf("%0d corrected cell reports, expected %0d", seen_cell_corrected,
                     expected_cell_corrected));
    end
    $display("  %0d corrected cell reads reported", seen_cell_corrected);
  endtask

  task automatic drop_unread_phase();
    int total_free;
    $display("phase: frees of unread descriptors");
    dropped_unread = 0;
    drop_unread_percent = 50;
    inject_percent = 0;
    all_clients(1'b1);
    set_traffic(1'b1, 60, 1, 128);
    run(KEEP_CYCLES);
    set_traffic(1'b0, 0, 1, 128);
    drain(20000);
    drop_unread_percent = 0;
    run(DROP_SETTLE_CYCLES);
    total_free = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      total_free += int'(dut.bank_free_count[bank]);
    end
    $display("  %0d descriptors freed unread, %0d cells free, %0d descriptors free",
             dropped_unread, total_free, dut.desc_free_count);
    if (dropped_unread == 0) begin
      fail("no descriptor was freed unread");
    end
    if (total_free != NUM_CELLS) begin
      fail($sformatf("%0d cells free after unread frees, expected %0d", total_free, NUM_CELLS));
    end
    if (int'(dut.desc_free_count) != NUM_DESCS) begin
      fail($sformatf("%0d descriptors free after unread frees", dut.desc_free_count));
    end
    inject_percent = 3;
  endtask

  task automatic partial_phase();
    int total_free;
    $display("phase: partial frees");
    partial_frees_sent = 0;
    partial_final_frees = 0;
    partial_quick_frees = 0;
    partial_plain_frees = 0;
    bare_waits = 0;
    partial_percent = 60;
    quick_percent = 30;
    inject_percent = 0;
    all_clients(1'b1);
    set_traffic(1'b1, 60, 17, 128);
    run(KEEP_CYCLES);
    set_traffic(1'b0, 0, 1, 128);
    drain(20000);
    partial_percent = 0;
    quick_percent = 0;
    run(DROP_SETTLE_CYCLES);
    total_free = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      total_free += int'(dut.bank_free_count[bank]);
    end
    $display("  %0d partial frees, %0d last frees, %0d of them right behind the partial free, %0d without cells",
             partial_frees_sent, partial_final_frees, partial_quick_frees, partial_plain_frees);
    $display("  %0d cells free, %0d descriptors free", total_free, dut.desc_free_count);
    if (partial_frees_sent == 0 || partial_final_frees != partial_frees_sent) begin
      fail("partial frees and frees of the kept cells do not pair up");
    end
    $display("  %0d frees without cells held behind their partial free", bare_waits);
    if (bare_waits == 0) begin
      fail("no free without cells met an open partial free");
    end
    if (partial_quick_frees == 0 || partial_plain_frees == 0
        || partial_quick_frees + partial_plain_frees == partial_final_frees) begin
      fail("partial frees were not followed in every way");
    end
    if (partial_state.size() != 0) begin
      fail($sformatf("%0d partly freed descriptors left", partial_state.size()));
    end
    if (total_free != NUM_CELLS) begin
      fail($sformatf("%0d cells free after partial frees, expected %0d", total_free, NUM_CELLS));
    end
    if (int'(dut.desc_free_count) != NUM_DESCS) begin
      fail($sformatf("%0d descriptors free after partial frees", dut.desc_free_count));
    end
    inject_percent = 3;
  endtask

  int p_credits_before;
  int np_before;

  initial begin
    string random_state;
    errors = 0;
    cycle = 0;
    next_id = 0;
    tlps_done = 0;
    expected_corrected = 0;
    expected_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    same_bank_pairs = 0;
    cells_written = 0;
    empty_tlps = 0;
    credit_delay = 0;
    beat_rate = 1'b0;
    cap_watch = 0;
    cfg = '0;
    inject_valid = '{default: 1'b0};
    desc_inject_valid = 1'b0;
    enq_valid = 1'b0;
    enq_op = ENQ_QUEUE;
    enq_link_idx = '0;
    split_take_valid = 1'b0;
    split_take_cells = '0;
    split_return_valid = 1'b0;
    split_return_cells = '0;
    fenced = 1'b0;
    purge = '0;
    purge_fence = '0;
    drop_valid = 1'b0;
    drop_cells_only = 1'b0;
    pop_valid = '0;
    cell_rd_valid = '0;
    cell_rd_keep = '0;
    keep_percent = 0;
    desc_free_valid = '0;
    desc_free_answer = '0;
    desc_free_cells = '0;
    desc_free_lead = '0;
    partial_percent = 0;
    quick_percent = 0;
    drop_unread_percent = 0;
    dropped_unread = 0;
    answer_percent = 0;
    hold_budget = 0;
    hold_only = 1'b0;
    synth_accepted = 0;
    answers_sent = 0;
    answers_returned = 0;
    empty_answers = 0;
    wr_valid = '0;
    arrival_valid = '0;
    pending_read_desc = '{default: -1};
    np_data_percent = 20;
    drops_done = 0;
    descs_per_client = 6;
    pending_read_pick = '{default: -1};
    class_enable = '{default: 1'b1};
    dest_enable = '{default: 1'b1};
    one_dw_pairs = 1'b0;
    np_data_percent = 20;
    drop_percent = 5;
    descs_per_client = 6;
    local_percent = 5;
    inject_percent = 3;
    all_clients(1'b1);
    set_traffic(1'b0, 0, 1, 128);
    rst_n = 1'b0;
    reset_model();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    check_initial_credits();

    // random traffic with every client reading
    $display("phase: random traffic");
    answer_percent = 20;
    set_traffic(1'b1, 60, 1, 128);
    run(20000);
    set_traffic(1'b0, 0, 1, 128);
    drain(20000);
    answer_percent = 0;
    $display("  %0d answered reads relinked, %0d returned, %0d empty pop answers", answers_sent,
             answers_returned, empty_answers);
    if (answers_sent == 0 || answers_returned != answers_sent || answered.size() != 0) begin
      fail("answered reads did not all reach the local queue");
    end
    if (empty_answers == 0) begin
      fail("no pop was answered empty");
    end

    // reset under traffic, then traffic from the first cycle after it
    $display("phase: reset under traffic");
    set_traffic(1'b1, 60, 1, 128);
    run(3000);
    apply_reset();
    check_initial_credits();
    run(3000);
    set_traffic(1'b0, 0, 1, 128);
    drain(20000);

    // full pool: every reader stopped, posted writes only; the reserves keep
    // credits for the other classes
    $display("phase: full pool and reserves");
    inject_percent = 0;
    all_clients(1'b0);
    class_enable = '{1'b1, 1'b0, 1'b0};
    set_traffic(1'b1, 80, 32, 128);
    run_until_quiet(40000);
    // the pool is used up to what the credits held can still bring, with the
    // other classes charged at least their reserve
    begin
      int accounted;
      accounted = cells_held + credit_cells(CLS_P);
      // a local descriptor stays charged for the payload cell it returned
      for (int index = 0; index < voq[PORT][LOCAL_QUEUE_CLASS].size(); index++) begin
        if (voq[PORT][LOCAL_QUEUE_CLASS][index].end_kind == END_BAR0) begin
          accounted += voq[PORT][LOCAL_QUEUE_CLASS][index].num_cells;
        end
      end
      for (int index = 0; index < cells_only_drops.size(); index++) begin
        accounted -= cells_only_drops[index].num_cells;
      end
      for (int cls = CLS_NP; cls <= CLS_CPL; cls++) begin
        accounted += (credit_cells(cls) > DEFAULT_CELL_RESERVE) ? credit_cells(cls) :
            DEFAULT_CELL_RESERVE;
      end
      $display("  cells held %0d, accounted %0d", cells_held, accounted);
      if (accounted < NUM_CELLS - FULL_POOL_SLACK) begin
        fail($sformatf("posted writes filled only %0d cells, %0d accounted", cells_held, accounted
             ));
      end
    end
    if (hdr_balance[CLS_NP] == 0 || hdr_balance[CLS_CPL] == 0 || data_balance[CLS_CPL] < 4) begin
      fail("reserve gave no credits to non-posted or completion");
    end
    set_traffic(1'b0, 0, 1, 128);
    all_clients(1'b1);
    class_enable = '{default: 1'b1};
    drain(40000);

    // destination cap: a stalled peer stops posted credits, other classes go on
    $display("phase: destination cap");
    cfg.port[PORT].dest_cap[1] = CELL_CNT_W'(64);
    all_clients(1'b1);
    client_enable[1] = 1'b0;
    dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
    class_enable = '{1'b1, 1'b0, 1'b0};
    set_traffic(1'b1, 80, 16, 64);
    cap_watch = 64;
    cap_reach = 0;
    cap_below_cycle = cycle;
    run_until_quiet(40000);
    cap_watch = 0;
    $display("  capped destination holds %0d cells, bound %0d", cells_held, cap_reach);
    if (cells_held > cap_reach) begin
      fail($sformatf("capped destination holds %0d cells, over %0d", cells_held, cap_reach));
    end
    if (cells_held < 64) begin
      fail($sformatf("capped destination filled only %0d cells", cells_held));
    end
    np_before = hdr_balance[CLS_NP];
    class_enable = '{1'b0, 1'b1, 1'b0};
    dest_enable = '{1'b0, 1'b0, 1'b1, 1'b1};
    set_traffic(1'b1, 50, 1, 16);
    run(2000);
    if (tlps_done == 0 || last_credit_cycle[CLS_NP] < cycle - 100) begin
      fail("non-posted credits stopped by the posted cap");
    end
    set_traffic(1'b0, 0, 1, 128);
    all_clients(1'b1);
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    cfg.port[PORT].dest_cap[1] = '0;
    drain(40000);

    $display("phase: receive rate");
    measure_rate(CLS_P, 64);
    measure_rate(CLS_P, 128);
    measure_rate(CLS_CPL, 128);

    // one bank with free cells and a full pool. The pool is filled in steps so
    // that the descriptors of one peer hold cells of bank 3 alone: a first peer
    // fills the banks and gives up its bank 3 cells, a second peer then gets all
    // its cells from bank 3, the first peer is drained and a third peer fills
    // the pool. Reading the second peer frees bank 3 and its credits, and the
    // host answers with one-dw writes two per beat on every credit it holds.
    $display("phase: single free bank");
    cfg.port[PORT].cell_reserve = {CELL_CNT_W'(1), CELL_CNT_W'(1), CELL_CNT_W'(1)};
    cfg.port[PORT].desc_reserve = {DESC_CNT_W'(1), DESC_CNT_W'(1), DESC_CNT_W'(1)};
    cfg.port[PORT].dest_cap = {
      CELL_CNT_W'(500), CELL_CNT_W'(500), CELL_CNT_W'(500), CELL_CNT_W'(500)
    };
    run(20);
    all_clients(1'b0);
    descs_per_client = NUM_DESCS;
    drop_percent = 0;
    local_percent = 0;
    inject_percent = 0;
    np_data_percent = 100;
    class_enable = '{default: 1'b1};
    dest_enable = '{1'b0, 1'b1, 1'b0, 1'b0};
    set_traffic(1'b1, 90, 128, 128);
    fill_cells(SINGLE_BANK_FIRST_CELLS);
    set_traffic(1'b0, 0, 128, 128);
    settle_ingress(2000);
    client_enable[1]  = 1'b1;
    read_bank_only[1] = SINGLE_BANK;
    run(1500);
    client_enable[1] = 1'b0;
    dest_enable = '{1'b0, 1'b0, 1'b1, 1'b0};
    beat_rate = 1'b1;
    set_traffic(1'b1, 90, 128, 128);
    fill_cells(cells_held + cells_owed + SINGLE_BANK_SECOND_CELLS);
    set_traffic(1'b0, 0, 1, 1);
    settle_ingress(2000);
    beat_rate = 1'b0;
    client_enable[1] = 1'b1;
    read_bank_only[1] = -1;
    run(2000);
    client_enable[1] = 1'b0;
    dest_enable = '{1'b0, 1'b0, 1'b0, 1'b1};
    set_traffic(1'b1, 90, 128, 128);
    run_until_quiet(40000);
    set_traffic(1'b1, 90, 16, 16);
    run_until_quiet(40000);
    set_traffic(1'b1, 90, 1, 1);
    run_until_quiet(40000);
    set_traffic(1'b0, 0, 1, 1);
    $display("  filled %0d cells", cells_held);
    client_enable[2] = 1'b1;
    run(1500);
    client_enable[2] = 1'b0;
    descs_per_client = 6;
    begin
      int others;
      others = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank != SINGLE_BANK) begin
          others += int'(dut.bank_free_count[bank]);
        end
      end
      $display("  free cells per bank %0d %0d %0d %0d", dut.bank_free_count[0],
               dut.bank_free_count[1], dut.bank_free_count[2], dut.bank_free_count[3]);
      if (int'(dut.bank_free_count[SINGLE_BANK]) < SINGLE_BANK_FREE_MIN
          || others > SINGLE_BANK_OTHERS_MAX) begin
        fail("the single free bank was not set up");
      end
    end
    same_bank_pairs = 0;
    write_queue_peak = 0;
    class_enable = '{default: 1'b1};
    np_data_percent = 100;
    set_traffic(1'b1, 90, 1, 1);
    one_dw_pairs = 1'b1;
    run_until_quiet(40000);
    $display("  same-bank write pairs %0d, write queue peak %0d, cells held %0d", same_bank_pairs,
             write_queue_peak, cells_held);
    if (write_queue_peak > WRITE_QUEUE_DEPTH) begin
      fail($sformatf("write queue reached %0d entries", write_queue_peak));
    end
    if (same_bank_pairs == 0) begin
      fail("the single-bank case was not reached");
    end
    one_dw_pairs = 1'b0;
    set_traffic(1'b0, 0, 1, 128);
    all_clients(1'b1);
    dest_enable = '{default: 1'b1};
    class_enable = '{default: 1'b1};
    drop_percent = 5;
    local_percent = 5;
    np_data_percent = 20;
    drain(60000);
    cfg.port[PORT].cell_reserve = '0;
    cfg.port[PORT].desc_reserve = '0;
    cfg.port[PORT].dest_cap = '0;

    split_read_phase();
    purge_phase();
    walk_load_phase();
    keep_phase();
    drop_unread_phase();
    partial_phase();
    inject_phase();
    random_state = process::self().get_randstate();
    block_phase();
    process::self().set_randstate(random_state);
    free_walk_phase();
    process::self().set_randstate(random_state);

    // descriptor errors: one bit is corrected, two bits stop the credits
    $display("phase: descriptor ecc");
    all_clients(1'b0);
    set_traffic(1'b1, 40, 1, 16);
    run(400);
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    desc_inject_valid <= 1'b1;
    desc_inject_bit   <= $urandom_range(200);
    run(3);
    client_enable[1] = 1'b1;
    client_enable[2] = 1'b1;
    client_enable[3] = 1'b1;
    client_enable[PORT] = 1'b1;
    drain(20000);
    all_clients(1'b0);
    set_traffic(1'b1, 40, 1, 16);
    run(200);
    set_traffic(1'b0, 0, 1, 128);
    settle_ingress(2000);
    desc_inject_valid <= 1'b1;
    desc_inject_bit   <= 10;
    run(1);
    desc_inject_valid <= 1'b1;
    desc_inject_bit   <= 11;
    run(3);
    all_clients(1'b1);
    read_limit = '{default: 0};
    run(200);
    if (expected_uncorrectable == 0) begin
      fail("no descriptor with a double-bit error was popped");
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (cycle - last_credit_cycle[cls] < 150) begin
        fail("credits granted after a fatal descriptor error");
      end
    end

    if (dut.ecc_corrected_count_q != ERR_COUNT_W'(expected_corrected)
        || dut.ecc_uncorrectable_count_q != ERR_COUNT_W'(expected_uncorrectable)) begin
      fail($sformatf(
           "ecc counts %0d/%0d, expected %0d/%0d",
           dut.ecc_corrected_count_q,
           dut.ecc_uncorrectable_count_q,
           expected_corrected,
           expected_uncorrectable
           ));
    end
    if (seen_corrected == 0 || seen_uncorrectable == 0) begin
      fail("no ecc error events reported");
    end
    if (enq_uncovered != 0 || enq_offered_cycles == 0 || enq_busy_cycles < enq_offered_cycles) begin
      fail($sformatf("enqueue path busy in %0d cycles, offered in %0d, %0d offers not shown",
                     enq_busy_cycles, enq_offered_cycles, enq_uncovered));
    end
    $display("tlps %0d, corrected %0d, uncorrectable %0d", tlps_done, seen_corrected,
             seen_uncorrectable);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("ERROR watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
