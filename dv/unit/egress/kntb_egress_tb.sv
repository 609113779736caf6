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
  localparam int unsigned FENCE_STOP_CYCLES = 3;
  localparam int unsigned FENCE_LEAD_CYCLES = 5;
  localparam int unsigned LINK_HOT_RESET_CYCLES = 21;
  localparam real BURST_RATE_MIN = 0.95;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned PREFETCH_FILL_EXTRA = 24;
  localparam int unsigned JOIN_ROUNDS = 40;
  localparam int unsigned JOIN_READS_MAX = 8;
  // tails flushed while their partial frees wait for the cell reads
  localparam int unsigned PARTIAL_FLUSH_READS = 3;
  localparam int unsigned PARTIAL_FLUSH_HOLD_CYCLES = 300;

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
  logic [NUM_PORTS-1:0] egr_cbuf_rd_keep;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_credit;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_valid;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag;
  kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable;
  logic [NUM_PORTS-1:0] egr_cbuf_free_valid;
  kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx;
  logic [NUM_PORTS-1:0] egr_cbuf_free_answer;
  logic [NUM_PORTS-1:0] egr_cbuf_free_cells;
  logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead;
  kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq;
  logic [NUM_PORTS-1:0] ing_egr_contain_epoch;
  logic local_egr_valid;
  kntb_internal_tlp_t local_egr_tlp;
  logic local_egr_read;
  logic local_egr_stand_in;
  logic msix_egr_valid;
  kntb_internal_tlp_t msix_egr_tlp;
  logic egr_msix_pop;
  logic egr_local_pop;
  logic [NUM_PORTS-1:0] trk_egr_avail;
  logic [NUM_PORTS-1:0] trk_egr_avail_second;
  logic [NUM_PORTS-1:0] trk_egr_avail_third;
  kntb_trk_tag_t trk_egr_free_tag;
  kntb_trk_tag_t trk_egr_second_tag;
  kntb_trk_tag_t trk_egr_third_tag;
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
  logic [NUM_SLOTS-1:0] egr_regs_read_drop;
  logic [NUM_SLOTS-1:0] egr_regs_msix_drop;
  logic [CELL_CNT_W-1:0] cbuf_egr_split_room;
  logic egr_cbuf_split_take_valid;
  logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells;
  logic egr_ctn_stall;
  logic [NUM_PORTS-1:0] cbuf_egr_purged_posted;
  logic ctn_egr_fenced;
  logic ctl_ntb_link_up;
  logic ctl_ntb_hot_reset;
  logic [NUM_PORTS-1:0] ctn_egr_unavail;
  logic [NUM_PORTS-1:0] ctn_egr_purge;
  logic [NUM_PORTS-1:0] ctn_egr_purge_fence;
  logic [NUM_PORTS-1:0] egr_ctn_purge_done;
  logic [NUM_PORTS-1:0] egr_ctn_marks_held;
  logic [NUM_PORTS-1:0] ctn_egr_stale_drop;
  logic [NUM_PORTS-1:0] egr_regs_stale_drop;
  logic trk_egr_cancel_valid;
  kntb_port_t trk_egr_cancel_source;
  logic [TRK_W-1:0] trk_egr_cancel_index;
  logic egr_stats_valid;
  kntb_port_t egr_stats_source;
  logic [STATS_BYTES_W-1:0] egr_stats_bytes;
  logic [NUM_PORTS-1:0] egr_stats_stall;

  // values the phases set, driven onto the ports by the monitor after the next edge
  logic rst_n_next;
  kntb_port_cfg_t ctl_egr_port_cfg_next;
  kntb_cfg_t regs_egr_cfg_next;
  kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq_next;
  logic [NUM_PORTS-1:0] ing_egr_contain_epoch_next;
  logic [NUM_PORTS-1:0] cbuf_egr_purged_posted_next;
  logic ctn_egr_fenced_next;
  logic ctl_ntb_link_up_next;
  logic ctl_ntb_hot_reset_next;
  logic [NUM_PORTS-1:0] ctn_egr_unavail_next;
  logic [NUM_PORTS-1:0] ctn_egr_purge_next;
  logic [NUM_PORTS-1:0] ctn_egr_purge_fence_next;
  logic [NUM_PORTS-1:0] ctn_egr_stale_drop_next;
  logic trk_egr_cancel_valid_next;
  kntb_port_t trk_egr_cancel_source_next;
  logic [TRK_W-1:0] trk_egr_cancel_index_next;

  // outputs the phases wait on, as sampled at the last edge
  logic egr_ctn_stall_seen;
  logic [NUM_PORTS-1:0] egr_ctn_marks_held_seen;

  // the phases resume once the monitor has sampled and driven an edge
  event cycle_done;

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
    .egr_cbuf_free_lead         (egr_cbuf_free_lead),
    .ing_egr_posted_enq_seq     (ing_egr_posted_enq_seq),
    .ing_egr_contain_epoch      (ing_egr_contain_epoch),
    .cbuf_egr_purged_posted     (cbuf_egr_purged_posted),
    .local_egr_valid            (local_egr_valid),
    .local_egr_tlp              (local_egr_tlp),
    .local_egr_read             (local_egr_read),
    .local_egr_stand_in         (local_egr_stand_in),
    .msix_egr_valid             (msix_egr_valid),
    .msix_egr_tlp               (msix_egr_tlp),
    .egr_msix_pop               (egr_msix_pop),
    .egr_local_pop              (egr_local_pop),
    .trk_egr_avail              (trk_egr_avail),
    .trk_egr_avail_second       (trk_egr_avail_second),
    .trk_egr_avail_third        (trk_egr_avail_third),
    .trk_egr_free_tag           (trk_egr_free_tag),
    .trk_egr_second_tag         (trk_egr_second_tag),
    .trk_egr_third_tag          (trk_egr_third_tag),
    .trk_egr_head_next          ('0),
    .egr_trk_alloc_valid        (egr_trk_alloc_valid),
    .egr_trk_alloc_entry        (egr_trk_alloc_entry),
    .trk_egr_cancel_valid       (trk_egr_cancel_valid),
    .trk_egr_cancel_source      (trk_egr_cancel_source),
    .trk_egr_cancel_index       (trk_egr_cancel_index),
    .cbuf_egr_split_room        (cbuf_egr_split_room),
    .egr_cbuf_split_take_valid  (egr_cbuf_split_take_valid),
    .egr_cbuf_split_take_cells  (egr_cbuf_split_take_cells),
    .ntb_ctl_tx_valid           (ntb_ctl_tx_valid),
    .ntb_ctl_tx_data            (ntb_ctl_tx_data),
    .ntb_ctl_tx_sop             (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr             (ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready           (ctl_ntb_tx_ready),
    .ctl_ntb_tx_credit          (ctl_ntb_tx_credit),
    .ctl_ntb_tx_credit_infinite (ctl_ntb_tx_credit_infinite),
    .ctl_ntb_link_up            (ctl_ntb_link_up),
    .ctl_ntb_hot_reset          (ctl_ntb_hot_reset),
    .ctn_egr_fenced             (ctn_egr_fenced),
    .ctn_egr_unavail            (ctn_egr_unavail),
    .ctn_egr_purge              (ctn_egr_purge),
    .ctn_egr_purge_fence        (ctn_egr_purge_fence),
    .ctn_egr_stale_drop         (ctn_egr_stale_drop),
    .egr_ctn_purge_done         (egr_ctn_purge_done),
    .egr_ctn_marks_held         (egr_ctn_marks_held),
    .egr_ctn_stall              (egr_ctn_stall),
    .egr_stats_valid            (egr_stats_valid),
    .egr_stats_source           (egr_stats_source),
    .egr_stats_bytes            (egr_stats_bytes),
    .egr_stats_stall            (egr_stats_stall),
    .egr_regs_err               (egr_regs_err),
    .egr_regs_read_drop         (egr_regs_read_drop),
    .egr_regs_msix_drop         (egr_regs_msix_drop),
    .egr_regs_stale_drop        (egr_regs_stale_drop)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // expected tlp as the reference model sees it
  typedef struct {
    int source;
    int serial;
    kntb_class_e tlp_class;
    kntb_desc_t desc;
    kntb_desc_idx_t idx;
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

  // a sub-request of a read as the model cuts it
  typedef struct {
    logic [ADDR_W-1:2] addr;
    int dws;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int sub_bytes;
    int reserve_cells;
    logic chain_first;
    logic chain_last;
  } tb_sub_t;

  // a completion piece as the model cuts it
  typedef struct {
    int dws;
    int byte_count;
    int lower_addr;
    int first_dw;
    int first_cell;
    int num_cells;
    logic last;
  } tb_cpl_piece_t;

  typedef struct {
    kntb_cell_ptr_t ptr;
    logic [CELL_RD_TAG_W-1:0] tag;
    logic keep;
    int delay;
  } tb_cell_return_t;

  // stimulus state
  kntb_desc_t voq[NUM_PORTS][NUM_CLASSES][$];
  kntb_desc_idx_t voq_idx[NUM_PORTS][NUM_CLASSES][$];
  tb_return_t desc_pipe[NUM_PORTS][$];
  kntb_class_e pop_queue[NUM_PORTS][$];
  tb_cell_return_t read_queue[NUM_PORTS][$];
  int empty_answers;
  tb_cell_return_t cell_pipe[NUM_PORTS][$];
  kntb_desc_idx_t free_idx[NUM_PORTS][$];
  logic idx_busy[NUM_PORTS][NUM_DESCS];
  tb_tlp_t by_id[int];
  kntb_internal_tlp_t internal_queue[$];
  logic internal_stand_in[$];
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
  logic stall_expected;
  int burst_count;
  logic piece_discard;
  int burst_first;
  int burst_last;
  int msix_before;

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

  // split reads, completion pieces, the reservation pool and statistics
  int read_sub[int];
  int alloc_sub[int];
  int cpl_piece[int];
  int cpl_issue_piece[int];
  int chain_open[NUM_PORTS];
  int split_reads;
  int sub_requests;
  int split_completions;
  int shifted_pieces;
  int zero_length_reads;
  int pool_cells;
  int pool_room;
  int pool_takes;
  bit take_expect_valid = 1'b0;
  int take_expect_cells = 0;
  // the tracker's offers of the last two cycles (one form per allocation in flight) and its
  // allocations then
  logic [2:0][NUM_PORTS-1:0] offer_last = '0;
  logic [2:0][NUM_PORTS-1:0] offer_before = '0;
  bit alloc_last = 1'b0;
  bit alloc_before = 1'b0;
  int pool_short_cycles;
  longint model_bytes[NUM_PORTS];
  longint stats_bytes[NUM_PORTS];
  int stats_pieces;
  int stats_stall_cycles[NUM_PORTS];
  logic credit_hold[NUM_CLASSES];
  int credit_trickle[NUM_CLASSES];
  int credit_extra_hdr[NUM_CLASSES];
  // link reset as driven in the last cycle, and the first cycle after it whose increments count
  logic link_hold_driven = 1'b0;
  logic link_probe_due = 1'b0;
  logic [NUM_PORTS-1:0] pop_block;
  logic shifted_completions;
  int cell_live[NUM_PORTS][NUM_CELLS];
  int fence_cycle;
  int fence_queued;
  logic stale_on_drain;
  logic desc_steady;
  int stale_pulse_cycle;
  logic stale_met_drain;
  int desc_given_cycle[NUM_PORTS][NUM_DESCS];
  int fenced_starts;
  logic internal_hold;
  int internal_reads_popped;
  int internal_reads_sent;
  int internal_reads_stopped;
  logic msix_hold;
  int internal_writes_popped;
  int internal_writes_sent;
  int internal_writes_stopped;
  int pieces_taken;
  int purged_writes;
  int cells_reclaimed;
  logic stale_convert[int];
  logic send_as_data[int];
  logic [NUM_PORTS-1:0] peer_fenced;
  logic data_completions;
  int stale_converted;
  int last_np_beat;
  int pop_requests[NUM_PORTS][NUM_CLASSES];
  int pop_empties[NUM_PORTS][NUM_CLASSES];
  int sent_by_class[NUM_PORTS][NUM_CLASSES];

  // completion tail joins: reads whose completions a completer cut on 64
  // bytes, keyed by source and serial like every other tlp
  typedef struct {
    int source;
    int start;
    int bytes;
    int issued;
    int sent;
    logic error;
    logic done;
    logic abandoned;
  } tb_join_read_t;

  typedef struct {
    int dws;
    int byte_count;
    int lower_addr;
    logic error;
    logic last;
  } tb_join_hdr_t;

  typedef struct {
    int read;
    int addr;
    int dws;
    int issued;
    logic freed;
    int freed_cycle;
    kntb_desc_idx_t idx;
    kntb_cell_ptr_t cells[MAX_TLP_CELLS];
    int cell_live_before[MAX_TLP_CELLS];
    int lead;
  } tb_join_cpl_t;

  tb_join_read_t join_read[int];
  tb_join_hdr_t join_expect[int][$];
  tb_join_cpl_t join_cpl[int];
  int partial_frees;
  int join_cell_owner[NUM_PORTS][NUM_CELLS];
  int join_cell_index[NUM_PORTS][NUM_CELLS];
  int join_idx_owner[NUM_PORTS][NUM_DESCS];
  int join_read_next;
  int join_cpl_next;
  int joined_pieces;
  int join_tail_dropped;

  // containment
  kntb_class_e idx_class[NUM_PORTS][NUM_DESCS];
  int idx_cells[NUM_PORTS][NUM_DESCS][$];
  logic idx_freed_cells[NUM_PORTS][NUM_DESCS];
  logic answer_allowed;
  int purge_dones;
  int stale_drops[NUM_PORTS];
  int discards_taken;
  int port_dones[NUM_PORTS];
  logic [NUM_PORTS-1:0] source_closed;
  logic [NUM_PORTS-1:0] source_blocked;
  logic own_closed;
  int first_entry[int];

  // completions carry 14 bits of the serial in their requester ID
  function automatic int id_of(input int source, input int serial);
    return source * 65536 + serial % 16384;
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
    case (ctl_egr_port_cfg_next.max_payload)
      3'd0: return 128;
      3'd1: return 256;
      default: return 512;
    endcase
  endfunction

  function automatic int mrrs_bytes();
    return 128 << ((ctl_egr_port_cfg_next.max_read_request > 3'd5) ? 5 :
        int'(ctl_egr_port_cfg_next.max_read_request));
  endfunction

  function automatic int rcb_bytes();
    return ctl_egr_port_cfg_next.rcb_128 ? 128 : 64;
  endfunction

  function automatic int dws_of(input logic [LEN_W-1:0] length);
    return (length == '0) ? 1024 : int'(length);
  endfunction

  // sub-requests of a read above the max read request size, cut at its
  // multiples
  function automatic void cut_read(input kntb_desc_t desc, ref tb_sub_t subs[$]);
    int size;
    int start;
    int stop;
    int cursor;
    int count;
    size = mrrs_bytes();
    start = int'(desc.addr[PAGE_LOG2-1:2]) * 4;
    stop = start + dws_of(desc.length) * 4;
    subs.delete();
    cursor = start;
    while (cursor < stop) begin
      tb_sub_t sub;
      int next;
      next = (cursor / size + 1) * size;
      if (next > stop || stop - start <= size) next = stop;
      sub = '{default: 0};
      sub.addr = {desc.addr[ADDR_W-1:PAGE_LOG2], 10'(cursor / 4)};
      sub.dws = (next - cursor) / 4;
      subs.push_back(sub);
      cursor = next;
    end
    count = subs.size();
    foreach (subs[i]) begin
      subs[i].chain_first = (i == 0);
      subs[i].chain_last = (i == count - 1);
      if (count == 1) begin
        subs[i].first_be = desc.first_be;
        subs[i].last_be  = desc.last_be;
      end else if (i == 0) begin
        subs[i].first_be = desc.first_be;
        subs[i].last_be  = (subs[i].dws == 1) ? 4'h0 : 4'hf;
      end else if (i == count - 1) begin
        subs[i].first_be = (subs[i].dws == 1) ? desc.last_be : 4'hf;
        subs[i].last_be  = (subs[i].dws == 1) ? 4'h0 : desc.last_be;
      end else begin
        subs[i].first_be = 4'hf;
        subs[i].last_be  = 4'hf;
      end
      subs[i].sub_bytes = expected_byte_count(subs[i].dws, subs[i].first_be, subs[i].last_be);
      subs[i].reserve_cells = (i == 0) ? 0 : (subs[i].dws + 15) / 16;
    end
  endfunction

  // pieces of a completion toward a requester: above the max payload size,
  // every piece but the last ends on the read completion boundary
  function automatic void cut_completion(input kntb_desc_t desc, ref tb_cpl_piece_t pieces[$]);
    int base;
    int stop;
    int cursor;
    pieces.delete();
    if (desc.tlp_type != TLP_CPLD) begin
      pieces.push_back('{dws: dws_of(desc.length), byte_count: int'(desc.byte_count),
                         lower_addr: int'(desc.lower_addr), first_dw: 0, first_cell: 0,
                         num_cells: 0, last: 1'b1});
      return;
    end
    base = int'(desc.lower_addr) & ~3;
    stop = base + dws_of(desc.length) * 4;
    cursor = base;
    while (cursor < stop) begin
      tb_cpl_piece_t piece;
      int next;
      int first_byte;
      next = (stop - cursor > mps_bytes()) ? ((cursor + mps_bytes()) / rcb_bytes()) * rcb_bytes() :
          stop;
      first_byte = (cursor == base) ? int'(desc.lower_addr) : cursor;
      piece.dws = (next - cursor) / 4;
      piece.byte_count = int'(desc.byte_count) - (first_byte - int'(desc.lower_addr));
      piece.lower_addr = first_byte % 128;
      piece.first_dw = ((cursor - base) / 4) % 16;
      piece.first_cell = (cursor - base) / 64;
      piece.num_cells = (piece.first_dw + piece.dws + 15) / 16;
      piece.last = (next == stop);
      pieces.push_back(piece);
      cursor = next;
    end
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
    if (cls == CLS_NP && dws == 1 && $urandom_range(0, 3) == 0) first_be = 4'h0;
    if (cls == CLS_NP && dws > 1) begin
      // multi-dw reads carry contiguous enables
      first_be = 4'hf << $urandom_range(0, 3);
      last_be  = 4'hf >> $urandom_range(0, 3);
    end
    byte_addr = {8'(source), 16'(serial), 28'h0, 12'($urandom_range(0, 4096 - dws * 4))};
    byte_addr[1:0] = 2'b00;

    desc.addr = byte_addr[ADDR_W-1:2];
    desc.length = LEN_W'(dws);
    desc.first_be = first_be;
    desc.last_be = last_be;
    desc.tc = 3'($urandom_range(0, 7));
    desc.attr.ns = 1'($urandom_range(0, 1));
    desc.requester_id = {2'(source), 14'(serial)};
    desc.tag = 10'($urandom_range(0, 1023));
    desc.contain_epoch = ing_egr_contain_epoch_next[source];

    case (cls)
      CLS_P: begin
        desc.tlp_type = TLP_MWR;
        writes_enqueued[source]++;
        ing_egr_posted_enq_seq_next[source] = kntb_seq_t'(writes_enqueued[source]);
        desc.stamp = kntb_seq_t'(writes_enqueued[source]);
      end
      CLS_NP: begin
        desc.tlp_type = TLP_MRD;
        desc.stamp = kntb_seq_t'(writes_enqueued[source]);
      end
      default: begin
        desc.tlp_type = ($urandom_range(0, 3) == 0 && !data_completions) ? TLP_CPL : TLP_CPLD;
        desc.stamp = kntb_seq_t'(writes_enqueued[source]);
        desc.order_free = order_free;
        desc.attr.ro = order_free;
        desc.lower_addr = LA_W'($urandom_range(0, 127));
        // Without the plusarg, a completion that will be cut starts on the
        // boundary, so its pieces share no cell.
        if (dws * 4 > mps_bytes() && !shifted_completions)
          desc.lower_addr = LA_W'($urandom_range(0, 1) * rcb_bytes() % 128);
        desc.cpl_status = CPL_SC;
        if (desc.tlp_type == TLP_CPL) desc.length = LEN_W'(1);
        // the byte count covers this completion and sometimes later ones
        desc.byte_count = BC_W'(dws * 4 - int'(desc.lower_addr[1:0]));
        // A later completion is announced only when this one ends on the
        // boundary, because a tail off it would wait for a join.
        if ($urandom_range(0, 1) == 0) begin
          int more;
          more = $urandom_range(1, 4096 - int'(desc.byte_count));
          if (((int'(desc.lower_addr) & ~3) + int'(dws) * 4) % 128 == 0)
            desc.byte_count = desc.byte_count + BC_W'(more);
        end
        if (desc.tlp_type == TLP_CPL) desc.byte_count = BC_W'($urandom_range(1, 4096));
      end
    endcase

    cells = tlp_has_data(desc.tlp_type) ? (int'(dws) * 4 + 63) / 64 : 0;
    for (int i = 0; i < cells; i++) begin
      cell_live[source][cell_next]++;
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
    tlp.idx = free_idx[source].pop_front();
    join_idx_owner[source][tlp.idx] = -1;
    idx_class[source][tlp.idx] = cls;
    idx_cells[source][tlp.idx].delete();
    for (int i = 0; i < cells; i++) idx_cells[source][tlp.idx].push_back(int'(desc.cells[i]));
    idx_freed_cells[source][tlp.idx] = 1'b0;
    by_id[id_of(source, serial)] = tlp;
    outstanding++;

    voq[source][cls].push_back(desc);
    voq_idx[source][cls].push_back(tlp.idx);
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
      internal_stand_in.push_back(1'b0);
    end
  endtask

  // a completer abort standing in for peer x follows the posted writes of x alone, and its stamp
  // for every other peer is one the egress has already retired
  task automatic enqueue_stand_in(input int peer, output int serial);
    kntb_internal_tlp_t tlp;
    tb_tlp_t model;

    serial = serial_next;
    serial_next++;
    tlp = '0;
    tlp.hdr.tlp_type = TLP_CPL;
    tlp.hdr.requester_id = {2'(PORT), 14'(serial)};
    tlp.hdr.cpl_status = CPL_CA;
    tlp.hdr.byte_count = BC_W'(64);
    for (int q = 0; q < NUM_PORTS; q++) begin
      tlp.stamp[q] = SEQ_W'(q == peer ? writes_enqueued[q] : writes_sent[q]);
    end

    model.source = PORT;
    model.serial = serial;
    model.tlp_class = CLS_CPL;
    model.desc = '0;
    model.internal = 1'b1;
    model.internal_hdr = tlp.hdr;
    for (int q = 0; q < NUM_PORTS; q++) model.writes_before[q] = q == peer ? writes_enqueued[q] : 0;
    by_id[id_of(PORT, serial)] = model;
    outstanding++;
    internal_queue.push_back(tlp);
    internal_stand_in.push_back(1'b1);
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
    if (cls == CLS_CPL && join_read.exists(key)) begin
      check_join_header(hdr, dws);
      return;
    end
    if (!by_id.exists(key)) begin
      fail($sformatf("unknown tlp type %0d addr %h rid %h", hdr.tlp_type, hdr.addr, hdr.requester_id
           ));
      return;
    end
    tlp = by_id[key];
    if (own_closed) fail("tlp sent while the port is purged and unavailable");
    if (source_closed[source] && cls != CLS_CPL)
      fail($sformatf("request of source %0d sent after its fence purge", source));
    if (source_blocked[source] && cls == CLS_NP)
      fail($sformatf("read of source %0d sent while it is blocked", source));

    if (stale_convert.exists(key)) begin
      if (hdr.tlp_type != TLP_CPL || hdr.cpl_status != CPL_CA || hdr.length != '0 ||
          hdr.tag != tlp.desc.tag || hdr.byte_count != tlp.desc.byte_count ||
          hdr.lower_addr != tlp.desc.lower_addr)
        fail($sformatf("stale completion %0d not sent as a completer abort with its own counts (type %0d status %0d len %0d tag %0d/%0d bc %0d/%0d la %0d/%0d)",
                       serial, hdr.tlp_type, hdr.cpl_status, hdr.length, hdr.tag, tlp.desc.tag, hdr.byte_count, tlp.desc.byte_count, hdr.lower_addr, tlp.desc.lower_addr));
      stale_convert.delete(key);
      stale_converted++;
      pieces_sent++;
      credit_used_hdr[cls]++;
      credit_return_hdr[cls].push_back(1);
      credit_return_data[cls].push_back(0);
      by_id.delete(key);
      outstanding--;
      tlps_sent++;
      return;
    end
    if (send_as_data.exists(key)) begin
      if (hdr.tlp_type != TLP_CPLD || hdr.cpl_status != CPL_SC)
        fail($sformatf("completion %0d queued after the release sent with type %0d status %0d",
                       serial, hdr.tlp_type, hdr.cpl_status));
      send_as_data.delete(key);
    end
    if (!tlp.internal) sent_by_class[source][cls]++;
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
      tb_sub_t subs[$];
      tb_sub_t sub;
      int index;
      cut_read(tlp.desc, subs);
      index = read_sub.exists(key) ? read_sub[key] : 0;
      sub = subs[index];
      if (!alloc_by_tag.exists(int'(hdr.tag))) begin
        fail($sformatf("read %0d sent with tag %h that was never allocated", serial, hdr.tag));
      end else begin
        entry = alloc_by_tag[int'(hdr.tag)];
        alloc_by_tag.delete(int'(hdr.tag));
        if (entry.source != kntb_port_t'(source) || entry.requester_id != tlp.desc.requester_id ||
            entry.tag != tlp.desc.tag || entry.tc != tlp.desc.tc || entry.attr != tlp.desc.attr ||
            int'(entry.byte_count) != expected_byte_count(
                dws_of(tlp.desc.length), tlp.desc.first_be, tlp.desc.last_be
            ) || entry.lower_addr != {tlp.desc.addr[6:2], 2'(lowest_set(
                tlp.desc.first_be
            ))})
          fail($sformatf("tracker entry of read %0d wrong (bc %0d)", serial, entry.byte_count));
        if (entry.chain_first != sub.chain_first || entry.chain_last != sub.chain_last ||
            int'(entry.sub_bytes) != sub.sub_bytes)
          fail($sformatf(
               "read %0d sub-request %0d: chain %0d%0d bytes %0d, want %0d%0d %0d",
               serial,
               index,
               entry.chain_first,
               entry.chain_last,
               entry.sub_bytes,
               sub.chain_first,
               sub.chain_last,
               sub.sub_bytes
               ));
      end
      if (hdr.requester_id != BRIDGE_BDF || hdr.addr[ADDR_W-1:2] != sub.addr ||
          dws != sub.dws || hdr.first_be != sub.first_be || hdr.last_be != sub.last_be ||
          (4 * dws > mrrs_bytes()))
        fail($sformatf(
             "read %0d sub-request %0d: addr %h len %0d be %h/%h, want %h %0d %h/%h",
             serial,
             index,
             hdr.addr,
             dws,
             hdr.first_be,
             hdr.last_be,
             {
               sub.addr, 2'b00
             },
             sub.dws,
             sub.first_be,
             sub.last_be
             ));
      pieces_sent++;
      sub_requests++;
      if (sub.chain_last) begin
        if (subs.size() > 1) split_reads++;
        if (tlp.desc.first_be == 4'h0) zero_length_reads++;
        read_sub.delete(key);
        by_id.delete(key);
        outstanding--;
        tlps_sent++;
      end else begin
        read_sub[key] = index + 1;
      end
    end else begin
      tb_cpl_piece_t pieces[$];
      tb_cpl_piece_t piece;
      int index;
      cut_completion(tlp.desc, pieces);
      index = cpl_piece.exists(key) ? cpl_piece[key] : 0;
      piece = pieces[index];
      if (hdr.completer_id != BRIDGE_BDF || hdr.tag != tlp.desc.tag ||
          int'(hdr.byte_count) != piece.byte_count || int'(hdr.lower_addr) != piece.lower_addr ||
          dws != piece.dws || hdr.tlp_type != tlp.desc.tlp_type ||
          (hdr.tlp_type == TLP_CPLD && 4 * dws > mps_bytes()))
        fail($sformatf(
             "completion %0d piece %0d: len %0d bc %0d la %h, want %0d %0d %h",
             serial,
             index,
             dws,
             hdr.byte_count,
             hdr.lower_addr,
             piece.dws,
             piece.byte_count,
             piece.lower_addr
             ));
      pieces_sent++;
      if (piece.last) begin
        if (pieces.size() > 1) split_completions++;
        cpl_piece.delete(key);
        cpl_issue_piece.delete(key);
        by_id.delete(key);
        outstanding--;
        tlps_sent++;
      end else begin
        cpl_piece[key] = index + 1;
      end
    end
    if (tlp_has_data(hdr.tlp_type)) model_bytes[source] += dws * 4;
  endtask

  // cells of every completion piece as handed to the data side
  task automatic check_issue(input kntb_piece_t piece);
    int key;
    tb_tlp_t tlp;
    tb_cpl_piece_t pieces[$];
    tb_cpl_piece_t want;
    int index;
    if (piece.internal || piece.tlp_class != CLS_CPL) return;
    if (join_read.exists(id_of(int'(piece.hdr.requester_id[15:14]),
                               int'(piece.hdr.requester_id[13:0])))) begin
      check_join_issue(piece);
      return;
    end
    key = id_of(int'(piece.hdr.requester_id[15:14]), int'(piece.hdr.requester_id[13:0]));
    if (!by_id.exists(key)) begin
      fail($sformatf("completion piece of unknown requester %h", piece.hdr.requester_id));
      return;
    end
    if (stale_convert.exists(key)) return;
    tlp = by_id[key];
    cut_completion(tlp.desc, pieces);
    index = cpl_issue_piece.exists(key) ? cpl_issue_piece[key] : 0;
    want = pieces[index];
    cpl_issue_piece[key] = index + 1;
    if (want.first_dw != 0) shifted_pieces++;
    if (tlp.desc.tlp_type != TLP_CPLD) return;
    if (int'(piece.first_dw) != want.first_dw || int'(piece.num_cells) != want.num_cells ||
        piece.join_cells != '0 || piece.last_piece != want.last)
      fail($sformatf(
           "completion piece %0d: first dw %0d cells %0d, want %0d %0d",
           index,
           piece.first_dw,
           piece.num_cells,
           want.first_dw,
           want.num_cells
           ));
    for (int c = 0; c < want.num_cells; c++)
    if (piece.cells[c] != tlp.desc.cells[want.first_cell+c])
      fail($sformatf("completion piece %0d cell %0d is %0d, want %0d", index, c, piece.cells[c],
                     tlp.desc.cells[want.first_cell+c]));
  endtask


  // one dw of a joined or cut completion piece, found through its cell
  task automatic join_dw(input int source, input int read, input kntb_cell_ptr_t cell_ptr,
                         input int dw, ref int address);
    int serial;
    int index;
    serial = join_cell_owner[source][cell_ptr];
    index = join_cell_index[source][cell_ptr] * 16 + dw;
    if (serial < 0 || join_cpl[serial].read != read) begin
      fail($sformatf("read %0d piece holds cell %0d of another completion", read, cell_ptr));
      return;
    end
    if (index >= join_cpl[serial].dws || join_cpl[serial].addr + index * 4 != address)
      fail($sformatf("read %0d: dw at %h expected, completion %0d dw %0d found", read, address,
                     serial, index));
    join_cpl[serial].issued++;
    address += 4;
  endtask

  task automatic join_free(input int source, input int read, input kntb_desc_idx_t idx,
                           input string why);
    int serial;
    serial = join_idx_owner[source][idx];
    if (serial < 0 || join_cpl[serial].read != read || join_cpl[serial].freed ||
        join_cpl[serial].issued != join_cpl[serial].dws)
      fail($sformatf("%s of read %0d frees descriptor %0d wrongly", why, read, idx));
    else join_cpl[serial].freed = 1'b1;
  endtask

  // A piece handed to the data side continues its read in address order, and
  // its header is then expected on the link with the read's byte count.
  task automatic check_join_issue(input kntb_piece_t piece);
    int source;
    int read;
    int next_byte;
    int address;
    int own;
    int bytes;
    int cells_needed;
    tb_join_hdr_t want;
    source = int'(piece.source);
    read = id_of(int'(piece.hdr.requester_id[15:14]), int'(piece.hdr.requester_id[13:0]));
    if (!join_read.exists(read)) begin
      fail($sformatf("piece of unknown read %0d", read));
      return;
    end
    next_byte = join_read[read].start + join_read[read].issued;
    want.byte_count = join_read[read].bytes - join_read[read].issued;
    want.lower_addr = next_byte % 128;
    want.error = 1'b0;
    want.last = 1'b0;
    // a marked completion sent as a completer abort covers its joined tail,
    // which the data side frees with its cells
    if (piece.hdr.tlp_type == TLP_CPL && piece.hdr.cpl_status == CPL_CA && !piece.last_piece) begin
      want.dws = 0;
      want.error = 1'b1;
      want.last = 1'b1;
      // the joined tail is freed by the piece register as an orphan
      if (piece.num_cells != '0 || piece.join_free)
        fail($sformatf("completer abort of marked read %0d carries cells", read));
      join_read[read].done = 1'b1;
      join_expect[read].push_back(want);
      return;
    end
    if (piece.hdr.tlp_type == TLP_CPL) begin
      want.dws = 0;
      want.error = 1'b1;
      want.last = 1'b1;
      if (piece.join_cells != '0 || piece.num_cells != '0 || !piece.last_piece)
        fail($sformatf("error completion of read %0d not sent alone", read));
      // a held tail is freed unsent with its cells, and the error covers it
      if (piece.join_free) begin
        int tail;
        tail = join_idx_owner[source][piece.join_desc_idx];
        if (tail < 0 || join_cpl[tail].read != read || join_cpl[tail].freed ||
            join_cpl[tail].issued == join_cpl[tail].dws || !piece.join_free_cells)
          fail($sformatf("error completion of read %0d frees descriptor %0d wrongly", read,
                         piece.join_desc_idx));
        else join_cpl[tail].freed = 1'b1;
        join_tail_dropped++;
      end
      join_free(source, read, piece.desc_idx, "error completion");
      join_read[read].done = 1'b1;
      join_expect[read].push_back(want);
      return;
    end
    address = next_byte & ~3;
    own = int'(piece.hdr.length);
    if (piece.join_free) begin
      for (int k = 0; k < int'(piece.join_dws); k++)
      join_dw(source, read, piece.cells[(int'(piece.first_dw) + k) / 16],
              (int'(piece.first_dw) + k) % 16, address);
      own = own - int'(piece.join_dws);
      for (int k = 0; k < own; k++)
      join_dw(source, read, piece.cells[int'(piece.join_cells) + k / 16], k % 16, address);
      cells_needed = int'(piece.join_cells) + (own + 15) / 16;
      joined_pieces++;
    end else begin
      for (int k = 0; k < own; k++)
      join_dw(source, read, piece.cells[(int'(piece.first_dw) + k) / 16],
              (int'(piece.first_dw) + k) % 16, address);
      cells_needed = (int'(piece.first_dw) + own + 15) / 16;
    end
    if (int'(piece.num_cells) != cells_needed)
      fail($sformatf("read %0d piece of %0d cells, %0d needed", read, piece.num_cells,
                     cells_needed));
    bytes = int'(piece.hdr.length) * 4 - (next_byte % 4);
    if (bytes > want.byte_count) bytes = want.byte_count;
    join_read[read].issued += bytes;
    want.dws = int'(piece.hdr.length);
    want.last = join_read[read].issued == join_read[read].bytes;
    if (!want.last && address % rcb_bytes() != 0)
      fail($sformatf("read %0d: a piece that is not the last ends at %h", read, address));
    if (piece.join_free) join_free(source, read, piece.join_desc_idx, "joined piece");
    if (piece.last_piece) join_free(source, read, piece.desc_idx, "last piece");
    if (want.last) join_read[read].done = 1'b1;
    join_expect[read].push_back(want);
  endtask

  task automatic check_join_header(input kntb_tlp_hdr_t hdr, input int dws);
    int read;
    int source;
    tb_join_hdr_t want;
    source = int'(hdr.requester_id[15:14]);
    read = id_of(source, int'(hdr.requester_id[13:0]));
    if (!join_read.exists(read) || join_expect[read].size() == 0) begin
      fail($sformatf("header of read %0d not handed to the data side", read));
      return;
    end
    want = join_expect[read].pop_front();
    if (hdr.completer_id != BRIDGE_BDF || int'(hdr.byte_count) != want.byte_count ||
        int'(hdr.lower_addr) != want.lower_addr ||
        (!want.error &&
         (hdr.tlp_type != TLP_CPLD || hdr.cpl_status != CPL_SC || dws != want.dws)) ||
        (want.error && (hdr.tlp_type != TLP_CPL || hdr.cpl_status != CPL_CA)) ||
        (hdr.tlp_type == TLP_CPLD && 4 * dws > mps_bytes()))
      fail($sformatf("read %0d: type %0d len %0d bc %0d la %h, want %0d %0d %h", read,
                     hdr.tlp_type, dws, hdr.byte_count, hdr.lower_addr, want.dws, want.byte_count,
                     want.lower_addr));
    credit_used_hdr[CLS_CPL]++;
    if (tlp_has_data(hdr.tlp_type)) credit_used_data[CLS_CPL] += credits_of(dws);
    if (!ctl_ntb_tx_credit_infinite[CLS_CPL].hdr &&
        credit_used_hdr[CLS_CPL] > credit_given_hdr[CLS_CPL])
      fail("header credits of completions exceeded");
    if (!ctl_ntb_tx_credit_infinite[CLS_CPL].data &&
        credit_used_data[CLS_CPL] > credit_given_data[CLS_CPL])
      fail("data credits of completions exceeded");
    credit_return_hdr[CLS_CPL].push_back(1);
    credit_return_data[CLS_CPL].push_back(tlp_has_data(hdr.tlp_type) ? credits_of(dws) : 0);
    sent_by_class[source][CLS_CPL]++;
    if (tlp_has_data(hdr.tlp_type)) model_bytes[source] += dws * 4;
    pieces_sent++;
    if (want.last) begin
      outstanding--;
      tlps_sent++;
    end
  endtask

  // a completion of a join read, queued in the buffer of its source
  task automatic enqueue_join(input int source, input int read, input int tag, input int current,
                              input int stop, input int piece_end, input logic error);
    kntb_desc_t desc;
    int serial;
    int cells;
    tb_join_cpl_t cpl;
    serial = join_cpl_next++;
    desc = '0;
    desc.requester_id = {2'(source), 14'(read % 65536)};
    desc.tag = 10'(tag);
    desc.trk_entry = TRK_W'(read);
    desc.trk_first = desc.trk_entry;
    desc.contain_epoch = ing_egr_contain_epoch_next[source];
    desc.order_free = 1'b1;
    desc.attr.ro = 1'b1;
    desc.byte_count = BC_W'(stop - current);
    desc.lower_addr = LA_W'(current % 128);
    cpl.read = read;
    cpl.addr = current & ~3;
    cpl.issued = 0;
    cpl.freed = 1'b0;
    cpl.freed_cycle = -1;
    cpl.lead = 0;
    if (error) begin
      desc.tlp_type = TLP_CPL;
      desc.cpl_status = CPL_CA;
      desc.length = '0;
      cpl.dws = 0;
    end else begin
      desc.tlp_type = TLP_CPLD;
      desc.cpl_status = CPL_SC;
      cpl.dws = (piece_end - (current & ~3)) / 4;
      desc.length = LEN_W'(cpl.dws);
    end
    cells = (cpl.dws + 15) / 16;
    for (int i = 0; i < cells; i++) begin
      cpl.cell_live_before[i] = cell_live[source][cell_next];
      cell_live[source][cell_next]++;
      desc.cells[i] = CELL_W'(cell_next);
      cpl.cells[i] = CELL_W'(cell_next);
      join_cell_owner[source][cell_next] = serial;
      join_cell_index[source][cell_next] = i;
      cell_next = (cell_next + 1) % NUM_CELLS;
    end
    cpl.idx = free_idx[source].pop_front();
    if (join_idx_owner[source][cpl.idx] >= 0 &&
        join_cpl[join_idx_owner[source][cpl.idx]].freed_cycle < 0)
      fail($sformatf("descriptor %0d of source %0d reused before its free", cpl.idx, source));
    join_idx_owner[source][cpl.idx] = serial;
    idx_class[source][cpl.idx] = CLS_CPL;
    join_cpl[serial] = cpl;
    voq[source][CLS_CPL].push_back(desc);
    voq_idx[source][CLS_CPL].push_back(cpl.idx);
  endtask


  // Reads of every peer source get one completion that ends 64 bytes past a
  // 128-byte boundary, and no more, so each leaves a tail. A purge of the own
  // port must free every tail descriptor once before its done pulse.
  task automatic join_flush_round();
    int tails[$];
    int dones_before;
    int done_cycle;
    int start;
    @(cycle_done);
    for (int q = 1; q < NUM_PORTS; q++) begin
      int count;
      count = $urandom_range(1, JOIN_READS_MAX);
      for (int r = 0; r < count; r++) begin
        tb_join_read_t read;
        int key;
        int first_end;
        read = '{default: 0};
        read.source = q;
        read.start = 128 * $urandom_range(0, 27) + $urandom_range(0, 63);
        read.bytes = 512;
        read.abandoned = 1'b1;
        key = id_of(q, serial_next);
        serial_next++;
        join_read[key] = read;
        first_end = (read.start / 128) * 128 + 64 + 128 * $urandom_range(0, 2);
        while (free_idx[q].size() < 16) @(cycle_done);
        enqueue_join(q, key, 0, read.start, read.start + read.bytes, first_end, 1'b0);
        join_read[key].sent = first_end - read.start;
        tails.push_back(join_cpl_next - 1);
      end
    end

    // the pieces before each tail leave, then the tails stay held
    start = cycle;
    forever begin
      logic busy;
      busy = 1'b0;
      foreach (tails[i]) if (join_expect[join_cpl[tails[i]].read].size() != 0) busy = 1'b1;
      for (int q = 1; q < NUM_PORTS; q++) if (voq[q][CLS_CPL].size() != 0) busy = 1'b1;
      if (!busy && cycle - start > 400) break;
      if (cycle - start > 20000) fail("pieces ahead of the held tails never left");
      @(cycle_done);
    end
    foreach (tails[i])
    if (join_cpl[tails[i]].freed_cycle >= 0)
      fail($sformatf("completion %0d freed while its tail is held", tails[i]));

    dones_before = purge_dones;
    pulse_purge(PORT, 1'b1);
    start = cycle;
    while (purge_dones == dones_before && cycle - start < 2000) @(cycle_done);
    done_cycle = cycle;
    wait_purge_done(dones_before);
    foreach (tails[i]) begin
      if (join_cpl[tails[i]].freed_cycle < 0)
        fail($sformatf("held tail of completion %0d not freed by the purge", tails[i]));
      else if (join_cpl[tails[i]].freed_cycle > done_cycle)
        fail($sformatf("held tail of completion %0d freed after the purge answered", tails[i]));
      join_cpl[tails[i]].freed = 1'b1;
    end
    $display("purge of the own port freed %0d held tails", tails.size());
    ctn_egr_unavail_next[PORT] = 1'b0;
    repeat (20) @(cycle_done);
  endtask

  // As above, but the buffers grant no cell read from the start, so the partial free of every
  // tail waits in the data side, in the free queue of the reader or in a job behind it, while
  // the purge of the own port flushes the tails. Each tail must still reach its buffer after
  // its partial free, which the free monitor checks.
  task automatic partial_flush_round();
    int tails[$];
    int dones_before;
    int partials_before;
    int gnt_percent;
    int start;
    @(cycle_done);
    gnt_percent = cell_gnt_percent;
    cell_gnt_percent = 0;
    partials_before = partial_frees;
    for (int q = 1; q < NUM_PORTS; q++) begin
      for (int r = 0; r < PARTIAL_FLUSH_READS; r++) begin
        tb_join_read_t read;
        int key;
        int first_end;
        read = '{default: 0};
        read.source = q;
        read.start = 128 * $urandom_range(0, 27) + $urandom_range(0, 63);
        read.bytes = 512;
        read.abandoned = 1'b1;
        key = id_of(q, serial_next);
        serial_next++;
        join_read[key] = read;
        first_end = (read.start / 128) * 128 + 192 + 128 * $urandom_range(0, 1);
        while (free_idx[q].size() < 16) @(cycle_done);
        enqueue_join(q, key, 0, read.start, read.start + read.bytes, first_end, 1'b0);
        join_read[key].sent = first_end - read.start;
        tails.push_back(join_cpl_next - 1);
      end
    end

    // every piece ahead of a tail is granted and its reads issued, none answered
    start = cycle;
    while (cycle - start < 20000) begin
      logic busy;
      busy = 1'b0;
      for (int q = 1; q < NUM_PORTS; q++) if (voq[q][CLS_CPL].size() != 0) busy = 1'b1;
      if (!busy) break;
      @(cycle_done);
    end
    repeat (100) @(cycle_done);
    if (partial_frees != partials_before)
      fail("a partial free left before its reads were answered");

    // the tails are flushed while the partial frees wait, then the reads are answered
    dones_before = purge_dones;
    pulse_purge(PORT, 1'b1);
    repeat (PARTIAL_FLUSH_HOLD_CYCLES) @(cycle_done);
    cell_gnt_percent = gnt_percent;
    start = cycle;
    while (purge_dones == dones_before && cycle - start < 4000) @(cycle_done);
    wait_purge_done(dones_before);
    foreach (tails[i]) begin
      if (join_cpl[tails[i]].freed_cycle < 0)
        fail($sformatf("completion %0d not freed by the purge", tails[i]));
      join_cpl[tails[i]].freed = 1'b1;
    end
    $display("purge of the own port freed %0d completions, %0d tails behind waiting partial frees",
             tails.size(), partial_frees - partials_before);
    if (partial_frees == partials_before)
      fail("no partial free waited while the tails were flushed");
    ctn_egr_unavail_next[PORT] = 1'b0;
    repeat (20) @(cycle_done);
  endtask

  // Reads of every peer source, answered by a completer that cuts on 64
  // bytes, with their completions interleaved in each source buffer, toward
  // a requester with a 128-byte boundary. One read in ten ends with a CA.
  task automatic join_phase(input int rounds);
    int hdr_limit;
    int data_limit;
    // a 512-byte piece needs 32 data credits
    hdr_limit = credit_limit_hdr;
    data_limit = credit_limit_data;
    credit_limit_hdr = 8;
    credit_limit_data = 40;
    ctl_egr_port_cfg_next.rcb_128 = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int cut[NUM_PORTS][$][$];
      int reads_of[NUM_PORTS][$];
      @(cycle_done);
      ctl_egr_port_cfg_next.max_payload = 3'($urandom_range(0, 2));
      repeat (4) @(cycle_done);
      for (int q = 1; q < NUM_PORTS; q++) begin
        int count;
        count = $urandom_range(1, JOIN_READS_MAX);
        for (int r = 0; r < count; r++) begin
          tb_join_read_t read;
          int current;
          int stop;
          int error_after;
          int pieces[$];
          read = '{default: 0};
          read.source = q;
          read.start = $urandom_range(0, 4095);
          read.bytes = $urandom_range(1, (4096 - read.start) < 1024 ? 4096 - read.start : 1024);
          join_read_next = id_of(q, serial_next);
          serial_next++;
          join_read[join_read_next] = read;
          reads_of[q].push_back(join_read_next);
          outstanding++;
          // piece ends as byte addresses, -1 for a ca completion
          current = read.start;
          stop = read.start + read.bytes;
          error_after = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 3) : -1;
          while (current < stop) begin
            int first_boundary;
            int last_boundary;
            int piece_end;
            if (error_after == 0) begin
              pieces.push_back(-1);
              break;
            end
            error_after--;
            first_boundary = (current / 64 + 1) * 64;
            last_boundary = (((current & ~3) + 512) / 64) * 64;
            if (last_boundary >= stop) last_boundary = ((stop - 1) / 64) * 64;
            if (first_boundary > last_boundary ||
                (((stop + 3) & ~3) - (current & ~3) <= 512 && $urandom_range(0, 3) == 0))
              piece_end = (stop + 3) & ~3;
            else
              piece_end = first_boundary +
                  64 * $urandom_range(0, (last_boundary - first_boundary) / 64);
            pieces.push_back(piece_end);
            current = (piece_end > stop) ? stop : piece_end;
          end
          cut[q].push_back(pieces);
        end
      end

      // interleave the completions of the reads of each source
      forever begin
        int open[$];
        int pick;
        int q;
        int r;
        int read;
        int current;
        int stop;
        int piece_end;
        for (int p = 1; p < NUM_PORTS; p++)
        for (int i = 0; i < cut[p].size(); i++)
        if (cut[p][i].size() != 0) open.push_back(p * 64 + i);
        if (open.size() == 0) break;
        pick = open[$urandom_range(0, open.size() - 1)];
        q = pick / 64;
        r = pick % 64;
        read = reads_of[q][r];
        piece_end = cut[q][r].pop_front();
        current = join_read[read].start + join_read[read].sent;
        stop = join_read[read].start + join_read[read].bytes;
        while (free_idx[q].size() < 16) @(cycle_done);
        enqueue_join(q, read, (read * 7) % 1024, current, stop, piece_end, piece_end < 0);
        if (piece_end >= 0) join_read[read].sent = ((piece_end > stop) ? stop : piece_end) -
            join_read[read].start;
        repeat ($urandom_range(0, 3)) @(cycle_done);
      end
      wait_drain(TIMEOUT_CYCLES);
    end

    // every read answered, and every descriptor and cell freed once
    repeat (200) @(cycle_done);
    foreach (join_read[read])
    if (!join_read[read].done || join_expect[read].size() != 0)
      fail($sformatf("read %0d of the join phase not finished", read));
    join_flush_round();
    partial_flush_round();
    foreach (join_cpl[serial]) begin
      int source;
      source = join_read[join_cpl[serial].read].source;
      if (!join_cpl[serial].freed) fail($sformatf("join completion %0d never freed", serial));
      for (int c = 0; c < (join_cpl[serial].dws + 15) / 16; c++)
      if (join_cell_owner[source][join_cpl[serial].cells[c]] == serial &&
          cell_live[source][join_cpl[serial].cells[c]] != join_cpl[serial].cell_live_before[c])
        fail($sformatf("cell %0d of join completion %0d still allocated", join_cpl[serial].cells[c],
                       serial));
    end
    $display("join phase: reads %0d, completions %0d, joined pieces %0d, tails dropped %0d",
             join_read.size(), join_cpl.size(), joined_pieces, join_tail_dropped);
    if (joined_pieces == 0 || join_tail_dropped == 0) fail("join phase joined no tail");
    ctl_egr_port_cfg_next.rcb_128 = 1'b0;
    credit_limit_hdr = hdr_limit;
    credit_limit_data = data_limit;
  endtask

  // source buffers: requests enter an input register and wait in the
  // buffer's slots, one pop and one cell read granted per cycle at most
  logic [NUM_PORTS-1:0] desc_gnt_allow;
  logic [NUM_PORTS-1:0] cell_gnt_allow;

  // tracker: one allocation per cycle, generations 1 to 3
  function automatic kntb_trk_tag_t tag_after(input kntb_trk_tag_t tag);
    kntb_trk_tag_t next;
    next = tag;
    if (tag.index == '1) next.generation = (tag.generation == 2'd3) ? 2'd1 : tag.generation + 2'd1;
    next.index = tag.index + 1'b1;
    return next;
  endfunction

  // The egress registers the offer, and its allocation arrives one cycle after the grant,
  // together with the take of its reservation. The grant was made on the offer of two cycles
  // before, in the form for the allocations that arrived since.
  task automatic tracker_step();
    logic [NUM_PORTS-1:0] avail_next;
    kntb_trk_tag_t free_next;
    take_expect_valid = 1'b0;
    take_expect_cells = 0;
    free_next = trk_egr_free_tag;
    if (egr_trk_alloc_valid) begin
      int key;
      int index;
      int source;
      tb_sub_t subs[$];
      source = int'(egr_trk_alloc_entry.source);
      key = id_of(source, int'(egr_trk_alloc_entry.requester_id[13:0]));
      if (!by_id.exists(key)) begin
        fail("tracker allocation for an unknown read");
        return;
      end
      cut_read(by_id[key].desc, subs);
      index = alloc_sub.exists(key) ? alloc_sub[key] : 0;
      if (index == 0) first_entry[key] = int'(trk_egr_free_tag.index);
      if (chain_open[source] != 0 && chain_open[source] != key)
        fail($sformatf("source %0d allocated for another read inside a split read", source));
      chain_open[source] = subs[index].chain_last ? 0 : key;
      if (subs[index].chain_last) alloc_sub.delete(key);
      else alloc_sub[key] = index + 1;
      take_expect_valid = subs[index].reserve_cells != 0;
      take_expect_cells = subs[index].reserve_cells;
      if (!offer_before[int'(alloc_last) + int'(alloc_before)][egr_trk_alloc_entry.source])
        fail("tracker allocation without an available entry at its grant");
      alloc_by_tag[int'(ctl_egr_port_cfg_next.tag10_enable ? trk_egr_free_tag :
                        TAG_W'(trk_egr_free_tag.index))] = egr_trk_alloc_entry;
      free_next = tag_after(trk_egr_free_tag);
    end
    if (egr_cbuf_split_take_valid != take_expect_valid ||
        (take_expect_valid && int'(egr_cbuf_split_take_cells) != take_expect_cells))
      fail($sformatf("took %0d reserved cells with an allocation, want %0d",
                     egr_cbuf_split_take_valid ? int'(egr_cbuf_split_take_cells) : 0,
                     take_expect_valid ? take_expect_cells : 0));
    if (egr_cbuf_split_take_valid) begin
      if (int'(egr_cbuf_split_take_cells) > int'(cbuf_egr_split_room))
        fail("reservation taken beyond the room of the pool");
      pool_room -= int'(egr_cbuf_split_take_cells);
      pool_takes++;
    end
    offer_before = offer_last;
    offer_last = {trk_egr_avail_third, trk_egr_avail_second, trk_egr_avail};
    alloc_before = alloc_last;
    alloc_last = egr_trk_alloc_valid;
    trk_egr_free_tag <= free_next;
    trk_egr_second_tag <= tag_after(free_next);
    trk_egr_third_tag <= tag_after(tag_after(free_next));
    for (int q = 0; q < NUM_PORTS; q++) avail_next[q] = ($urandom_range(0, 99) < avail_percent);
    // the later forms are stricter, and drop in every third and every fifth cycle of a source
    // while the first one is below 100%
    for (int q = 0; q < NUM_PORTS; q++) begin
      trk_egr_avail_second[q] <= avail_next[q] && (avail_percent >= 100 || (cycle + q) % 3 != 0);
      trk_egr_avail_third[q] <= avail_next[q] &&
          (avail_percent >= 100 || ((cycle + q) % 3 != 0 && (cycle + q) % 5 != 0));
    end
    trk_egr_avail <= avail_next;

    // the tracker gives reservations back as sub-requests finish
    if (pool_room < pool_cells && $urandom_range(0, 7) == 0)
      pool_room += $urandom_range(1, pool_cells - pool_room);
    if (pool_room < 8) pool_short_cycles++;
    cbuf_egr_split_room <= CELL_CNT_W'(pool_room);
  endtask

  // controller: credits come back some cycles after each tlp
  // From a link reset to the first cycle after it ends the increments are driven but not counted,
  // because the bridge must ignore them, and the first increment that counts again is never zero.
  task automatic controller_step();
    logic hold_now;
    hold_now = !ctl_ntb_link_up_next || ctl_ntb_hot_reset_next;
    if (hold_now && !link_hold_driven) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        credit_given_hdr[c]  = credit_used_hdr[c];
        credit_given_data[c] = credit_used_data[c];
      end
    end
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
      if ($urandom_range(0, 3) != 0 || credit_hold[c]) begin
        hdr_inc  = 0;
        data_inc = 0;
      end
      if (credit_trickle[c] != 0) begin
        hdr_inc  = (cycle % credit_trickle[c] == 0) ? 1 : 0;
        data_inc = 0;
      end
      if (credit_extra_hdr[c] != 0) begin
        hdr_inc = hdr_inc + 1;
        credit_extra_hdr[c]--;
      end
      if (hold_now || link_hold_driven) begin
        hdr_inc  = 3;
        data_inc = 8;
      end else begin
        if (link_probe_due) begin
          if (hdr_inc == 0) hdr_inc = 1;
          if (data_inc == 0) data_inc = 1;
        end
        credit_given_hdr[c] += hdr_inc;
        credit_given_data[c] += data_inc;
      end
      ctl_ntb_tx_credit[c].hdr  <= HDR_CREDIT_INC_W'(hdr_inc);
      ctl_ntb_tx_credit[c].data <= DATA_CREDIT_INC_W'(data_inc);
    end
    link_probe_due = link_hold_driven && !hold_now;
    link_hold_driven = hold_now;
    ctl_ntb_tx_ready <= ($urandom_range(0, 99) < ready_percent);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // pieces toward the data side, then the transmit port
      // the rest of a purged head is read by the data side and never sent
      piece_discard = u_dut.u_output.u_stop.discard_q[u_dut.u_output.u_stop.take_ptr_q];
      if (u_dut.u_output.piece_taken && piece_discard) discards_taken++;
      if (u_dut.u_output.piece_taken && !piece_discard) begin
        check_issue(u_dut.u_output.issue_piece);
        pieces_taken++;
      end
      if (ntb_ctl_tx_valid && ctl_ntb_tx_ready) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (ntb_ctl_tx_sop[slot] && tlp_class(ntb_ctl_tx_hdr[slot].tlp_type) == CLS_NP)
            last_np_beat = cycle;
          if (ntb_ctl_tx_sop[slot]) check_header(ntb_ctl_tx_hdr[slot]);
          if (ntb_ctl_tx_sop[slot] && ntb_ctl_tx_hdr[slot].tlp_type == TLP_CPLD &&
              ntb_ctl_tx_hdr[slot].requester_id[15:14] == 2'(PORT))
            internal_reads_sent++;
          if (ntb_ctl_tx_sop[slot] && ntb_ctl_tx_hdr[slot].tlp_type == TLP_MWR &&
              ntb_ctl_tx_hdr[slot].addr[63:56] == 8'(PORT))
            internal_writes_sent++;
          if (ntb_ctl_tx_sop[slot] && ctn_egr_fenced) begin
            fenced_starts++;
            if (cycle > fence_cycle + FENCE_STOP_CYCLES)
              fail($sformatf("tlp started %0d cycles after the fence", cycle - fence_cycle));
          end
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
          if (!ret.empty) desc_given_cycle[q][ret.idx] = cycle;
          cbuf_egr_desc_valid[q] <= 1'b1;
          cbuf_egr_desc_empty[q] <= ret.empty;
          cbuf_egr_desc_class[q] <= ret.tlp_class;
          cbuf_egr_desc_idx[q] <= ret.empty ? kntb_desc_idx_t'($urandom) : ret.idx;
          cbuf_egr_desc[q] <= ret.empty ? kntb_desc_t'({8{$urandom}}) : ret.desc;
        end
        for (int i = 0; i < desc_pipe[q].size(); i++)
        if (desc_pipe[q][i].delay > 0) desc_pipe[q][i].delay--;

        cbuf_egr_pop_credit[q] <= 1'b0;
        if (pop_queue[q].size() > 0 && desc_gnt_allow[q] && !pop_block[q]) begin
          tb_return_t ret;
          ret.tlp_class = pop_queue[q].pop_front();
          ret.empty = voq[q][ret.tlp_class].size() == 0;
          ret.desc = '0;
          ret.idx = '0;
          if (ret.empty) begin
            empty_answers++;
            pop_empties[q][ret.tlp_class]++;
          end else begin
            ret.desc = voq[q][ret.tlp_class].pop_front();
            ret.idx = voq_idx[q][ret.tlp_class].pop_front();
            idx_busy[q][ret.idx] = 1'b1;
          end
          ret.delay = DESC_LATENCY - 1 + $urandom_range(0, 1);
          if (desc_steady) ret.delay = DESC_LATENCY;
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
          pop_requests[q][egr_cbuf_pop_class[q]]++;
        end
        for (int c = 0; c < NUM_CLASSES; c++)
        cbuf_egr_voq_nonempty[q][c] <= voq[q][c].size() > 0;

        // A partial free gives back the cells of a held completion before the cell of its
        // tail, which starts on the last boundary of the requester inside the completion.
        if (egr_cbuf_free_valid[q] && egr_cbuf_free_lead[q] != '0) begin
          int serial;
          int tail_start;
          int want;
          serial = join_idx_owner[q][egr_cbuf_free_idx[q]];
          if (egr_cbuf_free_answer[q] || egr_cbuf_free_cells[q])
            fail("partial free with answer or cells");
          if (!idx_busy[q][egr_cbuf_free_idx[q]] || serial < 0 || join_cpl[serial].freed_cycle >= 0)
            fail($sformatf("partial free of descriptor %0d of source %0d, which keeps no tail",
                           egr_cbuf_free_idx[q], q));
          tail_start = (join_cpl[serial].addr + join_cpl[serial].dws * 4) & ~(rcb_bytes() - 1);
          want = (tail_start > join_cpl[serial].addr) ?
              (tail_start - join_cpl[serial].addr) / 64 : 0;
          if (join_cpl[serial].lead != 0 || int'(egr_cbuf_free_lead[q]) != want)
            fail($sformatf("partial free of %0d cells of descriptor %0d of source %0d, expected %0d",
                           egr_cbuf_free_lead[q], egr_cbuf_free_idx[q], q, want));
          for (int c = 0; c < int'(egr_cbuf_free_lead[q]); c++) begin
            if (cell_live[q][join_cpl[serial].cells[c]] == 0)
              fail($sformatf("cell %0d of source %0d freed twice", join_cpl[serial].cells[c], q));
            else cell_live[q][join_cpl[serial].cells[c]]--;
          end
          join_cpl[serial].lead = int'(egr_cbuf_free_lead[q]);
          partial_frees++;
        end else if (egr_cbuf_free_valid[q]) begin
          if (egr_cbuf_free_answer[q] &&
              !(answer_allowed && idx_class[q][egr_cbuf_free_idx[q]] == CLS_NP))
            fail("descriptor answered instead of freed");
          if (!egr_cbuf_free_answer[q] && answer_allowed &&
              idx_class[q][egr_cbuf_free_idx[q]] == CLS_NP)
            fail("read purged toward the own port freed without an answer");
          if (!idx_busy[q][egr_cbuf_free_idx[q]])
            fail($sformatf("descriptor %0d of source %0d freed twice", egr_cbuf_free_idx[q], q));
          // a dropped head freed with its cells, none of which may have been read yet
          if (egr_cbuf_free_cells[q] && join_idx_owner[q][egr_cbuf_free_idx[q]] < 0) begin
            if (egr_cbuf_free_answer[q]) fail("descriptor freed with its cells and answered");
            foreach (idx_cells[q][egr_cbuf_free_idx[q]][i]) begin
              if (cell_live[q][idx_cells[q][egr_cbuf_free_idx[q]][i]] == 0)
                fail($sformatf("descriptor %0d of source %0d freed with a cell already read",
                               egr_cbuf_free_idx[q], q));
              else cell_live[q][idx_cells[q][egr_cbuf_free_idx[q]][i]]--;
            end
          end
          idx_freed_cells[q][egr_cbuf_free_idx[q]] = egr_cbuf_free_cells[q];
          idx_busy[q][egr_cbuf_free_idx[q]] = 1'b0;
          free_idx[q].push_back(egr_cbuf_free_idx[q]);
          if (join_idx_owner[q][egr_cbuf_free_idx[q]] >= 0)
            join_cpl[join_idx_owner[q][egr_cbuf_free_idx[q]]].freed_cycle = cycle;
          // a held tail freed with its cells releases every cell it kept
          if (egr_cbuf_free_cells[q] && join_idx_owner[q][egr_cbuf_free_idx[q]] >= 0) begin
            int serial;
            serial = join_idx_owner[q][egr_cbuf_free_idx[q]];
            for (int c = join_cpl[serial].lead; c < (join_cpl[serial].dws + 15) / 16; c++) begin
              if (cell_live[q][join_cpl[serial].cells[c]] == 0)
                fail($sformatf("cell %0d of source %0d freed twice", join_cpl[serial].cells[c], q));
              else cell_live[q][join_cpl[serial].cells[c]]--;
            end
          end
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
          // a read without keep frees its cell in the buffer
          if (cell_live[q][ret.ptr] == 0)
            fail($sformatf("cell %0d of source %0d read after it was freed", ret.ptr, q));
          else if (!ret.keep) cell_live[q][ret.ptr]--;
          ret.delay = CELL_LATENCY - 1;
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
          ret.keep = egr_cbuf_rd_keep[q];
          ret.delay = 0;
          read_queue[q].push_back(ret);
        end
      end

      // stale drop of one cycle on the first drained late write of source 2
      if (stale_pulse_cycle >= 0 && cycle == stale_pulse_cycle + 1) ctn_egr_stale_drop_next[2] = 1'b0;
      if (stale_pulse_cycle >= 0 && cycle == stale_pulse_cycle + 3)
        stale_met_drain = egr_cbuf_free_valid[2] && idx_class[2][egr_cbuf_free_idx[2]] == CLS_P;
      if (stale_on_drain && egr_cbuf_free_valid[2] && idx_class[2][egr_cbuf_free_idx[2]] == CLS_P) begin
        stale_on_drain = 1'b0;
        stale_pulse_cycle = cycle;
        ctn_egr_stale_drop_next[2] = 1'b1;
      end

      // statistics and the stall flag
      if (egr_stats_valid) begin
        stats_pieces++;
        stats_bytes[egr_stats_source] += longint'(egr_stats_bytes);
      end
      for (int q = 0; q < NUM_PORTS; q++) if (egr_stats_stall[q]) stats_stall_cycles[q]++;
      if (ctn_egr_fenced && cycle > fence_cycle + 2 && u_dut.grant_valid)
        fail("piece granted while the port is fenced");
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (egr_ctn_purge_done[q]) begin
          purge_dones++;
          port_dones[q]++;
        end
        if (egr_regs_stale_drop[q]) stale_drops[q]++;
      end
      if (egr_ctn_stall && !stall_expected)
        fail("stall flag raised while the destination returned credits");

      // internal source
      if (egr_local_pop) begin
        if (internal_queue.size() == 0) begin
          fail("internal source popped while empty");
        end else begin
          void'(internal_queue.pop_front());
          void'(internal_stand_in.pop_front());
        end
        if (local_egr_read) internal_reads_popped++;
      end
      internal_reads_stopped += $countones(egr_regs_read_drop);

      // every internal completion with data stands for a register read here
      local_egr_valid <= internal_queue.size() > 0 && !internal_hold;
      local_egr_read <= internal_queue.size() > 0 && internal_queue[0].hdr.tlp_type == TLP_CPLD;
      local_egr_stand_in <= internal_queue.size() > 0 && internal_stand_in[0];
      if (internal_queue.size() > 0) local_egr_tlp <= internal_queue[0];

      if (egr_msix_pop) begin
        if (msix_queue.size() == 0) fail("msi-x queue popped while empty");
        else void'(msix_queue.pop_front());
        internal_writes_popped++;
      end
      internal_writes_stopped += $countones(egr_regs_msix_drop);
      msix_egr_valid <= msix_queue.size() > 0 && !msix_hold;
      if (msix_queue.size() > 0) msix_egr_tlp <= msix_queue[0];

      for (int q = 0; q < NUM_PORTS; q++) begin
        desc_gnt_allow[q] <= ($urandom_range(0, 99) < gnt_percent);
        cell_gnt_allow[q] <= ($urandom_range(0, 99) < cell_gnt_percent);
      end
      tracker_step();
      controller_step();
    end

    egr_ctn_stall_seen = egr_ctn_stall;
    egr_ctn_marks_held_seen = egr_ctn_marks_held;

    // phase stimulus
    if (ctn_egr_fenced_next && !ctn_egr_fenced) begin
      fence_cycle = cycle;
      fence_queued = pieces_taken - pieces_sent;
      fenced_starts = 0;
    end
    rst_n <= rst_n_next;
    ctl_egr_port_cfg <= ctl_egr_port_cfg_next;
    regs_egr_cfg <= regs_egr_cfg_next;
    ing_egr_posted_enq_seq <= ing_egr_posted_enq_seq_next;
    ing_egr_contain_epoch <= ing_egr_contain_epoch_next;
    cbuf_egr_purged_posted <= cbuf_egr_purged_posted_next;
    ctn_egr_fenced <= ctn_egr_fenced_next;
    ctl_ntb_link_up <= ctl_ntb_link_up_next;
    ctl_ntb_hot_reset <= ctl_ntb_hot_reset_next;
    ctn_egr_unavail <= ctn_egr_unavail_next;
    ctn_egr_purge <= ctn_egr_purge_next;
    ctn_egr_purge_fence <= ctn_egr_purge_fence_next;
    ctn_egr_stale_drop <= ctn_egr_stale_drop_next;
    trk_egr_cancel_valid <= trk_egr_cancel_valid_next;
    trk_egr_cancel_source <= trk_egr_cancel_source_next;
    trk_egr_cancel_index <= trk_egr_cancel_index_next;
    -> cycle_done;
  end

  task automatic wait_drain(input int limit);
    int start;
    start = cycle;
    while (outstanding > 0 && cycle - start < limit) @(cycle_done);
    if (outstanding > 0) fail($sformatf("%0d tlps never sent", outstanding));
  endtask

  task automatic keep_backlog(input int source, input int bytes, input int depth);
    while (voq[source][CLS_P].size() < depth && free_idx[source].size() > 8)
      enqueue(source, CLS_P, bytes / 4, 1'b0);
  endtask

  task automatic mixed_phase(input int read_max_dws);
    for (int n = 0; n < MIXED_PER_SOURCE; n++) begin
      for (int q = 1; q < NUM_PORTS; q++) begin
        int pick;
        pick = $urandom_range(0, 9);
        while (free_idx[q].size() < 16) @(cycle_done);
        if (pick < 5) enqueue(q, CLS_P, $urandom_range(1, 128), 1'b0);
        else if (pick < 7)
          enqueue(q, CLS_NP, ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, read_max_dws),
                  1'b0);
        else enqueue(q, CLS_CPL, $urandom_range(1, 128), pick == 9);
      end
      if (n % (MIXED_PER_SOURCE / MIXED_INTERNAL) == 0) enqueue_internal($urandom_range(0, 1));
      repeat ($urandom_range(0, 6)) @(cycle_done);
    end
    wait_drain(TIMEOUT_CYCLES);
  endtask

  // statistics outputs against the pieces seen at the transmit port
  task automatic check_stats();
    repeat (4) @(cycle_done);
    if (stats_pieces != pieces_sent)
      fail($sformatf("statistics counted %0d pieces, %0d were sent", stats_pieces, pieces_sent));
    for (int q = 0; q < NUM_PORTS; q++)
    if (stats_bytes[q] != model_bytes[q])
      fail($sformatf("statistics counted %0d bytes of source %0d, %0d were sent", stats_bytes[q], q,
                     model_bytes[q]));
  endtask

  // Two reads can share a beat, which lowers the score once, so the flag
  // is cleared by a long run of reads that find credits.
  task automatic drain_score();
    for (int n = 0; n < 128; n++) enqueue(1, CLS_NP, 1, 1'b0);
    wait_drain(20000);
    repeat (8) @(cycle_done);
  endtask

  // A read that waits for tags never raises the stall flag. A read held by
  // withheld non-posted credits raises it after the threshold, posted writes
  // keep flowing meanwhile, and the flag falls once the reads have left. A
  // trickle of credits raises it as well.
  task automatic stall_phases();
    int start;
    int rise;
    int writes_before;
    localparam int unsigned THRESHOLD = 200;
    localparam int TRICKLE_PERIOD = 50;

    credit_limit_hdr = 32;
    credit_limit_data = 512;
    gnt_percent = 100;
    ready_percent = 100;
    cell_gnt_percent = 100;
    regs_egr_cfg_next.port[PORT].stall_threshold = 16'(THRESHOLD);
    regs_egr_cfg_next.port[PORT].bucket_rate = '0;
    pool_cells = 64;
    pool_room = 64;

    avail_percent = 0;
    repeat (4) @(cycle_done);
    for (int n = 0; n < 8; n++) enqueue(1, CLS_NP, 1, 1'b0);
    repeat (4 * THRESHOLD) @(cycle_done);
    avail_percent = 100;
    wait_drain(20000);

    credit_hold[CLS_NP] = 1'b1;
    stall_expected = 1'b1;
    start = stats_stall_cycles[1];
    for (int n = 0; n < 40; n++) enqueue(1, CLS_NP, 1, 1'b0);
    writes_before = writes_sent[2];
    for (int n = 0; n < 20; n++) enqueue(2, CLS_P, 64, 1'b0);
    rise = 0;
    for (int n = 0; n < 20 * THRESHOLD && rise == 0; n++) begin
      @(cycle_done);
      if (egr_ctn_stall_seen) rise = cycle;
    end
    if (rise == 0) fail("stall flag never raised while non-posted credits were withheld");
    $display("stall flag raised %0d cycles after the last read left", rise - last_np_beat);
    if (rise - last_np_beat < int'(THRESHOLD) - 16 || rise - last_np_beat > int'(THRESHOLD) + 16)
      fail($sformatf("stall flag raised %0d cycles after the last read, threshold %0d",
                     rise - last_np_beat, THRESHOLD));
    if (writes_sent[2] - writes_before != 20)
      fail("posted writes were held behind reads without credits");
    if (stats_stall_cycles[1] - start < int'(THRESHOLD))
      fail("credit stall of source 1 not reported to the statistics");

    credit_hold[CLS_NP] = 1'b0;
    wait_drain(20000);
    drain_score();
    if (egr_ctn_stall_seen) fail("stall flag still raised after reads left with credits");

    // one header credit every 50 cycles: 49 held cycles against one beat of
    // weight 8 per credit, so the score still passes the threshold
    credit_trickle[CLS_NP] = TRICKLE_PERIOD;
    for (int n = 0; n < 40; n++) enqueue(1, CLS_NP, 1, 1'b0);
    start = cycle;
    rise = 0;
    for (int n = 0; n < 20 * THRESHOLD && rise == 0; n++) begin
      @(cycle_done);
      if (egr_ctn_stall_seen) rise = cycle;
    end
    $display("stall flag raised %0d cycles into a trickle of credits", rise - start);
    if (rise == 0 || rise - start < int'(THRESHOLD) ||
        rise - start > int'(THRESHOLD) * TRICKLE_PERIOD / (TRICKLE_PERIOD - 9) + 2 * TRICKLE_PERIOD)
      fail("stall flag not raised in time by a trickle of credits");
    credit_trickle[CLS_NP] = 0;
    wait_drain(20000);
    drain_score();
    if (egr_ctn_stall_seen) fail("stall flag still raised after reads left with credits");
    stall_expected = 1'b0;
    regs_egr_cfg_next.port[PORT].stall_threshold = 16'd4096;
  endtask

  // once traffic has drained, every cell of the peer buffers has been freed
  task automatic check_cells_free(input string what);
    for (int q = 0; q < NUM_PORTS; q++) begin
      int live;
      live = 0;
      for (int c = 0; c < NUM_CELLS; c++) if (cell_live[q][c] != 0) live++;
      if (live != 0) fail($sformatf("%0d cells of source %0d still held after %s", live, q, what));
    end
  endtask

  // Posted writes purged from a source buffer count as retired, so a read and
  // a completion stamped behind them leave without them.
  task automatic purge_phase();
    int purged;
    pop_block[3] = 1'b1;
    repeat (8) @(cycle_done);
    for (int n = 0; n < 5; n++) enqueue(3, CLS_P, 16, 1'b0);
    enqueue(3, CLS_NP, 8, 1'b0);
    enqueue(3, CLS_CPL, 4, 1'b0);
    purged = 0;
    while (voq[3][CLS_P].size() > 0) begin
      kntb_desc_t desc;
      @(cycle_done);
      desc = voq[3][CLS_P].pop_front();
      // the walk of the source buffer frees the cells with the descriptor
      foreach (idx_cells[3][voq_idx[3][CLS_P][0]][c])
      cell_live[3][idx_cells[3][voq_idx[3][CLS_P][0]][c]]--;
      idx_cells[3][voq_idx[3][CLS_P][0]].delete();
      free_idx[3].push_back(voq_idx[3][CLS_P].pop_front());
      by_id.delete(id_of(3, int'(desc.addr[55:40])));
      outstanding--;
      writes_sent[3]++;
      purged++;
      cbuf_egr_purged_posted_next[3] = 1'b1;
      @(cycle_done);
      cbuf_egr_purged_posted_next[3] = 1'b0;
    end
    purged_writes += purged;
    pop_block[3] = 1'b0;
    wait_drain(2000);
  endtask

  // A fenced port grants nothing after the fence, and resumes on release.
  // Source 2 rings with three writes of 512 bytes queued that its token bucket paces, so the
  // interrupt write waits for them. A stand-in CA for peer 3 queued after the write must pass it,
  // and a register-read completion queued after both must still wait for it.
  task automatic stand_in_interrupt_phase();
    logic [TB_RATE_W-1:0] rate_saved;
    logic [TB_DEPTH_W-1:0] depth_saved;
    int msix_sent_before;
    int serial;
    int start;

    wait_drain(20000);
    rate_saved = regs_egr_cfg_next.port[PORT].bucket_rate[2];
    depth_saved = regs_egr_cfg_next.port[PORT].bucket_depth[2];
    regs_egr_cfg_next.port[PORT].bucket_rate[2] = TB_RATE_W'(1);
    regs_egr_cfg_next.port[PORT].bucket_depth[2] = TB_DEPTH_W'(512);
    repeat (8) @(cycle_done);
    for (int n = 0; n < 3; n++) enqueue(2, CLS_P, 128, 1'b0);
    repeat (4) @(cycle_done);
    msix_sent_before = writes_sent[PORT];
    enqueue_internal(1'b1);
    repeat (2) @(cycle_done);
    enqueue_stand_in(3, serial);
    enqueue_internal(1'b0);
    start = cycle;
    while (by_id.exists(id_of(PORT, serial)) && cycle - start < 1000) @(cycle_done);
    $display("stand-in completer abort: %0d cycles in the queue, %0d of 3 writes of source 2 sent, interrupt write %0s",
             cycle - start, writes_sent[2] - (writes_enqueued[2] - 3),
             writes_sent[PORT] == msix_sent_before ? "waiting" : "sent");
    if (by_id.exists(id_of(PORT, serial)))
      fail("a stand-in completer abort waited behind an interrupt write");
    if (writes_sent[PORT] != msix_sent_before)
      fail("the interrupt write did not wait for the writes of source 2");
    regs_egr_cfg_next.port[PORT].bucket_rate[2] = rate_saved;
    regs_egr_cfg_next.port[PORT].bucket_depth[2] = depth_saved;
    wait_drain(20000);
  endtask

  // The port is fenced with pieces granted and waiting in the data side.
  // Nothing may start after the first few cycles of the fence, and the
  // pieces still queued are never sent. The testbench's model does not
  // follow them, so this runs last.
  task automatic fence_phase();
    int queued;
    int cell_gnt_saved;
    // Cell reads stop while six one-dw peer tlps and then the held register-read completions and interrupt writes
    // are granted, so the internal tlps wait behind peer pieces. The rest of the traffic is queued and the data
    // side moves again just before the fence.
    cell_gnt_saved = cell_gnt_percent;
    cell_gnt_percent = 0;
    internal_hold = 1'b1;
    msix_hold = 1'b1;
    for (int n = 0; n < 4; n++) enqueue_internal(1'b0);
    for (int n = 0; n < 4; n++) enqueue_internal(1'b1);
    for (int q = 1; q < NUM_PORTS; q++) begin
      enqueue(q, CLS_P, 1, 1'b0);
      enqueue(q, CLS_NP, 1, 1'b0);
    end
    repeat (10) @(cycle_done);
    internal_hold = 1'b0;
    msix_hold = 1'b0;
    repeat (30) @(cycle_done);
    for (int q = 1; q < NUM_PORTS; q++) begin
      for (int n = 0; n < 11; n++) begin
        enqueue(q, CLS_P, $urandom_range(1, 128), 1'b0);
        enqueue(q, CLS_NP, $urandom_range(1, 256), 1'b0);
      end
    end
    cell_gnt_percent = cell_gnt_saved;
    repeat (FENCE_LEAD_CYCLES) @(cycle_done);
    ctn_egr_fenced_next = 1'b1;
    repeat (300) @(cycle_done);
    queued = fence_queued;
    $display("fenced with %0d pieces in the data side, %0d tlps started after the fence", queued,
             fenced_starts);
    if (queued < 2) fail("the data side held no pieces at the fence");
    if (pieces_taken - pieces_sent < queued - 2) fail("queued pieces were sent after the fence");

    // every register-read completion and interrupt write granted before the fence is sent or reported dropped, once
    $display("register-read completions: %0d granted, %0d sent, %0d dropped at the stop", internal_reads_popped,
             internal_reads_sent, internal_reads_stopped);
    $display("interrupt writes: %0d granted, %0d sent, %0d dropped at the stop", internal_writes_popped,
             internal_writes_sent, internal_writes_stopped);
    if (internal_reads_popped != internal_reads_sent + internal_reads_stopped)
      fail("a granted register-read completion was neither sent nor reported dropped");
    if (internal_writes_popped != internal_writes_sent + internal_writes_stopped)
      fail("a granted interrupt write was neither sent nor reported dropped");
    if (internal_reads_stopped == 0) fail("no register-read completion was waiting at the fence");
    if (internal_writes_stopped == 0) fail("no interrupt write was waiting at the fence");
  endtask

  // Posted writes of source 1 are granted while their cell reads are held, so that they still
  // wait in the data side when the port is fenced, and each is removed at the transmit port. The
  // controller never saw them, so once the fence ends the bridge must still hold every credit
  // that the controller counts as given and not used. With credits withheld it sends exactly that
  // many one-dw writes.
  task automatic fence_credit_phase();
    int removed[$];
    int held;
    int sent_before;
    int sent;
    int cell_gnt_saved;
    stall_expected = 1'b1;
    wait_drain(20000);
    repeat (64) @(cycle_done);

    cell_gnt_saved = cell_gnt_percent;
    cell_gnt_percent = 0;
    for (int n = 0; n < 6; n++) begin
      removed.push_back(id_of(1, serial_next));
      enqueue(1, CLS_P, 16, 1'b0);
    end
    repeat (40) @(cycle_done);
    ctn_egr_fenced_next = 1'b1;
    repeat (FENCE_LEAD_CYCLES) @(cycle_done);
    cell_gnt_percent = cell_gnt_saved;
    repeat (300) @(cycle_done);
    foreach (removed[i]) begin
      if (!by_id.exists(removed[i])) fail("write sent although its cells were held until the fence");
      else if (idx_busy[1][by_id[removed[i]].idx]) fail("write removed at the fence not freed");
      by_id.delete(removed[i]);
      outstanding--;
      writes_sent[1]++;
    end
    ctn_egr_fenced_next = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    repeat (10) @(cycle_done);

    held = credit_given_hdr[CLS_P] - credit_used_hdr[CLS_P];
    if (credit_given_data[CLS_P] - credit_used_data[CLS_P] < held)
      held = credit_given_data[CLS_P] - credit_used_data[CLS_P];
    sent_before = writes_sent[2];
    for (int n = 0; n < held + 4; n++) enqueue(2, CLS_P, 1, 1'b0);
    repeat (600) @(cycle_done);
    sent = writes_sent[2] - sent_before;
    $display("after the fence: %0d one-dw writes sent on %0d credits held", sent, held);
    if (sent != held)
      fail($sformatf("bridge sent %0d writes after the fence on the %0d credits it holds", sent, held));
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // Posted writes of source 1 are granted while their cell reads are held, so that they still
  // wait in the data side at a link down or hot reset, and each is removed at the transmit port
  // once the port is fenced. The event restarts the flow control, so the bridge must then hold
  // exactly the credits granted after the event has ended, none of those it held before, none of
  // the removed writes and none of the increments driven from the event to the first cycle after
  // it. The hot reset ends before the writes are removed, so only the removal decides there. With
  // credits withheld the bridge sends exactly that many one-dw writes.
  task automatic link_reset_phase(input logic hot_reset);
    int removed[$];
    int held;
    int sent_before;
    int sent;
    int cell_gnt_saved;
    stall_expected = 1'b1;
    wait_drain(20000);
    repeat (64) @(cycle_done);

    cell_gnt_saved = cell_gnt_percent;
    cell_gnt_percent = 0;
    for (int n = 0; n < 6; n++) begin
      removed.push_back(id_of(1, serial_next));
      enqueue(1, CLS_P, 16, 1'b0);
    end
    repeat (40) @(cycle_done);

    // event, then the fence the containment unit raises a few cycles later
    if (hot_reset) ctl_ntb_hot_reset_next = 1'b1;
    else ctl_ntb_link_up_next = 1'b0;
    repeat (3) @(cycle_done);
    ctn_egr_fenced_next = 1'b1;
    if (hot_reset) begin
      repeat (LINK_HOT_RESET_CYCLES) @(cycle_done);
      ctl_ntb_hot_reset_next = 1'b0;
      repeat (40) @(cycle_done);
    end else begin
      repeat (FENCE_LEAD_CYCLES) @(cycle_done);
    end
    cell_gnt_percent = cell_gnt_saved;
    repeat (300) @(cycle_done);
    foreach (removed[i]) begin
      if (!by_id.exists(removed[i])) fail("write sent although its cells were held until the fence");
      else if (idx_busy[1][by_id[removed[i]].idx]) fail("write removed at the fence not freed");
      by_id.delete(removed[i]);
      outstanding--;
      writes_sent[1]++;
    end

    // the link comes up, the controller grants its credits again and the port is released
    ctl_ntb_link_up_next = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    repeat (40) @(cycle_done);
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    repeat (4) @(cycle_done);
    ctn_egr_fenced_next = 1'b0;
    repeat (10) @(cycle_done);

    held = credit_given_hdr[CLS_P] - credit_used_hdr[CLS_P];
    if (credit_given_data[CLS_P] - credit_used_data[CLS_P] < held)
      held = credit_given_data[CLS_P] - credit_used_data[CLS_P];
    sent_before = writes_sent[2];
    for (int n = 0; n < held + 4; n++) enqueue(2, CLS_P, 1, 1'b0);
    repeat (600) @(cycle_done);
    sent = writes_sent[2] - sent_before;
    $display("after the %s: %0d one-dw writes sent on %0d credits granted since",
             hot_reset ? "hot reset" : "link down", sent, held);
    if (sent != held)
      fail($sformatf("bridge sent %0d writes after the link reset on the %0d credits granted since",
                     sent, held));
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // The buffer walk as the model sees it. Queued tlps of the source and class
  // are freed there, and every freed posted write is reported retired.
  task automatic walk_queue(input int source, input kntb_class_e cls);
    while (voq[source][cls].size() > 0) begin
      kntb_desc_t desc;
      desc = voq[source][cls].pop_front();
      // the walk frees the cells with the descriptor
      foreach (idx_cells[source][voq_idx[source][cls][0]][c])
      cell_live[source][idx_cells[source][voq_idx[source][cls][0]][c]]--;
      idx_cells[source][voq_idx[source][cls][0]].delete();
      free_idx[source].push_back(voq_idx[source][cls].pop_front());
      by_id.delete(id_of(source, int'(desc.addr[55:40])));
      outstanding--;
      if (cls == CLS_P) begin
        writes_sent[source]++;
        @(cycle_done);
        cbuf_egr_purged_posted_next[source] = 1'b1;
        @(cycle_done);
        cbuf_egr_purged_posted_next[source] = 1'b0;
      end
    end
  endtask

  task automatic pulse_purge(input int port, input logic fence);
    if (fence) peer_fenced[port] = 1'b1;
    ctn_egr_unavail_next[port] = 1'b1;
    repeat (16) @(cycle_done);
    ctn_egr_purge_next[port] = 1'b1;
    ctn_egr_purge_fence_next[port] = fence;
    @(cycle_done);
    ctn_egr_purge_next = '0;
  endtask

  // the ingress of a peer starts a new epoch when it is released from a fence
  task automatic release_peer(input int port);
    if (ctn_egr_unavail_next[port] && peer_fenced[port])
      ing_egr_contain_epoch_next[port] = !ing_egr_contain_epoch_next[port];
    ctn_egr_unavail_next[port] = 1'b0;
    peer_fenced[port] = 1'b0;
  endtask

  task automatic wait_purge_done(input int dones_before);
    int start;
    start = cycle;
    while (purge_dones == dones_before && cycle - start < 1000) @(cycle_done);
    repeat (40) @(cycle_done);
    if (purge_dones != dones_before + 1)
      fail($sformatf("purge answered by %0d done pulses", purge_dones - dones_before));
  endtask

  // Heads the egress held at the purge. Each must have been freed and none
  // sent, and a freed posted write counts as sent for the ordering model.
  task automatic settle_purged(input logic [NUM_PORTS-1:0] sources, input logic every_class,
                               output int freed);
    int keys[$];
    freed = 0;
    foreach (by_id[key]) begin
      if (!by_id[key].internal && sources[by_id[key].source] &&
          (every_class || by_id[key].tlp_class != CLS_CPL))
        keys.push_back(key);
    end
    foreach (keys[i]) begin
      tb_tlp_t tlp;
      tlp = by_id[keys[i]];
      if (idx_busy[tlp.source][tlp.idx])
        fail($sformatf("purged head %0d of source %0d not freed", tlp.serial, tlp.source));
      else if (tlp_has_data(tlp.desc.tlp_type) && !write_piece.exists(keys[i]) &&
               !cpl_piece.exists(keys[i]) && !idx_freed_cells[tlp.source][tlp.idx])
        fail($sformatf("purged head %0d of source %0d freed without its cells", tlp.serial,
                       tlp.source));
      else if (idx_freed_cells[tlp.source][tlp.idx]) cells_reclaimed++;
      by_id.delete(keys[i]);
      outstanding--;
      if (tlp.tlp_class == CLS_P) writes_sent[tlp.source]++;
      freed++;
    end
  endtask

  // A fence purge of a peer frees its prefetched posted writes and reads and
  // keeps its completions. The other sources are not touched.
  task automatic contain_peer_phase();
    int freed;
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    enqueue(3, CLS_CPL, 4, 1'b0);
    for (int n = 0; n < 40; n++) begin
      enqueue(1, CLS_P, 16, 1'b0);
      enqueue(1, CLS_NP, 8, 1'b0);
      enqueue(2, CLS_CPL, 8, 1'b1);
    end
    repeat (300) @(cycle_done);
    for (int n = 0; n < 8; n++) begin
      enqueue(3, CLS_P, 16, 1'b0);
      enqueue(3, CLS_NP, 8, 1'b0);
    end
    repeat (100) @(cycle_done);
    pulse_purge(3, 1'b1);
    walk_queue(3, CLS_P);
    walk_queue(3, CLS_NP);
    wait_purge_done(0);
    settle_purged(4'b1000, 1'b0, freed);
    $display("fence purge of source 3 freed %0d prefetched heads", freed);
    if (freed == 0) fail("no prefetched head was purged");
    source_closed[3] = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    release_peer(3);
    source_closed[3] = 1'b0;
    drain_score();
    stall_expected = 1'b0;
  endtask

  // A block of a peer frees its reads, those prefetched and those granted
  // credits only after it became unavailable, and sends its posted writes and
  // completions. None of its reads is answered.
  task automatic block_peer_phase();
    int dones;
    int freed;
    int keys[$];
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    // the reads of source 1 use up the read credits given
    for (int n = 0; n < credit_limit_hdr + 8; n++) enqueue(1, CLS_NP, 8, 1'b0);
    for (int n = 0; n < 40; n++) begin
      enqueue(1, CLS_P, 16, 1'b0);
      enqueue(3, CLS_CPL, 8, 1'b1);
    end
    repeat (300) @(cycle_done);
    for (int n = 0; n < 8; n++) enqueue(3, CLS_NP, 8, 1'b0);
    for (int n = 0; n < 8; n++) enqueue(3, CLS_P, 16, 1'b0);
    repeat (300) @(cycle_done);

    // the reads of source 3 find credits while it settles
    ctn_egr_unavail_next[3] = 1'b1;
    repeat (4) @(cycle_done);
    source_blocked[3] = 1'b1;
    credit_hold[CLS_NP] = 1'b0;
    repeat (12) @(cycle_done);
    dones = purge_dones;
    ctn_egr_purge_next[3] = 1'b1;
    ctn_egr_purge_fence_next[3] = 1'b0;
    @(cycle_done);
    ctn_egr_purge_next = '0;
    walk_queue(3, CLS_NP);
    wait_purge_done(dones);

    freed = 0;
    foreach (by_id[key]) begin
      if (!by_id[key].internal && by_id[key].source == 3 && by_id[key].tlp_class == CLS_NP)
        keys.push_back(key);
    end
    foreach (keys[i]) begin
      if (idx_busy[3][by_id[keys[i]].idx])
        fail($sformatf("read %0d of the blocked source not freed", by_id[keys[i]].serial));
      by_id.delete(keys[i]);
      outstanding--;
      freed++;
    end
    $display("block of source 3 freed %0d prefetched reads", freed);
    if (freed == 0) fail("no prefetched read of the blocked source was purged");

    // its writes and completions still leave
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    release_peer(3);
    source_blocked[3] = 1'b0;
    drain_score();
    stall_expected = 1'b0;
  endtask

  // the last completion enqueued, made part of a read named by its requester
  // ID and tag; a read key of -1 keeps the completion's own requester ID
  task automatic restamp_completion(input int source, input int tag, input int byte_count,
                                    input kntb_cpl_status_e status, input int read_key,
                                    output int key);
    kntb_desc_t desc;
    desc = voq[source][CLS_CPL][$];
    key = id_of(source, int'(desc.requester_id[13:0]));
    if (read_key >= 0) desc.requester_id = {2'(source), 14'(read_key % 65536)};
    desc.tag = TAG_W'(tag);
    desc.byte_count = BC_W'(byte_count);
    desc.lower_addr = '0;
    desc.cpl_status = status;
    desc.trk_entry = TRK_W'((read_key >= 0) ? read_key : key);
    desc.trk_first = desc.trk_entry;
    if (status != CPL_SC) begin
      // a completion without data holds no cell
      foreach (idx_cells[source][by_id[key].idx][c])
      cell_live[source][idx_cells[source][by_id[key].idx][c]]--;
      idx_cells[source][by_id[key].idx].delete();
      desc.cells = '0;
      desc.tlp_type = TLP_CPL;
      desc.length = '0;
    end else begin
      desc.tlp_type = TLP_CPLD;
    end
    voq[source][CLS_CPL][$] = desc;
    by_id[key].desc = desc;
  endtask

  // Completions of source 2 stamped behind its posted writes when it is
  // fenced. The first of a read leaves as a completer abort without data,
  // a later one of the same read is dropped with its cells, and an error
  // completion that is the first of its read leaves unchanged. Two reads
  // carry one tag under two requester IDs. With an early release the peer is
  // available again while the marked completions still wait for credits,
  // the first of them having left alone before it, and a completion that
  // follows a new posted write leaves as data.
  task automatic stale_phase(input logic release_early);
    int keys[6];
    int fresh;
    int dropped;
    int start;
    int dones;
    int stale_before;
    int fill;
    stale_before = stale_converted;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    // enough traffic of source 1 to use up every credit already given
    fill = 40;
    for (int c = 0; c < NUM_CLASSES && release_early; c++) begin
      if (credit_given_hdr[c] - credit_used_hdr[c] + 8 > fill)
        fill = credit_given_hdr[c] - credit_used_hdr[c] + 8;
      if ((credit_given_data[c] - credit_used_data[c]) / 2 + 8 > fill)
        fill = (credit_given_data[c] - credit_used_data[c]) / 2 + 8;
    end
    if (fill > 120) fill = 120;
    for (int n = 0; n < fill; n++) begin
      enqueue(1, CLS_P, 16, 1'b0);
      enqueue(1, CLS_CPL, 8, 1'b1);
    end
    repeat (300) @(cycle_done);
    for (int n = 0; n < 4; n++) enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    // whole 128-byte blocks, so that no completion keeps a tail to join
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 100, 256, CPL_SC, -1, keys[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 100, 256, CPL_SC, -1, keys[4]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 100, 128, CPL_SC, keys[0], keys[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 200, 48, CPL_CA, -1, keys[2]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 100, 128, CPL_SC, keys[4], keys[5]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 300, 128, CPL_SC, -1, keys[3]);
    data_completions = 1'b0;
    stale_convert[keys[0]] = 1'b1;
    stale_convert[keys[4]] = 1'b1;
    stale_convert[keys[3]] = 1'b1;
    repeat (100) @(cycle_done);
    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);
    if (release_early) begin
      // one header credit at a time until the first marked completion has
      // left, so the later completion of its read waits across the release
      for (int tries = 0; tries < 20 && stale_converted == stale_before; tries++) begin
        credit_extra_hdr[CLS_CPL]++;
        repeat (50) @(cycle_done);
      end
      if (stale_converted - stale_before != 1)
        fail("first marked completion did not leave alone before the release");
      release_peer(2);
      repeat (40) @(cycle_done);
      enqueue(2, CLS_P, 16, 1'b0);
      fresh = serial_next;
      enqueue(2, CLS_CPL, 8, 1'b0);
      repeat (40) @(cycle_done);
    end
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    foreach (keys[i]) begin
      if (i != 1 && i != 5) continue;
      start = cycle;
      while (idx_busy[2][by_id[keys[i]].idx] && cycle - start < 2000) @(cycle_done);
      if (idx_busy[2][by_id[keys[i]].idx]) fail("later stale completion of a read never dropped");
      else if (!idx_freed_cells[2][by_id[keys[i]].idx])
        fail("dropped stale completion freed without its cells");
      by_id.delete(keys[i]);
      outstanding--;
    end
    wait_drain(20000);
    if (stale_convert.size() != 0) fail("stale completion not answered");
    $display("stale completions sent as completer aborts: %0d", stale_converted - stale_before);
    if (stale_converted - stale_before != 3) fail("stale completions were not marked");
    if (release_early && by_id.exists(id_of(2, fresh)))
      fail("completion after the release was not sent");
    release_peer(2);
    repeat (4) @(cycle_done);
  endtask

  // Nine reads answered at once, tags 1 to 9, and a read of another requester
  // ID with tag 9 whose only completion finishes it, all stamped behind a
  // write that a fence purge of source 2 removes. Each read must get exactly
  // one completer abort, and the abort the tracker queues after the purge for
  // the ninth read must be dropped.
  task automatic answered_phase();
    int reads[10];
    int tracker_abort;
    int dropped;
    int start;
    int dones;
    int stale_before;
    int fill;
    stale_before = stale_converted;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;

    // use up the credits already given with traffic of source 1
    fill = 40;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (credit_given_hdr[c] - credit_used_hdr[c] + 8 > fill)
        fill = credit_given_hdr[c] - credit_used_hdr[c] + 8;
      if ((credit_given_data[c] - credit_used_data[c]) / 2 + 8 > fill)
        fill = (credit_given_data[c] - credit_used_data[c]) / 2 + 8;
    end
    if (fill > 120) fill = 120;
    for (int n = 0; n < fill; n++) begin
      enqueue(1, CLS_P, 16, 1'b0);
      enqueue(1, CLS_CPL, 8, 1'b1);
    end
    repeat (300) @(cycle_done);

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    for (int n = 0; n < 9; n++) begin
      enqueue(2, CLS_CPL, 32, 1'b0);
      restamp_completion(2, n + 1, 512, CPL_SC, -1, reads[n]);
    end
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 9, 128, CPL_SC, -1, reads[9]);
    data_completions = 1'b0;
    foreach (reads[i]) stale_convert[reads[i]] = 1'b1;
    repeat (100) @(cycle_done);

    // fence purge of source 2
    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);

    // abort of the ninth read from the tracker of source 2
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_completion(2, 9, 384, CPL_CA, reads[8], tracker_abort);
    repeat (20) @(cycle_done);

    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    start = cycle;
    while (idx_busy[2][by_id[tracker_abort].idx] && cycle - start < 2000) @(cycle_done);
    if (idx_busy[2][by_id[tracker_abort].idx]) fail("tracker abort of an answered read never dropped");
    by_id.delete(tracker_abort);
    outstanding--;
    wait_drain(20000);
    foreach (reads[i])
    if (stale_convert.exists(reads[i]))
      fail($sformatf("read %0d of the answered phase got no completer abort", i));
    stale_convert.delete();
    $display("answered phase: completer aborts %0d", stale_converted - stale_before);
    if (stale_converted - stale_before != 10) fail("answered phase sent the wrong number of aborts");
    release_peer(2);
    repeat (4) @(cycle_done);
  endtask

  // the last completion enqueued, as a piece of the sub-request on tracker
  // entry 'entry' of a read whose first sub-request took entry 'first'
  task automatic restamp_sub_request(input int source, input int tag, input int byte_count,
                                     input kntb_cpl_status_e status, input int read_key,
                                     input int entry, input int first, output int key);
    restamp_completion(source, tag, byte_count, status, read_key, key);
    voq[source][CLS_CPL][$].trk_entry = TRK_W'(entry);
    voq[source][CLS_CPL][$].trk_first = TRK_W'(first);
    by_id[key].desc = voq[source][CLS_CPL][$];
  endtask

  // use up the credits already given with traffic of source 1
  task automatic fill_credits();
    int fill;
    fill = 40;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (credit_given_hdr[c] - credit_used_hdr[c] + 8 > fill)
        fill = credit_given_hdr[c] - credit_used_hdr[c] + 8;
      if ((credit_given_data[c] - credit_used_data[c]) / 2 + 8 > fill)
        fill = (credit_given_data[c] - credit_used_data[c]) / 2 + 8;
    end
    if (fill > 120) fill = 120;
    for (int n = 0; n < fill; n++) begin
      enqueue(1, CLS_P, 16, 1'b0);
      enqueue(1, CLS_CPL, 8, 1'b1);
    end
    repeat (300) @(cycle_done);
  endtask

  // a completion the egress must drop: freed with its cells and never sent
  task automatic expect_dropped(input int source, input int key, input string what);
    int start;
    start = cycle;
    while (idx_busy[source][by_id[key].idx] && cycle - start < 4000) @(cycle_done);
    if (idx_busy[source][by_id[key].idx]) fail($sformatf("%s never dropped", what));
    else if (tlp_has_data(by_id[key].desc.tlp_type) && !idx_freed_cells[source][by_id[key].idx])
      fail($sformatf("%s dropped without its cells", what));
    by_id.delete(key);
    outstanding--;
  endtask

  // Split reads stamped behind a write that a fence purge of source 2
  // removes. Read A has two sub-requests on entries 40 and 41, each answered
  // in two completions. Read B takes entry 40 again after every completion
  // of A is queued. Read C has one completion of its first sub-request queued
  // and its tracker abort, naming the second sub-request, follows the purge.
  // The second completion of read D was parked before the purged write, so
  // its stamp is met, and it is linked behind the marked first one. Each
  // read must get exactly one completer abort.
  task automatic split_answered_phase();
    int read_a[4];
    int read_b[2];
    int read_c;
    int read_d[2];
    int tracker_abort;
    int dropped;
    int dones;
    int stale_before;
    stale_before = stale_converted;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 11, 512, CPL_SC, -1, 40, 40, read_a[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 11, 384, CPL_SC, read_a[0], 40, 40, read_a[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 11, 256, CPL_SC, read_a[0], 41, 40, read_a[2]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 11, 128, CPL_SC, read_a[0], 41, 40, read_a[3]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 12, 256, CPL_SC, -1, 40, 40, read_b[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 12, 128, CPL_SC, read_b[0], 40, 40, read_b[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 13, 512, CPL_SC, -1, 60, 60, read_c);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 14, 256, CPL_SC, -1, 80, 80, read_d[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 14, 128, CPL_SC, read_d[0], 81, 80, read_d[1]);
    voq[2][CLS_CPL][$].stamp = kntb_seq_t'(writes_enqueued[2] - 1);
    by_id[read_d[1]].desc = voq[2][CLS_CPL][$];
    data_completions = 1'b0;
    stale_convert[read_a[0]] = 1'b1;
    stale_convert[read_b[0]] = 1'b1;
    stale_convert[read_c] = 1'b1;
    stale_convert[read_d[0]] = 1'b1;
    repeat (100) @(cycle_done);

    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);

    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 13, 384, CPL_CA, read_c, 61, 60, tracker_abort);
    repeat (20) @(cycle_done);

    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    for (int i = 1; i < 4; i++)
    expect_dropped(2, read_a[i], $sformatf("completion %0d of read A", i));
    expect_dropped(2, read_b[1], "second completion of read B");
    expect_dropped(2, read_d[1], "unmarked completion of read D");
    expect_dropped(2, tracker_abort, "tracker abort of read C");
    wait_drain(20000);
    if (stale_convert.size() != 0) fail("a split read got no completer abort");
    $display("split answered phase: completer aborts %0d", stale_converted - stale_before);
    if (stale_converted - stale_before != 4) fail("split reads got the wrong number of aborts");
    release_peer(2);
    repeat (4) @(cycle_done);
  endtask

  // Reads R1 and R3 of source 2 share the tracker entry of their first sub-request, because R1
  // had queued its last completion when R3 took the entry. Both wait behind a write that a fence
  // purge of source 2 removes, R3 queued right behind R1, so that a head of R3 reads the
  // answered record in the cycles in which R1's last completion updates it. In pair A, R1 is
  // answered and its last completion dropped, and R3 sends one completion with relaxed ordering
  // as data, one CA and drops its last. In pair B, R1 sends data with relaxed ordering and then
  // its last completion as CA, and R3 is answered by its first. In pair C, R1's last completion
  // is the tracker's CA, dropped behind R1's answer, and R3 sends its only completion as data.
  // In pair E, R3's only completion is marked and must leave as its CA.
  task automatic shared_first_phase();
    int pair_a[5];
    int pair_b[4];
    int pair_c[3];
    int pair_e[3];
    int dropped;
    int dones;
    int stale_before;
    stale_before = stale_converted;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 51, 256, CPL_SC, -1, 120, 120, pair_a[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 51, 128, CPL_SC, pair_a[0], 120, 120, pair_a[1]);
    enqueue(2, CLS_CPL, 32, 1'b1);
    restamp_sub_request(2, 52, 384, CPL_SC, -1, 120, 120, pair_a[2]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 52, 256, CPL_SC, -1, 120, 120, pair_a[3]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 52, 128, CPL_SC, pair_a[3], 120, 120, pair_a[4]);

    enqueue(2, CLS_CPL, 32, 1'b1);
    restamp_sub_request(2, 53, 256, CPL_SC, -1, 121, 121, pair_b[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 53, 128, CPL_SC, -1, 121, 121, pair_b[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 54, 256, CPL_SC, -1, 121, 121, pair_b[2]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 54, 128, CPL_SC, pair_b[2], 121, 121, pair_b[3]);

    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 55, 512, CPL_SC, -1, 122, 122, pair_c[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 55, 384, CPL_CA, pair_c[0], 122, 122, pair_c[1]);
    enqueue(2, CLS_CPL, 32, 1'b1);
    restamp_sub_request(2, 56, 128, CPL_SC, -1, 122, 122, pair_c[2]);

    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 57, 256, CPL_SC, -1, 123, 123, pair_e[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 57, 128, CPL_SC, pair_e[0], 123, 123, pair_e[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 58, 128, CPL_SC, -1, 123, 123, pair_e[2]);
    data_completions = 1'b0;
    stale_convert[pair_a[0]] = 1'b1;
    stale_convert[pair_a[3]] = 1'b1;
    stale_convert[pair_b[1]] = 1'b1;
    stale_convert[pair_b[2]] = 1'b1;
    stale_convert[pair_c[0]] = 1'b1;
    stale_convert[pair_e[0]] = 1'b1;
    stale_convert[pair_e[2]] = 1'b1;
    send_as_data[pair_a[2]] = 1'b1;
    send_as_data[pair_b[0]] = 1'b1;
    send_as_data[pair_c[2]] = 1'b1;
    repeat (100) @(cycle_done);

    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);

    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    expect_dropped(2, pair_a[1], "last completion of read R1 of pair A");
    expect_dropped(2, pair_a[4], "last completion of read R3 of pair A");
    expect_dropped(2, pair_b[3], "last completion of read R3 of pair B");
    expect_dropped(2, pair_c[1], "tracker abort of read R1 of pair C");
    expect_dropped(2, pair_e[1], "last completion of read R1 of pair E");
    wait_drain(20000);
    foreach (stale_convert[key])
    fail($sformatf("completion %0d of a shared first entry got no completer abort", key));
    foreach (send_as_data[key])
    fail($sformatf("completion %0d of a shared first entry not sent as data", key));
    stale_convert.delete();
    send_as_data.delete();
    $display("shared first phase: completer aborts %0d", stale_converted - stale_before);
    if (stale_converted - stale_before != 7)
      fail("reads on a shared first entry got the wrong number of aborts");
    release_peer(2);
    repeat (4) @(cycle_done);
  endtask

  // Source 2 is released while marked completions still wait for completion
  // credits. A completion queued before any new posted write carries the
  // latched enqueue count as its stamp, and one queued after 1,024 more
  // writes carries it again after the counter wraps. Both must leave as data.
  task automatic wrap_phase();
    int read_d[2];
    int read_e;
    int fresh[2];
    int dropped;
    int dones;
    int stale_before;
    kntb_seq_t latched;
    stale_before = stale_converted;
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 21, 256, CPL_SC, -1, 70, 70, read_d[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 21, 128, CPL_SC, read_d[0], 70, 70, read_d[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 22, 128, CPL_SC, -1, 71, 71, read_e);
    data_completions = 1'b0;
    stale_convert[read_d[0]] = 1'b1;
    stale_convert[read_e] = 1'b1;
    repeat (100) @(cycle_done);

    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    latched = kntb_seq_t'(writes_enqueued[2]);
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);

    // released, with the completion credits still withheld
    release_peer(2);
    credit_hold[CLS_P] = 1'b0;
    credit_hold[CLS_NP] = 1'b0;
    repeat (20) @(cycle_done);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 23, 128, CPL_SC, -1, 72, 72, fresh[0]);
    if (voq[2][CLS_CPL][$].stamp != latched)
      fail("completion after the release not on the latched count");
    for (int n = 0; n < 1 << SEQ_W; n++) begin
      while (writes_enqueued[2] - writes_sent[2] >= 64 || free_idx[2].size() < 16) @(cycle_done);
      enqueue(2, CLS_P, 16, 1'b0);
    end
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 24, 128, CPL_SC, -1, 73, 73, fresh[1]);
    data_completions = 1'b0;
    if (voq[2][CLS_CPL][$].stamp != latched) fail("wrapped stamp not on the latched count");
    send_as_data[fresh[0]] = 1'b1;
    send_as_data[fresh[1]] = 1'b1;
    while (writes_sent[2] != writes_enqueued[2]) @(cycle_done);
    repeat (20) @(cycle_done);

    credit_hold[CLS_CPL] = 1'b0;
    expect_dropped(2, read_d[1], "second completion of read D");
    wait_drain(20000);
    if (stale_convert.size() != 0) fail("marked completion before the release not answered");
    if (send_as_data.size() != 0) fail("completion after the release not sent");
    $display("wrap phase: completer aborts %0d", stale_converted - stale_before);
    if (stale_converted - stale_before != 2) fail("wrap phase sent the wrong number of aborts");
    drain_score();
    stall_expected = 1'b0;
  endtask

  // Source 2 is fenced twice. After the first fence the first completion of
  // read R leaves as its abort. Read U was stamped before the purged write and
  // waits for data credits, with the second completion of R and read S behind
  // it, when the peer is released and fenced again. Read F is stamped behind a
  // write queued after the release. The second fence must keep the old marks,
  // so U leaves as data, the rest of R is dropped, and S and F each leave as
  // one completer abort.
  task automatic refence_phase();
    int read_r[2];
    int read_u;
    int read_s;
    int read_f;
    int dropped;
    int dones;
    int stale_before;
    int index;
    int start;
    stale_before = stale_converted;
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 31, 256, CPL_SC, -1, 90, 90, read_r[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 34, 128, CPL_SC, -1, 93, 93, read_u);
    voq[2][CLS_CPL][$].stamp = kntb_seq_t'(writes_enqueued[2] - 1);
    by_id[read_u].desc = voq[2][CLS_CPL][$];
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 31, 128, CPL_SC, read_r[0], 90, 90, read_r[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 32, 128, CPL_SC, -1, 91, 91, read_s);
    data_completions = 1'b0;
    stale_convert[read_r[0]] = 1'b1;
    stale_convert[read_s] = 1'b1;
    repeat (100) @(cycle_done);

    // first fence
    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);

    // header credits one at a time until the abort of R has left
    for (int tries = 0; tries < 20 && stale_converted == stale_before; tries++) begin
      credit_extra_hdr[CLS_CPL]++;
      repeat (50) @(cycle_done);
    end
    if (stale_converted - stale_before != 1) fail("first completion of read R did not leave alone");

    // release, then a write and a completion of the new epoch
    release_peer(2);
    repeat (40) @(cycle_done);
    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 33, 128, CPL_SC, -1, 92, 92, read_f);
    data_completions = 1'b0;
    stale_convert[read_f] = 1'b1;
    repeat (40) @(cycle_done);

    // second fence
    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);
    // the next release of the peer would reuse the epoch of the waiting completions
    if (!egr_ctn_marks_held_seen[2]) fail("marks of the first epoch not shown while its completions wait");

    index = by_id[read_r[1]].idx;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    start = cycle;
    while (idx_busy[2][index] && cycle - start < 4000) @(cycle_done);
    if (!by_id.exists(read_r[1])) fail("second completion of read R sent after its abort");
    else expect_dropped(2, read_r[1], "second completion of read R");
    wait_drain(20000);
    if (by_id.exists(read_u)) fail("unmarked completion of read U not sent");
    if (stale_convert.size() != 0) fail("marked completion of a refenced peer not answered");
    stale_convert.delete();
    $display("refence phase: completer aborts %0d", stale_converted - stale_before);
    if (stale_converted - stale_before != 3) fail("refence phase sent the wrong number of aborts");
    repeat (8) @(cycle_done);
    if (egr_ctn_marks_held_seen[2]) fail("marks of the first epoch kept after its completions left");
    release_peer(2);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // A peer fenced twice while only a completion of its first epoch waits.
  // The marks of that epoch end once it has left, while the peer is still
  // contained, so that the next release of the peer is not held for ever.
  task automatic refence_idle_phase();
    int read_c;
    int dropped;
    int dones;
    int stale_before;
    stale_before = stale_converted;
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 35, 128, CPL_SC, -1, 94, 94, read_c);
    data_completions = 1'b0;
    stale_convert[read_c] = 1'b1;
    repeat (100) @(cycle_done);

    for (int fence = 0; fence < 2; fence++) begin
      ctn_egr_unavail_next[2] = 1'b1;
      repeat (4) @(cycle_done);
      dones = purge_dones;
      pulse_purge(2, 1'b1);
      walk_queue(2, CLS_P);
      wait_purge_done(dones);
      settle_purged(4'b0100, 1'b0, dropped);
      if (fence == 0) begin
        release_peer(2);
        repeat (40) @(cycle_done);
      end
    end
    if (!egr_ctn_marks_held_seen[2]) fail("marks of the first epoch not shown while its completion waits");

    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    if (stale_convert.size() != 0) fail("marked completion of a twice fenced peer not answered");
    stale_convert.delete();
    if (stale_converted - stale_before != 1) fail("twice fenced peer sent the wrong number of aborts");
    repeat (8) @(cycle_done);
    if (egr_ctn_marks_held_seen[2]) fail("marks of the first epoch kept after its completion left");
    release_peer(2);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // A peer fenced twice while a completion of its first epoch waits for
  // withheld credits, with a completion of its second epoch behind it. The
  // stale drop of the peer frees the first unsent, with its cells and one
  // count, which ends the marks of that epoch, and leaves the second queued.
  task automatic stale_drop_phase();
    int read_c;
    int read_n;
    int dropped;
    int dones;
    int stale_before;
    int drops_before;
    stale_before = stale_converted;
    drops_before = stale_drops[2];
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    enqueue(2, CLS_P, 16, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 37, 128, CPL_SC, -1, 97, 97, read_c);
    data_completions = 1'b0;
    repeat (100) @(cycle_done);

    for (int fence = 0; fence < 2; fence++) begin
      ctn_egr_unavail_next[2] = 1'b1;
      repeat (4) @(cycle_done);
      dones = purge_dones;
      pulse_purge(2, 1'b1);
      walk_queue(2, CLS_P);
      wait_purge_done(dones);
      settle_purged(4'b0100, 1'b0, dropped);
      if (fence == 0) begin
        release_peer(2);
        repeat (40) @(cycle_done);
        data_completions = 1'b1;
        enqueue(2, CLS_CPL, 32, 1'b1);
        restamp_sub_request(2, 38, 128, CPL_SC, -1, 98, 98, read_n);
        data_completions = 1'b0;
        repeat (40) @(cycle_done);
      end
    end
    if (!egr_ctn_marks_held_seen[2]) fail("marks of the first epoch not shown before the stale drop");
    if (stale_drops[2] != drops_before) fail("completion dropped before the stale drop");

    ctn_egr_stale_drop_next[2] = 1'b1;
    expect_dropped(2, read_c, "completion of the first epoch under the stale drop");
    repeat (8) @(cycle_done);
    if (egr_ctn_marks_held_seen[2]) fail("marks of the first epoch kept after the stale drop");
    if (stale_drops[2] - drops_before != 1)
      fail($sformatf("stale drop counted %0d completions, 1 expected", stale_drops[2] - drops_before));
    if (!idx_busy[2][by_id[read_n].idx]) fail("completion of the second epoch freed by the stale drop");
    ctn_egr_stale_drop_next[2] = 1'b0;

    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    if (by_id.exists(read_n)) fail("completion of the second epoch not sent after the stale drop");
    if (stale_converted != stale_before) fail("stale drop phase sent a completer abort");
    release_peer(2);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // the last completion enqueued, as received in the given epoch of the peer, and flagged by the
  // ingress behind a posted write that the fence dropped when 'flagged' is set
  task automatic restamp_epoch(input int source, input logic epoch, input logic flagged,
                               input int key);
    voq[source][CLS_CPL][$].behind_fence_drop = flagged;
    voq[source][CLS_CPL][$].contain_epoch = epoch;
    by_id[key].desc = voq[source][CLS_CPL][$];
  endtask

  // Completions of source 2 received before its fence reach the queue only after the purge has
  // ended and the peer has been released, so the marks of their epoch are already disarmed. Two
  // of a read are flagged behind a write that the fence dropped, and the abort that the tracker
  // walk built for the rest of the read follows them unflagged. The first must leave as a
  // completer abort, the other two are dropped, and a completion of the new epoch behind them
  // leaves as data. While the first waits for credits the egress shows the older epoch as held.
  task automatic late_flag_phase();
    int read_l[2];
    int walk_abort;
    int fresh;
    int dones;
    int stale_before;
    logic old_epoch;
    stale_before = stale_converted;
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    fill_credits();

    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    wait_purge_done(dones);
    old_epoch = ing_egr_contain_epoch_next[2];
    release_peer(2);
    repeat (40) @(cycle_done);
    if (egr_ctn_marks_held_seen[2]) fail("marks kept after an idle fence and release");

    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 41, 320, CPL_SC, -1, 101, 101, read_l[0]);
    restamp_epoch(2, old_epoch, 1'b1, read_l[0]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 41, 192, CPL_SC, read_l[0], 101, 101, read_l[1]);
    restamp_epoch(2, old_epoch, 1'b1, read_l[1]);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 41, 64, CPL_CA, read_l[0], 101, 101, walk_abort);
    restamp_epoch(2, old_epoch, 1'b0, walk_abort);
    fresh = serial_next;
    enqueue(2, CLS_CPL, 8, 1'b0);
    data_completions = 1'b0;
    stale_convert[read_l[0]] = 1'b1;
    repeat (100) @(cycle_done);
    if (!egr_ctn_marks_held_seen[2]) fail("flagged completion of the older epoch not shown as held");

    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    expect_dropped(2, read_l[1], "second flagged completion of a read answered after the release");
    expect_dropped(2, walk_abort, "tracker abort of a read answered after the release");
    wait_drain(20000);
    if (stale_convert.size() != 0) fail("flagged completion queued after the release not answered");
    if (stale_converted - stale_before != 1) fail("late flagged read sent the wrong number of aborts");
    if (by_id.exists(id_of(2, fresh))) fail("completion of the new epoch not sent");
    repeat (8) @(cycle_done);
    if (egr_ctn_marks_held_seen[2]) fail("older epoch shown as held after its flagged completions left");
    drain_score();
    stall_expected = 1'b0;
  endtask

  // A completion of source 2 flagged behind a write that the fence dropped, with no write of
  // source 2 in the window, and the unflagged abort that the tracker walk builds for the bytes of
  // its read still expected. The completion leaves as the one completer abort of the read, and the
  // answered record must drop the walk abort behind it.
  task automatic flagged_answer_phase();
    int read_f;
    int walk_abort;
    int dones;
    int dropped;
    int stale_before;
    stale_before = stale_converted;

    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);

    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 44, 512, CPL_SC, -1, 104, 104, read_f);
    restamp_epoch(2, ing_egr_contain_epoch_next[2], 1'b1, read_f);
    enqueue(2, CLS_CPL, 32, 1'b0);
    restamp_sub_request(2, 44, 384, CPL_CA, read_f, 104, 104, walk_abort);
    data_completions = 1'b0;
    stale_convert[read_f] = 1'b1;

    expect_dropped(2, walk_abort, "walk abort of a read answered by its flagged completion");
    wait_drain(20000);
    if (stale_convert.size() != 0) fail("flagged completion with an empty window not answered");
    if (stale_converted - stale_before != 1) fail("flagged read sent the wrong number of aborts");
    release_peer(2);
    repeat (40) @(cycle_done);
  endtask

  // While its own port is unavailable the egress keeps no stall score. A purge
  // of the own port drops the heads of every source, reads with an answer,
  // and nothing leaves until the port is available again.
  task automatic contain_own_phase();
    int start;
    int freed;
    int dones;
    stall_expected = 1'b1;
    regs_egr_cfg_next.port[PORT].stall_threshold = 16'd200;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    for (int q = 1; q < NUM_PORTS; q++) begin
      for (int n = 0; n < 30; n++) begin
        enqueue(q, CLS_P, 16, 1'b0);
        enqueue(q, CLS_NP, 8, 1'b0);
        enqueue(q, CLS_CPL, 8, 1'b1);
      end
    end
    start = cycle;
    while (!egr_ctn_stall_seen && cycle - start < 4000) @(cycle_done);
    if (!egr_ctn_stall_seen) fail("stall flag never raised under held credits");
    ctn_egr_unavail_next[PORT] = 1'b1;
    // the port changes a cycle after the write, and the flag must fall within four cycles of it
    repeat (5) @(cycle_done);
    start = cycle;
    while (cycle - start < 600) begin
      @(cycle_done);
      if (egr_ctn_stall_seen) fail("stall flag raised while the own port is unavailable");
    end
    answer_allowed = 1'b1;
    dones = purge_dones;
    ctn_egr_purge_next[PORT] = 1'b1;
    @(cycle_done);
    ctn_egr_purge_next = '0;
    for (int q = 1; q < NUM_PORTS; q++) begin
      walk_queue(q, CLS_P);
      walk_queue(q, CLS_NP);
      walk_queue(q, CLS_CPL);
    end
    wait_purge_done(dones);
    settle_purged(4'b1110, 1'b1, freed);
    $display("purge of the own port freed %0d prefetched heads", freed);
    if (freed == 0) fail("no prefetched head was purged");
    answer_allowed = 1'b0;
    own_closed = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    enqueue_internal(1'b0);
    repeat (300) @(cycle_done);
    own_closed = 1'b0;
    ctn_egr_unavail_next[PORT] = 1'b0;
    wait_drain(20000);
    drain_score();
    regs_egr_cfg_next.port[PORT].stall_threshold = 16'd4096;
    stall_expected = 1'b0;
  endtask

  // Source 1 queues posted writes while their credits are held. Once the
  // credits given are used up nothing of the class can leave, so every
  // descriptor popped and not answered empty is held or requested by the
  // prefetch, and that count must stay within the depth.
  task automatic prefetch_fill_phase();
    int queued;
    int held;
    int most;
    int requests_before;
    int empties_before;
    int sent_before;
    int start;
    int stalls_before[NUM_PORTS];
    int stalls;

    stall_expected = 1'b1;
    credit_hold[CLS_P] = 1'b1;
    for (int q = 0; q < NUM_PORTS; q++) stalls_before[q] = stats_stall_cycles[q];
    repeat (4) @(cycle_done);
    queued = credit_given_hdr[CLS_P] - credit_used_hdr[CLS_P] + PREFETCH_FILL_EXTRA;
    requests_before = pop_requests[1][CLS_P];
    empties_before = pop_empties[1][CLS_P];
    sent_before = sent_by_class[1][CLS_P];
    for (int n = 0; n < queued; n++) enqueue(1, CLS_P, 4, 1'b0);

    most = 0;
    start = cycle;
    while (cycle - start < 1000) begin
      @(cycle_done);
      if (credit_used_hdr[CLS_P] == credit_given_hdr[CLS_P]) begin
        held = (pop_requests[1][CLS_P] - requests_before) -
            (pop_empties[1][CLS_P] - empties_before) - (sent_by_class[1][CLS_P] - sent_before);
        if (held > most) most = held;
        if (held > kntb_sched_pkg::PREFETCH_DEPTH)
          fail($sformatf("prefetch holds or requested %0d posted writes of source 1", held));
      end
    end
    $display("prefetch fill: %0d writes queued, %0d left in the buffer, at most %0d held", queued,
             voq[1][CLS_P].size(), most);
    if (credit_used_hdr[CLS_P] != credit_given_hdr[CLS_P])
      fail("posted credits not used up during the fill");

    // three head flops and the ring of eight
    if (most < kntb_sched_pkg::PREFETCH_FLOPS + kntb_sched_pkg::PREFETCH_TAIL)
      fail("prefetch did not fill");
    if (voq[1][CLS_P].size() == 0) fail("every queued write was prefetched");

    // a posted head held by withheld credits is a credit stall of its source
    stalls = stats_stall_cycles[1] - stalls_before[1];
    $display("credit-stall cycles of source 1 with posted credits withheld: %0d", stalls);
    if (stalls < 500) fail("posted writes held by credits not reported as credit stalls");
    for (int q = 2; q < NUM_PORTS; q++)
    if (stats_stall_cycles[q] != stalls_before[q])
      fail($sformatf("credit stall reported for source %0d, which had nothing queued", q));

    credit_hold[CLS_P] = 1'b0;
    wait_drain(20000);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // Fence purges of sources 3 and 2, the second while the first is open.
  // Each is answered by exactly one done pulse of its own port.
  task automatic concurrent_phase();
    int freed;
    int start;
    int fill;
    int dones_before[NUM_PORTS];
    stall_expected = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    // traffic of source 1 uses up every credit already given
    fill = 8;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (credit_given_hdr[c] - credit_used_hdr[c] + 8 > fill)
        fill = credit_given_hdr[c] - credit_used_hdr[c] + 8;
      if ((credit_given_data[c] - credit_used_data[c]) / 2 + 8 > fill)
        fill = (credit_given_data[c] - credit_used_data[c]) / 2 + 8;
    end
    if (fill > 80) fill = 80;
    for (int n = 0; n < fill; n++) begin
      enqueue(1, CLS_P, 16, 1'b0);
      enqueue(1, CLS_NP, 8, 1'b0);
    end
    repeat (300) @(cycle_done);
    for (int n = 0; n < 8; n++) begin
      for (int q = 2; q < NUM_PORTS; q++) begin
        enqueue(q, CLS_P, 16, 1'b0);
        enqueue(q, CLS_NP, 8, 1'b0);
      end
    end
    repeat (100) @(cycle_done);
    for (int q = 0; q < NUM_PORTS; q++) dones_before[q] = port_dones[q];
    ctn_egr_unavail_next[2] = 1'b1;
    pulse_purge(3, 1'b1);
    @(cycle_done);
    ctn_egr_purge_next[2] = 1'b1;
    ctn_egr_purge_fence_next[2] = 1'b1;
    peer_fenced[2] = 1'b1;
    @(cycle_done);
    ctn_egr_purge_next = '0;
    walk_queue(3, CLS_P);
    walk_queue(3, CLS_NP);
    walk_queue(2, CLS_P);
    walk_queue(2, CLS_NP);
    start = cycle;
    while ((port_dones[2] == dones_before[2] || port_dones[3] == dones_before[3]) && cycle - start < 1000)
      @(cycle_done);
    repeat (40) @(cycle_done);
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (port_dones[q] != dones_before[q] + ((q >= 2) ? 1 : 0))
        fail($sformatf("port %0d purge answered by %0d done pulses", q, port_dones[q] - dones_before[q]));
    end
    settle_purged(4'b1100, 1'b0, freed);
    $display("concurrent fence purges of sources 2 and 3 freed %0d prefetched heads", freed);
    if (freed == 0) fail("no prefetched head was purged");
    source_closed[2] = 1'b1;
    source_closed[3] = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    wait_drain(20000);
    release_peer(2);
    release_peer(3);
    source_closed[2] = 1'b0;
    source_closed[3] = 1'b0;
    drain_score();
    stall_expected = 1'b0;
  endtask

  // A 512-byte posted write of source 1 and a 480-byte completion of source 2
  // are cut at 128 bytes, and credits for one piece of each are given. A
  // purge of the own port then drops both heads after their first piece,
  // and every cell of both must be freed, none of them twice.
  task automatic partial_phase();
    int keys[2];
    int hdr_limit;
    int data_limit;
    int dones;
    int freed;
    int discards_before;
    kntb_desc_t desc;
    hdr_limit = credit_limit_hdr;
    data_limit = credit_limit_data;
    wait_drain(20000);
    @(cycle_done);
    ctl_egr_port_cfg_next.max_payload = 3'd0;
    credit_limit_hdr = 1;
    credit_limit_data = 8;
    for (int n = 0; n < 80; n++) begin
      enqueue(1, CLS_P, 4, 1'b0);
      enqueue(1, CLS_CPL, 4, 1'b1);
    end
    wait_drain(40000);
    repeat (100) @(cycle_done);
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    stall_expected = 1'b1;
    keys[0] = id_of(1, serial_next);
    enqueue(1, CLS_P, 128, 1'b0);
    data_completions = 1'b1;
    enqueue(2, CLS_CPL, 128, 1'b0);
    data_completions = 1'b0;
    keys[1] = id_of(2, serial_next - 1);
    desc = voq[2][CLS_CPL][$];
    desc.tlp_type = TLP_CPLD;
    desc.cpl_status = CPL_SC;
    desc.lower_addr = LA_W'(32);
    desc.byte_count = BC_W'(480);
    voq[2][CLS_CPL][$] = desc;
    by_id[keys[1]].desc = desc;
    repeat (300) @(cycle_done);
    if (!write_piece.exists(keys[0]) || !cpl_piece.exists(keys[1]))
      fail("no piece of the cut write and completion was sent before the purge");
    discards_before = discards_taken;
    ctn_egr_unavail_next[PORT] = 1'b1;
    repeat (16) @(cycle_done);
    dones = purge_dones;
    ctn_egr_purge_next[PORT] = 1'b1;
    @(cycle_done);
    ctn_egr_purge_next = '0;
    wait_purge_done(dones);
    repeat (100) @(cycle_done);
    foreach (keys[i]) begin
      tb_tlp_t tlp;
      tlp = by_id[keys[i]];
      if (idx_busy[tlp.source][tlp.idx])
        fail($sformatf("partly sent head %0d of source %0d not freed", tlp.serial, tlp.source));
      foreach (idx_cells[tlp.source][tlp.idx][c])
      if (cell_live[tlp.source][idx_cells[tlp.source][tlp.idx][c]] != 0)
        fail($sformatf("cell %0d of partly sent head %0d of source %0d never freed",
                       idx_cells[tlp.source][tlp.idx][c], tlp.serial, tlp.source));
    end
    $display("partly sent heads purged, %0d rests read by the data side",
             discards_taken - discards_before);
    if (discards_taken - discards_before < 2) fail("rests of partly sent heads not read");
    settle_purged(4'b1110, 1'b1, freed);
    own_closed = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    repeat (100) @(cycle_done);
    own_closed = 1'b0;
    ctn_egr_unavail_next[PORT] = 1'b0;
    credit_limit_hdr = hdr_limit;
    credit_limit_data = data_limit;
    ctl_egr_port_cfg_next.max_payload = 3'd1;
    wait_drain(20000);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // The rest of a cut write is handed to the data side while the transmit
  // port is stopped and completions granted before the purge fill the piece
  // queue, so the rest must wait for room in the issue stage.
  task automatic crowded_rest_phase();
    int key;
    int hdr_limit;
    int data_limit;
    int dones;
    int freed;
    int discards_before;
    hdr_limit = credit_limit_hdr;
    data_limit = credit_limit_data;
    wait_drain(20000);
    @(cycle_done);
    ctl_egr_port_cfg_next.max_payload = 3'd0;
    credit_limit_hdr = 1;
    credit_limit_data = 8;
    for (int n = 0; n < 80; n++) begin
      enqueue(1, CLS_P, 4, 1'b0);
      enqueue(1, CLS_CPL, 4, 1'b1);
    end
    wait_drain(40000);
    repeat (100) @(cycle_done);
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    stall_expected = 1'b1;
    key = id_of(1, serial_next);
    enqueue(1, CLS_P, 128, 1'b0);
    repeat (300) @(cycle_done);
    if (!write_piece.exists(key)) fail("no piece of the cut write was sent before the purge");

    ready_percent = 0;
    credit_limit_hdr = 32;
    credit_limit_data = 256;
    credit_hold[CLS_CPL] = 1'b0;
    for (int n = 0; n < 24; n++) enqueue(3, CLS_CPL, 4, 1'b1);
    repeat (200) @(cycle_done);
    credit_hold[CLS_CPL] = 1'b1;
    if (u_dut.issue_ready) fail("the issue stage still had room before the purge");

    discards_before = discards_taken;
    ctn_egr_unavail_next[PORT] = 1'b1;
    repeat (16) @(cycle_done);
    dones = purge_dones;
    ctn_egr_purge_next[PORT] = 1'b1;
    @(cycle_done);
    ctn_egr_purge_next = '0;
    repeat (100) @(cycle_done);
    ready_percent = 100;
    wait_purge_done(dones);
    repeat (100) @(cycle_done);
    if (idx_busy[1][by_id[key].idx]) fail("cut write not freed after the purge");
    $display("rest of a cut write purged behind a full piece queue, %0d pieces read by the data side",
             discards_taken - discards_before);
    if (discards_taken == discards_before) fail("rest of the cut write not read");
    settle_purged(4'b1110, 1'b1, freed);
    own_closed = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    repeat (100) @(cycle_done);
    own_closed = 1'b0;
    ctn_egr_unavail_next[PORT] = 1'b0;
    credit_limit_hdr = hdr_limit;
    credit_limit_data = data_limit;
    ctl_egr_port_cfg_next.max_payload = 3'd1;
    wait_drain(20000);
    drain_score();
    stall_expected = 1'b0;
  endtask

  // A read of source 2 toward a requester with a 128-byte boundary leaves a
  // 64-byte tail after its first completion. Its next two completions are
  // stamped behind posted writes that a fence purge of source 2 removes. The
  // first of them joins the tail and must leave as one completer abort with
  // the byte count and lower address of the tail, the tail must be freed with
  // its cells, and the last completion must be dropped. When the first ends at
  // 448 its joined piece would leave a new tail, and it must still leave as
  // the abort. With stale_pulse set the credits of every class are withheld
  // instead, so the marked completion still waits after a release and a second
  // fence. A stale drop then lasts one cycle, as when an event on the peer
  // cancels its held release, and it falls in a cycle in which late posted
  // writes of the peer are drained ahead of the completion. The completion is
  // not dropped, so it must still leave as the abort, and its tail must stay
  // held until then because the abort is what frees it.
  task automatic join_mark_phase(input int second_end, input logic stale_pulse);
    tb_join_read_t read;
    int key;
    int tail;
    int later[2];
    int hdr_limit;
    int data_limit;
    int start;
    int dones;
    int dropped;
    int fill;
    int drops_before;
    logic marked_epoch;
    kntb_desc_t desc;
    hdr_limit = credit_limit_hdr;
    data_limit = credit_limit_data;
    credit_limit_hdr = 8;
    credit_limit_data = 40;
    ctl_egr_port_cfg_next.rcb_128 = 1'b1;
    ctl_egr_port_cfg_next.max_payload = 3'd1;
    wait_drain(20000);
    repeat (8) @(cycle_done);
    read = '{default: 0};
    read.source = 2;
    read.start = 0;
    read.bytes = 512;
    key = id_of(2, serial_next);
    serial_next++;
    join_read[key] = read;
    outstanding++;
    enqueue_join(2, key, 77, 0, 512, 192, 1'b0);
    tail = join_cpl_next - 1;
    start = cycle;
    while ((join_expect[key].size() != 0 || join_read[key].issued == 0) && cycle - start < 2000)
      @(cycle_done);
    repeat (40) @(cycle_done);
    if (join_read[key].issued != 128 || join_cpl[tail].freed_cycle >= 0)
      fail("first completion of the marked read did not leave its tail held");

    // posted writes of source 2 held by credits, completions behind them
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b1;
    stall_expected = 1'b1;
    if (stale_pulse) begin
      fill_credits();
    end else begin
      fill = credit_given_hdr[CLS_P] - credit_used_hdr[CLS_P] + 8;
      if ((credit_given_data[CLS_P] - credit_used_data[CLS_P]) / 4 + 8 > fill)
        fill = (credit_given_data[CLS_P] - credit_used_data[CLS_P]) / 4 + 8;
      for (int n = 0; n < fill; n++) enqueue(1, CLS_P, 16, 1'b0);
      repeat (300) @(cycle_done);
    end
    for (int n = 0; n < 4; n++) enqueue(2, CLS_P, 16, 1'b0);
    enqueue_join(2, key, 77, 192, 512, second_end, 1'b0);
    later[0] = join_cpl_next - 1;
    marked_epoch = ing_egr_contain_epoch_next[2];
    enqueue_join(2, key, 77, second_end, 512, 512, 1'b0);
    later[1] = join_cpl_next - 1;
    for (int i = 0; i < 2; i++) begin
      desc = voq[2][CLS_CPL][i - 2 + voq[2][CLS_CPL].size()];
      desc.order_free = 1'b0;
      desc.attr.ro = 1'b0;
      desc.stamp = kntb_seq_t'(writes_enqueued[2]);
      voq[2][CLS_CPL][i - 2 + voq[2][CLS_CPL].size()] = desc;
    end
    repeat (100) @(cycle_done);
    ctn_egr_unavail_next[2] = 1'b1;
    repeat (4) @(cycle_done);
    dones = purge_dones;
    pulse_purge(2, 1'b1);
    walk_queue(2, CLS_P);
    wait_purge_done(dones);
    settle_purged(4'b0100, 1'b0, dropped);
    if (stale_pulse) begin
      release_peer(2);
      repeat (40) @(cycle_done);
      ctn_egr_unavail_next[2] = 1'b1;
      repeat (4) @(cycle_done);
      dones = purge_dones;
      pulse_purge(2, 1'b1);
      wait_purge_done(dones);
      settle_purged(4'b0100, 1'b0, dropped);
      if (!egr_ctn_marks_held_seen[2]) fail("marks of the first epoch not shown before the stale drop");
      if (join_cpl[later[0]].freed_cycle >= 0 || join_cpl[tail].freed_cycle >= 0)
        fail("marked join left before the stale drop");

      // Late writes of the peer are drained one per cycle ahead of its completions, with their
      // descriptors returned at a fixed latency so that the drains have no gap. The monitor
      // pulses the stale drop as it sees the first of them freed, so the unit samples the pulse
      // in the cycle it drains the fourth, and the free of that one must follow.
      drops_before = stale_drops[2];
      stale_pulse_cycle = -1;
      stale_met_drain = 1'b0;
      stale_on_drain = 1'b1;
      desc_steady = 1'b1;
      for (int n = 0; n < 8; n++) enqueue(2, CLS_P, 16, 1'b0);
      start = cycle;
      while ((stale_pulse_cycle < 0 || cycle < stale_pulse_cycle + 3) && cycle - start < 400)
        @(cycle_done);
      stale_on_drain = 1'b0;
      desc_steady = 1'b0;
      if (stale_pulse_cycle < 0 || !stale_met_drain || marked_epoch == ing_egr_contain_epoch_next[2] ||
          !idx_busy[2][join_cpl[later[0]].idx] || desc_given_cycle[2][join_cpl[later[0]].idx] < 0 ||
          desc_given_cycle[2][join_cpl[later[0]].idx] > stale_pulse_cycle - 4)
        fail("stale drop did not meet the drain of a late write");
      repeat (40) @(cycle_done);
      settle_purged(4'b0100, 1'b0, dropped);
      if (stale_drops[2] != drops_before) fail("cancelled stale drop counted a completion");
      if (join_cpl[tail].freed_cycle >= 0) fail("held tail freed by a cancelled stale drop");
    end
    for (int c = 0; c < NUM_CLASSES; c++) credit_hold[c] = 1'b0;
    start = cycle;
    while ((join_cpl[later[0]].freed_cycle < 0 || join_cpl[later[1]].freed_cycle < 0 ||
            join_expect[key].size() != 0 || !join_read[key].done) && cycle - start < 4000)
      @(cycle_done);
    wait_drain(20000);
    if (!join_read[key].done || join_read[key].issued != 128)
      fail("marked completion joining a held tail was not sent as a completer abort");
    if (join_cpl[tail].freed_cycle < 0) fail("held tail of the marked read never freed");
    else if (join_cpl[tail].freed_cycle < join_cpl[later[0]].freed_cycle)
      fail("held tail freed before the abort of the completion that joins it");
    foreach (later[i])
    if (join_cpl[later[i]].freed_cycle < 0)
      fail($sformatf("marked completion %0d of the read never freed", i));
    // A cell index can still be held by a TLP of an earlier phase, so each
    // cell must be back at the count it had before this read took it.
    foreach (later[i])
    for (int c = 0; c < (join_cpl[later[i]].dws + 15) / 16; c++)
    if (cell_live[2][join_cpl[later[i]].cells[c]] != join_cpl[later[i]].cell_live_before[c])
      fail($sformatf("cell %0d of marked completion %0d never freed", c, i));
    for (int c = 0; c < (join_cpl[tail].dws + 15) / 16; c++)
    if (cell_live[2][join_cpl[tail].cells[c]] != join_cpl[tail].cell_live_before[c])
      fail($sformatf("cell %0d of the held tail never freed", c));
    $display("marked completion joined its tail and left as a completer abort");
    release_peer(2);
    repeat (40) @(cycle_done);
    drain_score();
    stall_expected = 1'b0;
    ctl_egr_port_cfg_next.rcb_128 = 1'b0;
    credit_limit_hdr = hdr_limit;
    credit_limit_data = data_limit;
  endtask

  task automatic pulse_cancel(input int source, input int index);
    trk_egr_cancel_valid_next = 1'b1;
    trk_egr_cancel_source_next = kntb_port_t'(source);
    trk_egr_cancel_index_next = TRK_W'(index);
    @(cycle_done);
    trk_egr_cancel_valid_next = 1'b0;
  endtask

  // A split read cancelled by the tracker stops after the sub-requests it
  // has sent, and its descriptor is freed without an answer. A cancel that
  // names another entry changes nothing.
  task automatic cancel_phase();
    int key;
    int serial;
    int start;
    int pool_before;
    kntb_desc_idx_t idx;
    pool_before = pool_cells;
    @(cycle_done);
    ctl_egr_port_cfg_next.max_read_request = 3'd0;
    pool_cells = 0;
    pool_room = 0;
    wait_drain(20000);
    serial = serial_next;
    enqueue(1, CLS_NP, 128, 1'b0);
    key = id_of(1, serial);
    idx = by_id[key].idx;
    start = cycle;
    while (!read_sub.exists(key) && cycle - start < 2000) @(cycle_done);
    repeat (40) @(cycle_done);
    if (!read_sub.exists(key) || read_sub[key] != 1 || !first_entry.exists(key))
      fail("split read did not stop after its first sub-request");
    pulse_cancel(1, first_entry[key] + 1);
    repeat (20) @(cycle_done);
    if (!idx_busy[1][idx]) fail("read freed by a cancel of another entry");
    pulse_cancel(1, first_entry[key]);
    repeat (20) @(cycle_done);
    if (idx_busy[1][idx]) fail("cancelled split read not freed");
    if (read_sub[key] != 1) fail("cancelled split read issued another sub-request");
    by_id.delete(key);
    read_sub.delete(key);
    alloc_sub.delete(key);
    chain_open[1] = 0;
    outstanding--;
    pool_cells = pool_before;
    pool_room = pool_before;
    for (int n = 0; n < 8; n++) enqueue(1, CLS_NP, 8, 1'b0);
    wait_drain(20000);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(cycle_done);
    fail($sformatf("watchdog expired with %0d tlps outstanding", outstanding));
  end

  initial begin
    int share_errors;
    longint total;
    string random_state;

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
    split_reads = 0;
    sub_requests = 0;
    split_completions = 0;
    shifted_pieces = 0;
    zero_length_reads = 0;
    pool_cells = 32;
    pool_room = 32;
    pool_takes = 0;
    pool_short_cycles = 0;
    stats_pieces = 0;
    stall_expected = 1'b0;
    last_np_beat = 0;
    pop_block = '0;
    shifted_completions = $test$plusargs("shifted_completions");
    for (int q = 0; q < NUM_PORTS; q++) for (int c = 0; c < NUM_CELLS; c++) cell_live[q][c] = 0;
    fence_cycle = 0;
    stale_on_drain = 1'b0;
    desc_steady = 1'b0;
    stale_pulse_cycle = -1;
    stale_met_drain = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) for (int i = 0; i < NUM_DESCS; i++) desc_given_cycle[q][i] = -1;
    purged_writes = 0;
    cells_reclaimed = 0;
    stale_converted = 0;
    data_completions = 1'b0;
    join_read_next = 0;
    join_cpl_next = 0;
    partial_frees = 0;
    joined_pieces = 0;
    join_tail_dropped = 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int c = 0; c < NUM_CELLS; c++) join_cell_owner[q][c] = -1;
      for (int i = 0; i < NUM_DESCS; i++) join_idx_owner[q][i] = -1;
    end
    cbuf_egr_purged_posted_next = '0;
    ctn_egr_fenced_next = 1'b0;
    ctn_egr_unavail_next = '0;
    ctn_egr_purge_next = '0;
    ctn_egr_purge_fence_next = '0;
    answer_allowed = 1'b0;
    purge_dones = 0;
    discards_taken = 0;
    for (int q = 0; q < NUM_PORTS; q++) port_dones[q] = 0;
    source_closed = '0;
    source_blocked = '0;
    own_closed = 1'b0;
    trk_egr_cancel_valid_next = 1'b0;
    trk_egr_cancel_source_next = '0;
    trk_egr_cancel_index_next = '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      chain_open[q] = 0;
      model_bytes[q] = 0;
      stats_bytes[q] = 0;
      stats_stall_cycles[q] = 0;
      writes_enqueued[q] = 0;
      writes_sent[q] = 0;
      fair_bytes[q] = 0;
      for (int i = 0; i < NUM_DESCS; i++) begin
        free_idx[q].push_back(kntb_desc_idx_t'(i));
        idx_busy[q][i] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credit_given_hdr[c]  = 0;
      credit_given_data[c] = 0;
      credit_used_hdr[c]   = 0;
      credit_used_data[c]  = 0;
      credit_hold[c] = 1'b0;
      credit_trickle[c] = 0;
      credit_extra_hdr[c] = 0;
    end

    rst_n = 1'b0;
    rst_n_next = 1'b0;
    ctl_egr_port_cfg_next = '0;
    ctl_egr_port_cfg_next.bdf = BRIDGE_BDF;
    ctl_egr_port_cfg_next.max_payload = 3'd1;
    ctl_egr_port_cfg_next.tag10_enable = 1'b1;
    regs_egr_cfg_next = '0;
    regs_egr_cfg_next.port[PORT].weight[1] = 4'd4;
    regs_egr_cfg_next.port[PORT].weight[2] = 4'd2;
    regs_egr_cfg_next.port[PORT].weight[3] = 4'd1;
    regs_egr_cfg_next.port[PORT].stall_weight = 8'd8;
    regs_egr_cfg_next.port[PORT].stall_threshold = 16'd4096;
    cbuf_egr_split_room = CELL_CNT_W'(pool_room);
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
    ing_egr_posted_enq_seq_next = '0;
    ing_egr_contain_epoch_next = '0;
    ctn_egr_stale_drop_next = '0;
    stale_drops = '{default: 0};
    peer_fenced = '0;
    local_egr_valid = 1'b0;
    local_egr_tlp = '0;
    local_egr_read = 1'b0;
    internal_hold = 1'b0;
    internal_reads_popped = 0;
    internal_reads_sent = 0;
    internal_reads_stopped = 0;
    msix_hold = 1'b0;
    internal_writes_popped = 0;
    internal_writes_sent = 0;
    internal_writes_stopped = 0;
    msix_egr_valid = 1'b0;
    msix_egr_tlp = '0;
    trk_egr_avail = '1;
    trk_egr_avail_second = '1;
    trk_egr_avail_third = '1;
    trk_egr_free_tag = '{generation: 2'd1, index: '0};
    trk_egr_second_tag = '{generation: 2'd1, index: TRK_W'(1)};
    trk_egr_third_tag = '{generation: 2'd1, index: TRK_W'(2)};
    offer_last = '0;
    offer_before = '0;
    alloc_last = 1'b0;
    alloc_before = 1'b0;
    ctl_ntb_tx_ready = 1'b1;
    ctl_ntb_tx_credit = '0;
    ctl_ntb_tx_credit_infinite = '0;
    ctl_ntb_link_up = 1'b1;
    ctl_ntb_hot_reset = 1'b0;
    ctl_ntb_link_up_next = 1'b1;
    ctl_ntb_hot_reset_next = 1'b0;
    desc_gnt_allow = '1;
    cell_gnt_allow = '1;
    repeat (5) @(cycle_done);
    rst_n_next = 1'b1;

    // shares at weights 4:2:1, 256-byte writes
    for (int n = 0; n < FAIR_WARMUP + FAIR_CYCLES; n++) begin
      @(cycle_done);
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
      want  = real'(regs_egr_cfg_next.port[PORT].weight[q]) / 7.0;
      $display("source %0d share %.4f want %.4f", q, share, want);
      if (share > want * 1.05 || share < want * 0.95) share_errors++;
    end
    if (share_errors != 0) fail("weighted shares off by more than 5%");
    if (real'(total) < 0.9 * real'(FAIR_CYCLES) * 64.0)
      fail($sformatf("link utilization too low: %0d bytes in %0d cycles", total, FAIR_CYCLES));

    // mixed traffic, max payload 128, tight credits and backpressure, reads
    // cut at 128 bytes and completions on a 64-byte boundary
    @(cycle_done);
    ctl_egr_port_cfg_next.max_payload = 3'd0;
    ctl_egr_port_cfg_next.max_read_request = 3'd0;
    ctl_egr_port_cfg_next.rcb_128 = 1'b0;
    regs_egr_cfg_next.port[PORT].weight = '0;
    regs_egr_cfg_next.port[PORT].bucket_rate[2] = 8'd64;
    regs_egr_cfg_next.port[PORT].bucket_depth[2] = 16'd1024;
    credit_limit_hdr = 6;
    credit_limit_data = 20;
    gnt_percent = 70;
    ready_percent = 75;
    avail_percent = 80;
    mixed_phase(128);
    check_stats();

    // reads up to 4 KB cut at 512 bytes against a pool that holds one
    // sub-request, completions at max payload 256 on a 128-byte boundary
    @(cycle_done);
    ctl_egr_port_cfg_next.max_payload = 3'd1;
    ctl_egr_port_cfg_next.max_read_request = 3'd2;
    ctl_egr_port_cfg_next.rcb_128 = 1'b1;
    pool_cells = 12;
    pool_room = 12;
    mixed_phase(1024);
    check_stats();
    if (split_reads == 0 || split_completions == 0 || pool_takes == 0 || zero_length_reads == 0)
      fail("mixed traffic did not split reads and completions");

    stall_phases();
    check_stats();
    purge_phase();
    check_cells_free("the purge of posted writes");
    contain_peer_phase();
    stale_phase(1'b0);
    contain_own_phase();
    check_cells_free("the purge of the own port");
    check_stats();
    if (purged_writes == 0) fail("no posted write was purged");
    $display("purged heads freed with their cells: %0d", cells_reclaimed);
    if (cells_reclaimed == 0) fail("no purged head was freed with its cells");

    // back-to-back one-dw tlps of one source and class
    credit_limit_hdr = 64;
    credit_limit_data = 512;
    gnt_percent = 100;
    ready_percent = 100;
    avail_percent = 100;
    cell_gnt_percent = 100;
    repeat (64) @(cycle_done);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real rate;
      @(cycle_done);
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

    // msi-x writes pass internal completions held by their credits
    credit_hold[CLS_CPL] = 1'b1;
    stall_expected = 1'b1;
    msix_before = writes_sent[PORT];
    for (int n = 0; n < 80; n++) enqueue_internal(1'b0);
    repeat (400) @(cycle_done);
    if (internal_queue.size() == 0) fail("internal completions were not held by their credits");
    for (int n = 0; n < 4; n++) enqueue_internal(1'b1);
    repeat (100) @(cycle_done);
    $display("%0d msi-x writes passed %0d held internal completions", writes_sent[PORT] - msix_before,
             internal_queue.size());
    if (writes_sent[PORT] - msix_before != 4 || internal_queue.size() == 0)
      fail("msi-x writes waited behind completions held by their credits");
    credit_hold[CLS_CPL] = 1'b0;
    wait_drain(20000);
    repeat (8) @(cycle_done);
    stall_expected = 1'b0;

    random_state = process::self().get_randstate();
    stand_in_interrupt_phase();
    process::self().set_randstate(random_state);
    prefetch_fill_phase();
    cancel_phase();
    check_stats();
    stale_phase(1'b1);
    check_stats();
    answered_phase();
    check_stats();
    split_answered_phase();
    check_stats();
    random_state = process::self().get_randstate();
    shared_first_phase();
    process::self().set_randstate(random_state);
    check_stats();
    wrap_phase();
    check_stats();
    // the random state is put back so the later phases draw the stimulus they had without this one
    random_state = process::self().get_randstate();
    refence_phase();
    refence_idle_phase();
    stale_drop_phase();
    late_flag_phase();
    flagged_answer_phase();
    process::self().set_randstate(random_state);
    check_stats();
    concurrent_phase();
    partial_phase();
    check_stats();
    crowded_rest_phase();
    check_stats();
    join_phase(JOIN_ROUNDS);
    check_stats();
    join_mark_phase(384, 1'b0);
    check_stats();
    join_mark_phase(448, 1'b0);
    check_cells_free("the marked joins");
    check_stats();
    join_mark_phase(384, 1'b1);
    check_cells_free("the marked join after a cancelled stale drop");
    check_stats();
    $display("cycles %0d tlps %0d pieces %0d split writes %0d", cycle, tlps_sent, pieces_sent,
             split_writes);
    $display("split reads %0d sub-requests %0d zero-length reads %0d reservations %0d", split_reads,
             sub_requests, zero_length_reads, pool_takes);
    $display("split completions %0d pieces starting inside a cell %0d", split_completions,
             shifted_pieces);
    if (split_writes == 0) fail("no posted write was split");
    $display("partial frees of held completions %0d", partial_frees);
    if (partial_frees == 0) fail("no held completion was partly freed");
    random_state = process::self().get_randstate();
    block_peer_phase();
    process::self().set_randstate(random_state);
    check_stats();
    fence_credit_phase();
    random_state = process::self().get_randstate();
    link_reset_phase(1'b0);
    link_reset_phase(1'b1);
    process::self().set_randstate(random_state);
    // the writes removed at the transmit port in the phases above are not counted
    check_stats();
    fence_phase();
    if (stale_drops.sum() != 1) fail($sformatf("%0d stale drops counted, 1 expected", stale_drops.sum()));
    $display("TEST PASSED");
    $finish;
  end

endmodule
