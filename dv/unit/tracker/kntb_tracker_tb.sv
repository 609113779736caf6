module kntb_tracker_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned ENTRIES = TRK_ENTRIES;
  localparam int unsigned RESERVED = TRK_RESERVED_PER_SOURCE;
  localparam int unsigned SHARED = ENTRIES - (NUM_PORTS - 1) * RESERVED;
  localparam int unsigned TIMEOUT_LONG = (1 << TIMEOUT_W) - 1;
  localparam int unsigned TIMEOUT_SHORT = 4096;
  localparam int unsigned DESCS = NUM_DESCS;
  localparam int BLOCK_SOURCE = 2;
  localparam int CONTAIN_GRACE = 8;
  localparam int CONTAIN_LIMIT = 2048;

  logic clk;
  logic rst_n;
  kntb_cfg_t regs_trk_cfg;
  // Sources 0 and 3 use a read completion boundary of 128 bytes, source 2 and the completer one
  // of 64 bytes, so the reads of 0 and 3 are capped and source 2 can hold 60 reads in flight.
  // The exhaustion run clears it to test the reserves alone.
  localparam logic [NUM_PORTS-1:0] RCB_128 = 4'b1001;
  logic [NUM_PORTS-1:0] rcb_128;
  logic [NUM_PORTS-1:0] trk_egr_avail;
  kntb_trk_tag_t trk_egr_free_tag;
  logic [NUM_PORTS-1:0] trk_egr_head_next;
  logic egr_trk_alloc_valid;
  kntb_trk_entry_t egr_trk_alloc_entry;
  logic trk_egr_cancel_valid;
  kntb_port_t trk_egr_cancel_source;
  logic [TRK_W-1:0] trk_egr_cancel_index;
  logic ing_trk_lookup_valid;
  logic trk_ing_lookup_ready;
  kntb_tlp_hdr_t ing_trk_lookup_hdr;
  logic trk_ing_result_valid;
  kntb_trk_result_t trk_ing_result;
  logic ing_trk_op_credit;
  logic ing_trk_held_valid;
  logic ing_trk_held_dropped;
  logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells;
  logic [TRK_W-1:0] ing_trk_held_entry;
  kntb_desc_idx_t ing_trk_held_desc;
  logic ing_trk_lookup_idle;
  logic [NUM_PORTS-1:0] ing_trk_synth_skip;
  logic [NUM_PORTS:0] cbuf_trk_synth_release;
  kntb_port_t [NUM_PORTS:0] cbuf_trk_synth_dest;
  logic [NUM_PORTS-1:0] cbuf_trk_synth_discard;
  logic trk_regs_unanswered;
  logic [NUM_PORTS-1:0] ctn_purge;
  logic [NUM_PORTS-1:0] ctn_purge_fence;
  logic [NUM_PORTS-1:0] trk_ctn_purge_done;
  logic trk_cbuf_split_return_valid;
  logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells;
  kntb_err_event_t trk_regs_err;
  logic [TRK_W:0] trk_regs_allocated;
  logic [TRK_W:0] trk_regs_quarantined;

  kntb_tracker #(
      .PORT(PORT)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_trk_cfg               (regs_trk_cfg),
      .ctl_trk_rcb_128            (rcb_128),
      .trk_egr_avail              (trk_egr_avail),
      .trk_egr_free_tag           (trk_egr_free_tag),
      .trk_egr_head_next          (trk_egr_head_next),
      .egr_trk_alloc_valid        (egr_trk_alloc_valid),
      .egr_trk_alloc_entry        (egr_trk_alloc_entry),
      .trk_egr_cancel_valid       (trk_egr_cancel_valid),
      .trk_egr_cancel_source      (trk_egr_cancel_source),
      .trk_egr_cancel_index       (trk_egr_cancel_index),
      .ing_trk_lookup_valid       (ing_trk_lookup_valid),
      .trk_ing_lookup_ready       (trk_ing_lookup_ready),
      .ing_trk_lookup_hdr         (ing_trk_lookup_hdr),
      .trk_ing_result_valid       (trk_ing_result_valid),
      .trk_ing_result             (trk_ing_result),
      .ing_trk_op_credit          (ing_trk_op_credit),
      .ing_trk_held_valid         (ing_trk_held_valid),
      .ing_trk_held_dropped       (ing_trk_held_dropped),
      .ing_trk_held_cells         (ing_trk_held_cells),
      .ing_trk_held_entry         (ing_trk_held_entry),
      .ing_trk_held_desc          (ing_trk_held_desc),
      .ing_trk_lookup_idle        (ing_trk_lookup_idle),
      .ing_trk_synth_skip         (ing_trk_synth_skip),
      .cbuf_trk_synth_release     (cbuf_trk_synth_release),
      .cbuf_trk_synth_dest        (cbuf_trk_synth_dest),
      .cbuf_trk_synth_discard     (cbuf_trk_synth_discard),
      .ctn_purge                  (ctn_purge),
      .ctn_purge_fence            (ctn_purge_fence),
      .trk_ctn_purge_done         (trk_ctn_purge_done),
      .trk_cbuf_split_return_valid(trk_cbuf_split_return_valid),
      .trk_cbuf_split_return_cells(trk_cbuf_split_return_cells),
      .trk_regs_err               (trk_regs_err),
      .trk_regs_allocated         (trk_regs_allocated),
      .trk_regs_quarantined       (trk_regs_quarantined),
      .trk_regs_unanswered        (trk_regs_unanswered)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // one original read and its sub-requests, as the egress issues them
  class read_c;
    int id;
    int source;
    bit [15:0] requester_id;
    bit [9:0] tag;
    int addr;
    int bytes;
    int subs;
    int sub_start[$];
    int sub_bytes[$];
    int sub_entry[$];
    bit [1:0] sub_generation[$];
    bit sub_short[$];
    longint sub_alloc_time[$];
    int sub_sent[$];
    int sub_held_cells[$];
    bit sub_unreserved[$];
    bit sub_lost[$];
    bit sub_cut[$];
    bit sub_answered[$];
    bit sub_refused[$];
    kntb_cpl_status_e sub_error[$];
    int issued;
    int queued;
    bit ended;
    bit complete;
    bit any_lost;
    bit any_error;
    longint end_time;
    longint quarantine_until;
    bit cancel_due;
    bit cancelled;
    bit cancel_before_end;
    bit cancel_missing_reported;
    bit abandon;
    bit abandoned;
    bit contained;
    longint contain_time;
  endclass

  typedef enum int {
    ENTRY_UNUSED,
    ENTRY_LIVE
  } entry_use_e;

  typedef struct {
    bit expected;
    bit malformed;
    int read_id;
    int sub;
    kntb_tlp_hdr_t hdr;
  } lookup_item_t;

  typedef struct {
    int read_id;
    int entry;
    kntb_trk_result_t result;
    kntb_tlp_hdr_t hdr;
  } held_item_t;

  read_c reads[$];
  int open_read[NUM_PORTS];
  int entry_read[ENTRIES];
  int entry_sub[ENTRIES];
  bit [1:0] entry_generation[ENTRIES];
  lookup_item_t lookups[$];
  held_item_t held[int];
  int desc_free[$];
  int held_return_desc[$];
  bit held_return_dropped[$];
  int held_return_cells[$];
  int held_return_entry[$];
  longint held_return_time[$];
  longint credit_return_time[$];

  // The ingress takes the operations in order, and a built completion takes one of the buffer's
  // descriptors kept for them until its requester has taken it. A requester that withholds its
  // credits keeps them.
  localparam int SYNTH_DESCS = kntb_tracker_pkg::TRK_SYNTH_DESCS;
  bit stream_synth[$];
  int stream_source[$];
  int synth_used;
  int synth_stalls;
  bit stream_stalled;
  longint synth_back[NUM_PORTS][$];
  bit withhold[NUM_PORTS];
  int withheld[NUM_PORTS];
  int unanswered_seen;
  int pending_read[$];
  int pending_sub[$];
  longint pending_time[$];
  int read_by_key[int];
  int late_reads[$];
  int refused_read[$];
  int refused_sub[$];
  int refused_sent;
  int reuse_allocs;
  int contained_first[NUM_PORTS];
  bit purge_finished;
  bit own_purge;
  bit block_purge;
  logic [NUM_PORTS-1:0] purge_request;
  logic [NUM_PORTS-1:0] purge_block_request;
  logic [NUM_PORTS-1:0] excluded_sources;
  int quiet_source;
  bit quiet_all;
  int pool_reserved;
  int pool_held;
  int pool_returned;
  int head_next_allocs;
  logic [NUM_PORTS-1:0] head_next_granted = '0;
  logic [NUM_PORTS-1:0] head_next_before = '0;
  logic [NUM_PORTS-1:0] alloc_before = '0;
  int last_ended_first[NUM_PORTS];
  int live_reads;
  int malformed_sent;
  int tail_rounds;
  int malformed_taken;

  longint now;
  int errors;
  int lookups_sent;
  int unexpected_sent;
  int queued_results;
  int held_results;
  int links;
  int frees;
  int synths;
  int cancels;
  int error_ends;
  int reads_done;
  int late_sent;
  int max_outstanding;
  int abandon_percent;
  int purges;
  int overlap_purges;
  int count_checks;
  read_c log_due;
  bit log_due_valid;
  int held_logs;
  int single_purge_cycles;
  int contained_reads;
  int purge_answers;
  int block_answers;
  int block_other_answers;
  int purge_counted_reads;
  int quarantine_reserve_rounds;
  int block_chains;
  int block_subs;
  bit block_issue;
  int abandoned_reads;
  int error_percent;
  int lost_percent;
  int max_subs;
  int tick_period;
  int tick_phase;
  int quiet_timeouts;
  bit allocs_on;
  bit lookups_on;
  bit new_reads_on;
  bit answers_on;
  bit late_on;
  bit lookups_every_cycle;
  bit purge_open;

  function automatic void error(string message);
    errors++;
    if (errors < 30) $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic bit [1:0] next_generation(bit [1:0] generation);
    return generation == 2'b11 ? 2'b01 : generation + 2'b01;
  endfunction

  function automatic int key(int source, bit [15:0] requester_id, bit [9:0] tag);
    return (source << 26) | (int'(requester_id) << 10) | int'(tag);
  endfunction

  function automatic int held_piece_cells(kntb_tlp_hdr_t hdr);
    if (hdr.tlp_type != TLP_CPLD) return 0;
    return ((hdr.length == 0 ? 1024 : int'(hdr.length)) + 15) / 16;
  endfunction

  function automatic int span(kntb_tlp_hdr_t hdr);
    int dws;
    dws = (hdr.length == 0) ? 1024 : int'(hdr.length);
    return dws * 4 - int'(hdr.lower_addr[1:0]);
  endfunction


  // egress side: a new read split at a max read request size, or the next sub-request
  function automatic read_c new_read(int source);
    read_c r;
    int mrrs;
    int offset;
    int size;
    r = new();
    r.id = reads.size();
    r.source = source;
    r.requester_id = 16'($urandom);
    r.tag = 10'($urandom);
    while (read_by_key.exists(key(source, r.requester_id, r.tag))) r.tag = 10'($urandom);
    case ($urandom_range(
        0, 2
    ))
      0: mrrs = 128;
      1: mrrs = 256;
      default: mrrs = 512;
    endcase
    r.bytes = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 64) :
        $urandom_range(1, mrrs * max_subs);
    r.addr = $urandom_range(0, 4096 - r.bytes);
    offset = 0;
    while (offset < r.bytes) begin
      size = mrrs - ((r.addr + offset) % mrrs);
      if (size > r.bytes - offset) size = r.bytes - offset;
      r.sub_start.push_back(offset);
      r.sub_bytes.push_back(size);
      r.sub_entry.push_back(-1);
      r.sub_generation.push_back(2'b00);
      r.sub_short.push_back($urandom_range(0, 4) == 0);
      r.sub_alloc_time.push_back(0);
      r.sub_sent.push_back(0);
      r.sub_held_cells.push_back(0);
      r.sub_lost.push_back($urandom_range(0, 99) < lost_percent);
      r.sub_answered.push_back(1'b0);
      r.sub_refused.push_back(1'b0);
      r.sub_unreserved.push_back(1'b0);
      r.sub_error.push_back(($urandom_range(0, 99) < error_percent) ? (($urandom_range(0, 1
                            ) == 1) ? CPL_UR : CPL_CA) : CPL_SC);
      // half of the lost sub-requests send their first piece before the completer stops
      r.sub_cut.push_back(r.sub_lost[$] && r.sub_error[$] == CPL_SC && $urandom_range(0, 1) == 1);
      offset += size;
    end
    r.subs = r.sub_start.size();
    foreach (r.sub_lost[k]) r.any_lost |= r.sub_lost[k];
    foreach (r.sub_error[k]) r.any_error |= r.sub_error[k] != CPL_SC;
    r.abandon = $urandom_range(0, 99) < abandon_percent;
    read_by_key[key(source, r.requester_id, r.tag)] = r.id;
    reads.push_back(r);
    live_reads++;
    return r;
  endfunction

  task automatic drive_alloc();
    int source;
    read_c r;
    source = $urandom_range(0, NUM_PORTS - 1);
    if (!trk_egr_avail[source] || excluded_sources[source]) return;
    if (open_read[source] >= 0) begin
      r = reads[open_read[source]];
      if ($urandom_range(0, 3) != 0) return;
    end else begin
      if (!new_reads_on || live_reads >= max_outstanding) return;
      r = new_read(source);
      open_read[source] = r.id;
    end
    drive_sub(r);
  endtask

  // During a block the egress goes on issuing the read of the blocked source whenever an entry is
  // offered, until the cancel arrives. The last sub-request is kept back so that the read is still
  // being issued when the cancel comes.
  task automatic drive_block_sub();
    read_c r;
    if (open_read[BLOCK_SOURCE] < 0 || !trk_egr_avail[BLOCK_SOURCE]) return;
    r = reads[open_read[BLOCK_SOURCE]];
    if (r.issued >= r.subs - 1) return;
    drive_sub(r);
  endtask

  function automatic void drive_sub(read_c r);
    int k;
    kntb_trk_entry_t entry;
    k = r.issued;
    entry = '0;
    entry.source = kntb_port_t'(r.source);
    entry.requester_id = r.requester_id;
    entry.tag = r.tag;
    entry.lower_addr = 7'(r.addr);
    entry.byte_count = 13'(r.bytes);
    entry.attr = 3'(r.id);
    entry.tc = 3'(r.id >> 3);
    entry.chain_first = k == 0;
    entry.chain_last = k == r.subs - 1;
    entry.sub_bytes = 13'(r.sub_bytes[k]);
    egr_trk_alloc_valid = 1'b1;
    egr_trk_alloc_entry = entry;
  endfunction

  // the tag offered is taken: check that its entry is no longer in use
  task automatic record_alloc();
    int index;
    int source;
    read_c r;
    read_c old;
    int k;
    index = int'(trk_egr_free_tag.index);
    source = int'(egr_trk_alloc_entry.source);
    r = reads[open_read[source]];
    k = r.issued;
    if (trk_egr_free_tag.generation != next_generation(entry_generation[index])) begin
      error($sformatf(
            "entry %0d offered with generation %b after %b",
            index,
            trk_egr_free_tag.generation,
            entry_generation[index]
            ));
    end
    if (entry_read[index] >= 0 && !reads[entry_read[index]].abandoned) begin
      old = reads[entry_read[index]];
      if (!old.ended && !old.complete &&
          old.queued < old.sub_start[entry_sub[index]] + old.sub_bytes[entry_sub[index]]) begin
        error($sformatf(
              "entry %0d reused while read %0d is outstanding (sub %0d of %0d, issued %0d, queued %0d of %0d, status %s, sent %0d of %0d)",
              index,
              old.id,
              entry_sub[index],
              old.subs,
              old.issued,
              old.queued,
              old.bytes,
              old.sub_error[entry_sub[index]].name(),
              old.sub_sent[entry_sub[index]],
              old.sub_bytes[entry_sub[index]]
              ));
      end else if (old.ended && (!old.sub_answered[entry_sub[index]] ||
                   old.sub_sent[entry_sub[index]] < old.sub_bytes[entry_sub[index]]) &&
                   now < old.quarantine_until) begin
        error($sformatf(
              "entry %0d reused %0d cycles after read %0d ended, quarantine too short (sub %0d of %0d issued %0d, lost %b, sent %0d of %0d)",
              index,
              now - old.end_time,
              old.id,
              entry_sub[index],
              old.subs,
              old.issued,
              old.sub_lost[entry_sub[index]],
              old.sub_sent[entry_sub[index]],
              old.sub_bytes[entry_sub[index]]
              ));
      end
    end
    entry_read[index] = r.id;
    entry_sub[index] = k;
    entry_generation[index] = trk_egr_free_tag.generation;
    r.sub_entry[k] = index;
    r.sub_generation[k] = trk_egr_free_tag.generation;
    r.sub_alloc_time[k] = now;
    // a later sub-request starts aligned and reserves a cell per 64 bytes of the split-read pool,
    // unless every sub-request before it has finished
    if (k != 0 && head_next_granted[source]) begin
      r.sub_unreserved[k] = 1'b1;
      head_next_allocs++;
    end else if (k != 0) begin
      pool_reserved += (r.sub_bytes[k] + 63) / 64;
    end
    r.issued++;
    if (r.issued == r.subs) open_read[source] = -1;
    if (block_issue) block_subs++;

    // A sub-request issued after its read ended is never answered, except in a block, where the
    // host answers everything issued to it and the tracker must drop it all.
    if ((!r.ended || block_issue) && (!r.sub_lost[k] || r.sub_cut[k])) begin
      pending_read.push_back(r.id);
      pending_sub.push_back(k);
      pending_time.push_back(now + 3);
    end
  endtask

  function automatic bit [9:0] wire_tag(read_c r, int k);
    if (r.sub_short[k]) return 10'(r.sub_entry[k]);
    return {r.sub_generation[k], 8'(r.sub_entry[k])};
  endfunction

  // completer side: the next piece of a sub-request, split at a read completion boundary
  function automatic kntb_tlp_hdr_t piece(read_c r, int k, output bit last, output bit malformed);
    kntb_tlp_hdr_t hdr;
    int address;
    int remaining;
    int rcb;
    int boundary;
    int piece_end;
    address = r.addr + r.sub_start[k] + r.sub_sent[k];
    remaining = r.sub_bytes[k] - r.sub_sent[k];
    rcb = ($urandom_range(0, 1) == 1) ? 128 : 64;
    hdr = '0;
    hdr.tlp_type = TLP_CPLD;
    hdr.tag = wire_tag(r, k);
    hdr.requester_id = 16'($urandom);
    hdr.completer_id = 16'($urandom);
    hdr.poisoned = $urandom_range(0, 15) == 0;
    hdr.byte_count = 13'(remaining);
    hdr.lower_addr = 7'(address);
    hdr.cpl_status = CPL_SC;
    boundary = (address / rcb + 1 + $urandom_range(0, 2)) * rcb;
    if (boundary < address + remaining && $urandom_range(0, 3) != 0) begin
      piece_end = boundary;
    end else begin
      piece_end = address + remaining;
    end
    // Now and then the completer ends a completion off its own 64-byte boundary. The tracker
    // takes it as a CA, while the completer goes on sending the rest of the sub-request.
    malformed = 1'b0;
    if (r.sub_error[k] == CPL_SC && !r.sub_refused[k] && remaining > 8 &&
        (address + remaining) % 64 != 0 &&
        $urandom_range(0, 19) == 0) begin
      piece_end = (address / 4 + $urandom_range(1, (remaining - 1) / 4)) * 4;
      if (piece_end % 64 == 0) piece_end -= 4;
      if (piece_end > address && piece_end < address + remaining) begin
        malformed = 1'b1;
        malformed_sent++;
      end else begin
        piece_end = address + remaining;
      end
    end
    hdr.length = 10'((piece_end + 3) / 4 - address / 4);
    last = piece_end == address + remaining;
    if (malformed) begin
      last = 1'b1;
      r.sub_refused[k] = 1'b1;
      r.sub_sent[k] += piece_end - address;
    end else if (r.sub_error[k] != CPL_SC && (last || $urandom_range(0, 2) == 0)) begin
      hdr.tlp_type = TLP_CPL;
      hdr.length = '0;
      hdr.cpl_status = r.sub_error[k];
      last = 1'b1;
      r.sub_sent[k] = r.sub_bytes[k];
    end else begin
      r.sub_sent[k] += piece_end - address;
    end
    return hdr;
  endfunction

  task automatic drive_answer();
    int pick;
    read_c r;
    int k;
    bit last;
    lookup_item_t item;
    if (refused_read.size() != 0 && $urandom_range(0, 2) == 0) begin
      drive_refused();
      return;
    end
    if (pending_read.size() == 0) return;
    pick = ($urandom_range(0, 1) == 1) ? 0 : $urandom_range(0, pending_read.size() - 1);
    // a request takes longer than this to leave and come back
    if (pending_time[pick] > now) return;
    r = reads[pending_read[pick]];
    k = pending_sub[pick];
    if (r.source == quiet_source || quiet_all) return;
    item.expected = 1'b1;
    item.read_id = r.id;
    item.sub = k;
    item.hdr = piece(r, k, last, item.malformed);
    if (last) r.sub_answered[k] = 1'b1;
    if (item.malformed && !r.sub_lost[k]) begin
      refused_read.push_back(r.id);
      refused_sub.push_back(k);
    end
    if (last || r.sub_cut[k]) begin
      pending_read.delete(pick);
      pending_sub.delete(pick);
      pending_time.delete(pick);
    end
    lookups.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = item.hdr;
    lookups_sent++;
  endtask

  // the rest of a sub-request whose completion was taken as malformed, which must be dropped
  task automatic drive_refused();
    int pick;
    read_c r;
    int k;
    bit last;
    bit malformed;
    lookup_item_t item;
    pick = $urandom_range(0, refused_read.size() - 1);
    r = reads[refused_read[pick]];
    k = refused_sub[pick];
    item.expected = 1'b0;
    item.malformed = 1'b0;
    item.read_id = -1;
    item.sub = 0;
    item.hdr = piece(r, k, last, malformed);
    if (r.sub_sent[k] == r.sub_bytes[k]) begin
      refused_read.delete(pick);
      refused_sub.delete(pick);
    end
    lookups.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = item.hdr;
    refused_sent++;
  endtask

  // completions that no entry expects: never matched, whatever the entry holds
  task automatic drive_unexpected();
    lookup_item_t item;
    read_c r;
    int pick;
    item.expected = 1'b0;
    item.read_id = -1;
    item.sub = 0;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.length = 10'($urandom_range(1, 32));
    item.hdr.byte_count = 13'($urandom_range(4097, 8191));
    item.hdr.lower_addr = 7'($urandom);
    item.hdr.tag = {2'($urandom_range(0, 3)), 8'($urandom)};
    if (pending_read.size() != 0 && $urandom_range(0, 1) == 1) begin
      pick = $urandom_range(0, pending_read.size() - 1);
      r = reads[pending_read[pick]];
      item.hdr.byte_count = 13'(r.sub_bytes[pending_sub[pick]] - r.sub_sent[pending_sub[pick]]);
      if ($urandom_range(0, 1) == 1 || r.sub_short[pending_sub[pick]]) begin
        item.hdr.tag = wire_tag(r, pending_sub[pick]);
        item.hdr.tlp_type = TLP_CPL;
        item.hdr.length = '0;
      end else begin
        item.hdr.tag = {
          next_generation(r.sub_generation[pending_sub[pick]]), 8'(r.sub_entry[pending_sub[pick]])
        };
      end
    end
    lookups.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = item.hdr;
    unexpected_sent++;
  endtask

  // A completion of an old generation of the entry the engine holds, which no read expects. A
  // host answering late can send these in every cycle.
  task automatic drive_walked_entry();
    lookup_item_t item;
    item.expected = 1'b0;
    item.read_id = -1;
    item.sub = 0;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPL;
    item.hdr.byte_count = 13'd4;
    item.hdr.tag = {2'b00, 8'(u_dut.u_control.u_engine.engine_entry_q)};
    lookups.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = item.hdr;
    unexpected_sent++;
  endtask

  // completions of lost sub-requests, sent after their read timed out
  task automatic drive_late();
    lookup_item_t item;
    read_c r;
    bit last;
    if (late_reads.size() == 0) return;
    r = reads[late_reads[0]];
    for (int k = 0; k < r.issued; k++) begin
      if (r.sub_lost[k] && !r.sub_answered[k]) begin
        item.expected = 1'b1;
        item.read_id = r.id;
        item.sub = k;
        item.hdr = piece(r, k, last, item.malformed);
        if (last) r.sub_answered[k] = 1'b1;
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        late_sent++;
        return;
      end
    end
    void'(late_reads.pop_front());
  endtask

  // a completion reaches the requester's queue
  task automatic deliver(read_c r, kntb_trk_result_t result, kntb_tlp_hdr_t hdr, string how);
    int delivered;
    if (r.abandoned) return;
    if (r.ended || r.complete) begin
      error($sformatf("read %0d: %s completion after its end", r.id, how));
      return;
    end
    if (result.lower_addr != 7'(r.addr + r.queued) || result.byte_count != 13'(r.bytes - r.queued))
        begin
      error($sformatf(
            "read %0d: %s completion with byte count %0d and lower address %h, expected %0d and %h",
            r.id,
            how,
            result.byte_count,
            result.lower_addr,
            r.bytes - r.queued,
            7'(r.addr + r.queued)
            ));
    end
    if (hdr.cpl_status != CPL_SC) begin
      r.ended = 1'b1;
      r.end_time = now;
      r.quarantine_until = own_purge ? now : now + 3 * tick_period - 600;
      last_ended_first[r.source] = r.sub_entry[0];
      r.cancel_due = r.issued < r.subs;
      error_ends++;
      live_reads--;
      if (r.any_lost) late_reads.push_back(r.id);
      return;
    end
    delivered = span(hdr);
    if (delivered > int'(hdr.byte_count)) delivered = int'(hdr.byte_count);
    r.queued += delivered;
    if (r.queued == r.bytes) begin
      r.complete = 1'b1;
      reads_done++;
      live_reads--;
    end
  endtask

  function automatic int oldest_open_sub(read_c r);
    int offset;
    offset = 0;
    for (int k = 0; k < r.subs; k++) begin
      if (r.queued < offset + r.sub_bytes[k]) return k;
      offset += r.sub_bytes[k];
    end
    return r.subs - 1;
  endfunction

  task automatic check_lookup_result();
    lookup_item_t item;
    read_c r;
    int desc;
    held_item_t hold;
    if (lookups.size() == 0) begin
      error("lookup result with no lookup outstanding");
      return;
    end
    item = lookups.pop_front();
    if (!item.expected) begin
      if (trk_ing_result.action != TRK_DO_DROP) begin
        error($sformatf(
              "unexpected completion tag %h taken as %s", item.hdr.tag, trk_ing_result.action.name()
              ));
      end
      return;
    end
    r = reads[item.read_id];

    // a malformed completion goes on as a CA without data
    if (item.malformed) begin
      if (trk_ing_result.action != TRK_DO_DROP) begin
        malformed_taken++;
        if (!trk_ing_result.malformed || trk_ing_result.cpl_status != CPL_CA) begin
          error($sformatf("read %0d sub %0d: completion off the boundary taken with status %s",
                          r.id, item.sub, trk_ing_result.cpl_status.name()));
        end
      end
      item.hdr.tlp_type = TLP_CPL;
      item.hdr.length = '0;
      item.hdr.cpl_status = CPL_CA;
    end else if (trk_ing_result.action != TRK_DO_DROP && trk_ing_result.malformed) begin
      error($sformatf("read %0d sub %0d: completion on the boundary taken as malformed", r.id,
                      item.sub));
    end

    if (r.abandoned) begin
      if (r.contained && purge_finished && trk_ing_result.action != TRK_DO_DROP) begin
        error($sformatf(
              "read %0d of a contained requester: completion taken as %s after the purge",
              r.id,
              trk_ing_result.action.name()
              ));
      end
      if (trk_ing_result.action == TRK_DO_HOLD) begin
        held_return_desc.push_back(0);
        held_return_dropped.push_back(1'b1);
        held_return_cells.push_back(held_piece_cells(item.hdr));
        held_return_entry.push_back(r.sub_entry[item.sub]);
        held_return_time.push_back(now + $urandom_range(1, 6));
      end
      return;
    end
    if (trk_ing_result.action == TRK_DO_DROP) begin
      if (!r.ended) error($sformatf("read %0d sub %0d: completion dropped", r.id, item.sub));
      return;
    end
    if (int'(trk_ing_result.source) != r.source || trk_ing_result.requester_id != r.requester_id ||
        trk_ing_result.tag != r.tag) begin
      error($sformatf(
            "read %0d: restored source %0d id %h tag %h",
            r.id,
            trk_ing_result.source,
            trk_ing_result.requester_id,
            trk_ing_result.tag
            ));
    end
    if (int'(trk_ing_result.first) != r.sub_entry[0]) begin
      error($sformatf("read %0d sub %0d: first entry %0d, issued on %0d", r.id, item.sub,
                      trk_ing_result.first, r.sub_entry[0]));
    end
    if (trk_ing_result.byte_count != item.hdr.byte_count + 13'(r.bytes - r.sub_start[item.sub] -
        r.sub_bytes[item.sub])) begin
      error($sformatf(
            "read %0d sub %0d: restored byte count %0d from %0d",
            r.id,
            item.sub,
            trk_ing_result.byte_count,
            item.hdr.byte_count
            ));
    end
    case (trk_ing_result.action)
      TRK_DO_QUEUE: begin
        queued_results++;
        deliver(r, trk_ing_result, item.hdr, "queued");
      end
      TRK_DO_HOLD: begin
        held_results++;
        // the ingress drops a held completion toward a requester it may no longer reach
        if (r.abandon) begin
          if (!r.abandoned) begin
            r.abandoned = 1'b1;
            abandoned_reads++;
            last_ended_first[r.source] = r.sub_entry[0];
            if (!r.ended && !r.complete) live_reads--;
          end
          held_return_desc.push_back(0);
          held_return_dropped.push_back(1'b1);
          held_return_cells.push_back(held_piece_cells(item.hdr));
          held_return_entry.push_back(r.sub_entry[item.sub]);
          held_return_time.push_back(now + $urandom_range(1, 6));
          return;
        end
        if (r.subs == 1) error($sformatf("read %0d of one sub-request held", r.id));
        if (int'(trk_ing_result.entry) != r.sub_entry[item.sub]) begin
          error($sformatf("read %0d sub %0d held on entry %0d", r.id, item.sub, trk_ing_result.entry
                ));
        end
        if (item.hdr.tlp_type == TLP_CPLD) begin
          r.sub_held_cells[item.sub] += (int'(item.hdr.length) + 15) / 16;
          pool_held += (int'(item.hdr.length) + 15) / 16;
        end
        if (r.sub_unreserved[item.sub]) begin
          error($sformatf("read %0d sub %0d held, issued as the head without a reservation", r.id,
                          item.sub));
        end
        if (item.sub == 0 || r.sub_held_cells[item.sub] > (r.sub_bytes[item.sub] + 63) / 64) begin
          error($sformatf("read %0d sub %0d: held cells outside its reservation", r.id, item.sub));
        end
        desc = desc_free.pop_front();
        hold.read_id = r.id;
        hold.entry = r.sub_entry[item.sub];
        hold.result = trk_ing_result;
        hold.hdr = item.hdr;
        held[desc] = hold;
        held_return_desc.push_back(desc);
        held_return_dropped.push_back(1'b0);
        held_return_cells.push_back(0);
        held_return_entry.push_back(hold.entry);
        held_return_time.push_back(now + $urandom_range(1, 6));
      end
      default: error($sformatf("lookup answered with %s", trk_ing_result.action.name()));
    endcase
  endtask

  // Nothing may be queued toward a requester once its purge has detached its queues. Only
  // completions already past the lookup when the pulse came are allowed.
  function automatic void check_not_contained(read_c r, string what);
    if (r.contained && now - r.contain_time > CONTAIN_GRACE) begin
      error($sformatf("read %0d: %s toward contained source %0d, %0d cycles after its purge", r.id,
                      what, r.source, now - r.contain_time));
    end
  endfunction

  task automatic check_operation();
    read_c r;
    held_item_t hold;
    int desc;
    int sub;
    kntb_tlp_hdr_t abort_hdr;
    stream_synth.push_back(trk_ing_result.action == TRK_DO_SYNTH);
    stream_source.push_back(int'(trk_ing_result.source));
    case (trk_ing_result.action)
      TRK_DO_LINK, TRK_DO_FREE: begin
        desc = int'(trk_ing_result.desc_idx);
        if (!held.exists(desc)) begin
          error($sformatf(
                "%s of descriptor %0d that is not held", trk_ing_result.action.name(), desc));
          return;
        end
        hold = held[desc];
        held.delete(desc);
        desc_free.push_back(desc);
        r = reads[hold.read_id];
        if (trk_ing_result.action == TRK_DO_LINK) check_not_contained(r, "linked completion");
        if (int'(trk_ing_result.source) != r.source) begin
          error($sformatf(
                "read %0d: descriptor %0d linked toward %0d", r.id, desc, trk_ing_result.source));
        end
        if (trk_ing_result.action == TRK_DO_LINK) begin
          links++;
          deliver(r, hold.result, hold.hdr, "linked");
        end else begin
          frees++;
          if (!r.ended && !r.abandoned) begin
            error($sformatf("read %0d: held descriptor freed before its end", r.id));
          end
        end
      end
      TRK_DO_SYNTH: begin
        synths++;
        if (!read_by_key.exists(
                key(int'(trk_ing_result.source), trk_ing_result.requester_id, trk_ing_result.tag)
            )) begin
          error($sformatf(
                "error completion for unknown id %h tag %h",
                trk_ing_result.requester_id,
                trk_ing_result.tag
                ));
          return;
        end
        r = reads[read_by_key[key(int'(trk_ing_result.source), trk_ing_result.requester_id,
                                  trk_ing_result.tag)]];
        check_not_contained(r, "error completion");
        // a timeout already under way when the purge pulse came still logs its error event
        if (r.abandoned) begin
          if (r.contained && !own_purge && !block_purge) begin
            log_due = r;
            log_due_valid = 1'b1;
          end
          return;
        end
        if (int'(trk_ing_result.first) != r.sub_entry[0]) begin
          error($sformatf("read %0d: error completion names first entry %0d, issued on %0d", r.id,
                          trk_ing_result.first, r.sub_entry[0]));
        end
        if (block_purge && r.cancel_before_end && !r.cancelled) begin
          error($sformatf(
                "read %0d with a sub-request in flight answered by the block before its cancel", r.id
                ));
        end
        if (own_purge || block_purge) begin
          abort_hdr = '0;
          abort_hdr.cpl_status = CPL_CA;
          deliver(r, trk_ing_result, abort_hdr, block_purge ? "block" : "purge");
          if (block_purge) block_answers++;
          else purge_answers++;
          return;
        end
        if (!r.any_lost)
          error($sformatf("read %0d timed out although every sub-request was answered", r.id));
        if (trk_ing_result.cpl_status != CPL_CA) error("timeout completion status is not CA");
        sub = oldest_open_sub(r);
        if (now - r.sub_alloc_time[sub] < 3 * tick_period - 600 ||
            now - r.sub_alloc_time[sub] > 5 * tick_period + 2000) begin
          error($sformatf(
                "read %0d sub %0d timed out %0d cycles after issue, tick %0d",
                r.id,
                sub,
                now - r.sub_alloc_time[sub],
                tick_period
                ));
        end
        // the error event follows its completion by one cycle
        log_due = r;
        log_due_valid = 1'b1;
        abort_hdr = '0;
        abort_hdr.cpl_status = CPL_CA;
        deliver(r, trk_ing_result, abort_hdr, "timeout");
      end
      default: error($sformatf("operation %s", trk_ing_result.action.name()));
    endcase
  endtask

  // the egress stops the read it is issuing when the cancel names its first sub-request
  task automatic check_cancel();
    int source;
    read_c r;
    source = int'(trk_egr_cancel_source);
    cancels++;
    if (contained_first[source] == int'(trk_egr_cancel_index)) begin
      // a read of a contained requester, which the egress has already dropped
    end else if (open_read[source] >= 0 &&
        reads[open_read[source]].sub_entry[0] == int'(trk_egr_cancel_index)) begin
      r = reads[open_read[source]];
      // a block cancels the read before its error completion leaves
      if (!r.ended && !r.abandoned && !block_purge) begin
        error($sformatf("read %0d cancelled before its end", r.id));
      end
      r.cancelled = 1'b1;
      open_read[source] = -1;
    end else if (last_ended_first[source] != int'(trk_egr_cancel_index)) begin
      error($sformatf(
            "cancel of source %0d index %0d matches no ended read", source, trk_egr_cancel_index));
    end
  endtask

  // outputs of the edge, then the inputs it took
  always @(posedge clk) begin
    if (rst_n) begin
      now++;
      if (log_due_valid) begin
        if (!trk_regs_err.valid || trk_regs_err.code != ERR_TIMEOUT ||
            trk_regs_err.hdr.requester_id != log_due.requester_id ||
            trk_regs_err.hdr.tag != log_due.tag) begin
          error($sformatf("read %0d: no timeout error event with its header", log_due.id));
        end
        check_timeout_log(log_due);
        log_due_valid = 1'b0;
      end else if (trk_regs_err.valid) begin
        error("error event without an error completion");
      end
      if (trk_ing_result_valid) begin
        if (trk_ing_result.lookup) check_lookup_result();
        else check_operation();
      end
      if (trk_regs_unanswered) unanswered_seen++;
      if (egr_trk_alloc_valid) record_alloc();
      // The egress registers head_next and grants one cycle ahead of its allocation, so the
      // next allocation follows the flag of the cycle before this one, less the sources of the
      // allocations of both cycles.
      begin
        logic [NUM_PORTS-1:0] alloc_now;
        alloc_now = '0;
        if (egr_trk_alloc_valid) alloc_now[egr_trk_alloc_entry.source] = 1'b1;
        head_next_granted = head_next_before & ~alloc_before & ~alloc_now;
        head_next_before = trk_egr_head_next;
        alloc_before = alloc_now;
      end
      if (trk_egr_cancel_valid) check_cancel();
      if (trk_cbuf_split_return_valid) begin
        pool_returned += int'(trk_cbuf_split_return_cells);
        if (trk_cbuf_split_return_cells == '0) error("split-read return of no cells");
      end
      if (pool_returned + pool_held > pool_reserved) begin
        error($sformatf(
              "split-read pool: %0d returned and %0d held of %0d reserved",
              pool_returned,
              pool_held,
              pool_reserved
              ));
      end
      if (ing_trk_lookup_valid && !trk_ing_lookup_ready) error("lookup driven while not ready");
      foreach (open_read[s]) begin
        if (open_read[s] >= 0) begin
          if (reads[open_read[s]].cancel_due && now - reads[open_read[s]].end_time > 4000 &&
              !reads[open_read[s]].cancel_missing_reported) begin
            reads[open_read[s]].cancel_missing_reported = 1'b1;
            error($sformatf(
                  "read %0d ended without a cancel of its unissued sub-requests", open_read[s]));
          end
        end
      end
    end
  end

  function automatic void end_strobes();
    egr_trk_alloc_valid = 1'b0;
    ing_trk_lookup_valid = 1'b0;
    ing_trk_op_credit = 1'b0;
    ing_trk_held_valid = 1'b0;
    cbuf_trk_synth_release = '0;
    ctn_purge = '0;
  endfunction

  function automatic void give_back(int source);
    if (withhold[source]) withheld[source]++;
    else synth_back[source].push_back(now + $urandom_range(8, 40));
  endfunction

  function automatic void release_withheld(int source);
    withhold[source] = 1'b0;
    repeat (withheld[source]) synth_back[source].push_back(now + $urandom_range(8, 40));
    withheld[source] = 0;
  endfunction

  // the head of the operation stream, and the descriptors its requesters have taken
  function automatic void drive_stream();
    if (stream_synth.size() != 0) begin
      if (stream_synth[0] && synth_used >= SYNTH_DESCS) begin
        if (!stream_stalled) begin
          synth_stalls++;
          error($sformatf("an error completion toward %0d waits for a built-completion descriptor",
                          stream_source[0]));
        end
        stream_stalled = 1'b1;
      end else begin
        if (stream_synth[0]) begin
          synth_used++;
          give_back(stream_source[0]);
        end
        credit_return_time.push_back(now + $urandom_range(1, 8));
        void'(stream_synth.pop_front());
        void'(stream_source.pop_front());
        stream_stalled = 1'b0;
      end
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (synth_back[s].size() != 0 && synth_back[s][0] <= now) begin
        void'(synth_back[s].pop_front());
        cbuf_trk_synth_release[s] = 1'b1;
        cbuf_trk_synth_dest[s] = kntb_port_t'(s);
        synth_used--;
      end
    end
  endfunction

  // A wait outside cycle() must end the strobes of the last cycle(), or the tracker takes the
  // same lookup, credit or held return again in every cycle of the wait.
  task automatic idle_cycles(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      end_strobes();
    end
  endtask

  task automatic cycle();
    @(negedge clk);
    end_strobes();
    ctn_purge = purge_request;
    ctn_purge_fence = {NUM_PORTS{!block_purge}} & ~purge_block_request;
    purge_request = '0;
    purge_block_request = '0;
    if (block_issue) drive_block_sub();
    else if (allocs_on && $urandom_range(0, 2) != 0) drive_alloc();
    if (lookups_on && trk_ing_lookup_ready && ($urandom_range(0, 3) != 0 || lookups_every_cycle))
        begin
      if (lookups_every_cycle && purge_open) drive_walked_entry();
      else if ($urandom_range(0, 9) == 0) drive_unexpected();
      else if (late_on && $urandom_range(0, 7) == 0) drive_late();
      else if (answers_on) drive_answer();
      if (lookups_every_cycle && !ing_trk_lookup_valid) drive_unexpected();
    end
    drive_stream();
    if (credit_return_time.size() != 0 && credit_return_time[0] <= now) begin
      void'(credit_return_time.pop_front());
      ing_trk_op_credit = 1'b1;
    end
    if (held_return_time.size() != 0 && held_return_time[0] <= now) begin
      void'(held_return_time.pop_front());
      ing_trk_held_valid = 1'b1;
      ing_trk_held_dropped = held_return_dropped.pop_front();
      ing_trk_held_cells = TLP_CELL_CNT_W'(held_return_cells.pop_front());
      ing_trk_held_entry = TRK_W'(held_return_entry.pop_front());
      ing_trk_held_desc = DESC_W'(held_return_desc.pop_front());
    end
  endtask

  // a shorter timeout also shortens the quarantine of entries already in it
  task automatic set_timeout(int unsigned cycles);
    regs_trk_cfg.port[PORT].timeout_cycles = TIMEOUT_W'(cycles);
    tick_period = int'(cycles / 4);
    foreach (reads[i]) begin
      if (reads[i].quarantine_until > now + 3 * tick_period - 600) begin
        reads[i].quarantine_until = now + 3 * tick_period - 600;
      end
    end
  endtask

  function automatic bit all_settled();
    return live_reads == 0 && held.size() == 0 && lookups.size() == 0 && refused_read.size() == 0;
  endfunction

  int used  [NUM_PORTS];
  int stall;
  logic [NUM_PORTS-1:0] contained_sources;

  function automatic int live_reads_of(int source);
    int count;
    count = 0;
    foreach (reads[i]) begin
      if (reads[i].source == source && !reads[i].ended && !reads[i].complete &&
          !reads[i].abandoned) begin
        count++;
      end
    end
    return count;
  endfunction

  // a read of one sub-request from one source, driven for a single cycle
  task automatic issue_single(int source, bit lost);
    idle_cycles(1);
    drive_single(source, lost);
  endtask

  function automatic void drive_single(int source, bit lost);
    read_c r;
    r = new_read(source);
    open_read[source] = r.id;
    r.subs = 1;
    r.bytes = r.sub_bytes[0];
    r.sub_lost[0] = lost;
    r.sub_cut[0] = 1'b0;
    r.any_lost = lost;
    egr_trk_alloc_valid = 1'b1;
    egr_trk_alloc_entry = '0;
    egr_trk_alloc_entry.source = kntb_port_t'(source);
    egr_trk_alloc_entry.requester_id = r.requester_id;
    egr_trk_alloc_entry.tag = r.tag;
    egr_trk_alloc_entry.lower_addr = 7'(r.addr);
    egr_trk_alloc_entry.byte_count = 13'(r.bytes);
    egr_trk_alloc_entry.chain_first = 1'b1;
    egr_trk_alloc_entry.chain_last = 1'b1;
    egr_trk_alloc_entry.sub_bytes = 13'(r.bytes);
  endfunction

  // what trk_egr_avail must show for the entries each source holds
  // In the cycle after an allocation, whose charge is not yet counted, every source needs room
  // for one more entry in each count, as the interface states. pending names that allocation's
  // source, which held_by already counts, or is -1.
  function automatic logic [NUM_PORTS-1:0] expected_avail(int held_by[NUM_PORTS], int pending = -1);
    int total;
    int shared_used;
    int tail_used;
    int counted[NUM_PORTS];
    int more;
    logic [NUM_PORTS-1:0] avail;
    total = 0;
    shared_used = 0;
    tail_used = 0;
    more = (pending >= 0) ? 1 : 0;
    foreach (held_by[s]) begin
      total += held_by[s];
      counted[s] = held_by[s] - ((s == pending) ? 1 : 0);
      if (counted[s] > int'(RESERVED)) shared_used += counted[s] - int'(RESERVED);
      if (tail_source(s)) tail_used += counted[s];
    end
    avail = '0;
    foreach (held_by[s]) begin
      avail[s] = s != PORT && total < int'(ENTRIES) &&
          (counted[s] + more < int'(RESERVED) || shared_used + more < int'(SHARED)) &&
          (!tail_source(s) || tail_used + more < expected_tail_cap());
    end
    return avail;
  endfunction

  function automatic bit tail_source(int source);
    return rcb_128[source] && !rcb_128[PORT];
  endfunction

  // Reads that can leave a tail leave the completion room, all cells but the split-read pool and
  // the posted and non-posted charges (the larger of the reserve and what the host's credits can
  // claim, 120 and 12 cells, 24 and 8 descriptors), room for one more completion of 32 cells and
  // one descriptor, with three cells and one descriptor a tail.
  function automatic int expected_tail_cap();
    int cell_charge[2];
    int desc_charge[2];
    int cells;
    int descs;
    int cap;
    for (int c = 0; c < 2; c++) begin
      cell_charge[c] = int'(regs_trk_cfg.port[PORT].cell_reserve[c]);
      desc_charge[c] = int'(regs_trk_cfg.port[PORT].desc_reserve[c]);
      if (cell_charge[c] == 0) cell_charge[c] = 32;
      if (desc_charge[c] == 0) desc_charge[c] = 16;
    end
    if (cell_charge[0] < 120) cell_charge[0] = 120;
    if (cell_charge[1] < 12) cell_charge[1] = 12;
    if (desc_charge[0] < 24) desc_charge[0] = 24;
    if (desc_charge[1] < 8) desc_charge[1] = 8;
    cells = NUM_CELLS - int'(regs_trk_cfg.port[PORT].split_pool) - cell_charge[0] -
        cell_charge[1];
    descs = NUM_DESCS - 16 - int'(regs_trk_cfg.port[PORT].split_pool) - desc_charge[0] -
        desc_charge[1];
    cap = (cells - 32) / 3;
    if (cells < 32) cap = -1;
    if (descs - 1 < cap) cap = descs - 1;
    if (cap < 1) cap = 1;
    return cap;
  endfunction

  // One source allocates whenever trk_egr_avail offers it an entry, with an idle cycle between
  // allocations when spaced is set and back to back otherwise, and the flags are compared with
  // the model in every cycle. Back to back, the flag must already count the allocation of the
  // cycle before.
  task automatic exhaust(int source, bit spaced);
    logic [NUM_PORTS-1:0] expected;
    logic [NUM_PORTS-1:0] settled;
    bit idle;
    int pending;
    idle = 1'b0;
    pending = -1;
    for (int n = 0; n < 400; n++) begin
      idle_cycles(1);
      expected = expected_avail(used, pending);
      pending = -1;
      if (trk_egr_avail != expected) begin
        error($sformatf(
              "source %0d holds %0d entries: trk_egr_avail %b, expected %b",
              source,
              used[source],
              trk_egr_avail,
              expected
              ));
      end
      settled = expected_avail(used);
      if (!expected[source] && !settled[source]) break;
      if (trk_egr_avail[source] && !idle) begin
        drive_single(source, 1'b0);
        used[source]++;
        pending = source;
        idle = spaced;
      end else begin
        idle = 1'b0;
      end
    end
    idle_cycles(1);
  endtask

  // answer one whole read of a source in a single completion, and check trk_egr_avail in the
  // cycle after its result, since the release is registered twice before it reaches the counts
  task automatic release_one(int source);
    int pick;
    read_c r;
    int k;
    int address;
    lookup_item_t item;
    pick = -1;
    foreach (pending_read[i]) begin
      if (pick < 0 && reads[pending_read[i]].source == source) pick = i;
    end
    if (pick < 0) begin
      error($sformatf("no read of source %0d to answer", source));
      return;
    end
    r = reads[pending_read[pick]];
    k = pending_sub[pick];
    address = r.addr + r.sub_start[k];
    item.expected = 1'b1;
    item.read_id = r.id;
    item.sub = k;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, k);
    item.hdr.byte_count = 13'(r.sub_bytes[k]);
    item.hdr.lower_addr = 7'(address);
    item.hdr.cpl_status = CPL_SC;
    item.hdr.length = 10'((address + r.sub_bytes[k] + 3) / 4 - address / 4);
    r.sub_sent[k] = r.sub_bytes[k];
    r.sub_answered[k] = 1'b1;
    pending_read.delete(pick);
    pending_sub.delete(pick);
    pending_time.delete(pick);

    idle_cycles(1);
    while (!trk_ing_lookup_ready) @(negedge clk);
    lookups.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = item.hdr;
    lookups_sent++;
    @(negedge clk);
    ing_trk_lookup_valid = 1'b0;
    while (!(trk_ing_result_valid && trk_ing_result.lookup)) @(negedge clk);
    // the release reaches the counts two cycles after the result
    @(negedge clk);
    if (trk_egr_avail != expected_avail(used)) begin
      error($sformatf("source %0d: trk_egr_avail %b changed a cycle early, expected %b", source,
                      trk_egr_avail, expected_avail(used)));
    end
    @(negedge clk);
    used[source]--;
    if (trk_egr_avail != expected_avail(used)) begin
      error($sformatf(
            "source %0d released an entry: trk_egr_avail %b, expected %b",
            source,
            trk_egr_avail,
            expected_avail(
                used
            )
            ));
    end
    @(negedge clk);
  endtask

  // a read of two 128-byte sub-requests, so its first entry is held once the first is answered
  function automatic read_c new_pair_read(int source);
    read_c r;
    r = new_read(source);
    r.addr = 0;
    r.bytes = 256;
    r.subs = 2;
    r.sub_start = '{0, 128};
    r.sub_bytes = '{128, 128};
    r.sub_entry = '{-1, -1};
    r.sub_generation = '{2'b00, 2'b00};
    r.sub_short = '{1'b0, 1'b0};
    r.sub_alloc_time = '{0, 0};
    r.sub_sent = '{0, 0};
    r.sub_held_cells = '{0, 0};
    r.sub_lost = '{1'b0, 1'b0};
    r.sub_answered = '{1'b0, 1'b0};
    r.sub_refused = '{1'b0, 1'b0};
    r.sub_unreserved = '{1'b0, 1'b0};
    r.sub_error = '{CPL_SC, CPL_SC};
    r.sub_cut = '{1'b0, 1'b0};
    r.any_lost = 1'b0;
    r.any_error = 1'b0;
    r.abandon = 1'b0;
    return r;
  endfunction

  // answer the first sub-request of a read in one completion
  task automatic answer_first(read_c r);
    int pick;
    lookup_item_t item;
    pick = -1;
    foreach (pending_read[i]) begin
      if (pick < 0 && pending_read[i] == r.id && pending_sub[i] == 0) pick = i;
    end
    if (pick < 0) begin
      error($sformatf("first sub-request of read %0d is not pending", r.id));
      return;
    end
    pending_read.delete(pick);
    pending_sub.delete(pick);
    pending_time.delete(pick);
    item.expected = 1'b1;
    item.read_id = r.id;
    item.sub = 0;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, 0);
    item.hdr.byte_count = 13'(r.sub_bytes[0]);
    item.hdr.lower_addr = 7'(r.addr);
    item.hdr.cpl_status = CPL_SC;
    item.hdr.length = 10'(r.sub_bytes[0] / 4);
    r.sub_sent[0] = r.sub_bytes[0];
    r.sub_answered[0] = 1'b1;
    send_lookup(item);
  endtask

  // One source issues reads of two sub-requests whenever it is offered an entry, and the
  // completer answers only the first of each. The held first entries count against that source,
  // so it stops at its reserve and the shared pool and the other sources keep their reserves.
  task automatic split_reads_hold_firsts(int source);
    read_c r;
    int pairs;
    int wait_cycles;
    pairs = 0;
    while (trk_egr_avail[source] && pairs < int'(ENTRIES)) begin
      r = new_pair_read(source);
      open_read[source] = r.id;
      drive_sub(r);
      idle_cycles(1);
      wait_cycles = 0;
      while (!trk_egr_avail[source] && wait_cycles < 8) begin
        idle_cycles(1);
        wait_cycles++;
      end
      if (!trk_egr_avail[source]) begin
        error($sformatf("source %0d was refused the second sub-request of read %0d", source, r.id));
        break;
      end
      drive_sub(r);
      idle_cycles(1);
      answer_first(r);
      pairs++;
      idle_cycles(3);
    end
    used[source] = 2 * pairs;
    $display("source %0d holds %0d reads with their first sub-requests answered", source, pairs);
    if (used[source] != int'(RESERVED + SHARED)) begin
      error($sformatf("source %0d took %0d entries with held first entries, expected %0d", source,
                      used[source], RESERVED + SHARED));
    end
  endtask

  // one lookup driven alone, with its result checked before the next step
  task automatic send_lookup(lookup_item_t item);
    idle_cycles(1);
    while (!trk_ing_lookup_ready) @(negedge clk);
    lookups.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = item.hdr;
    if (item.expected) lookups_sent++;
    else unexpected_sent++;
    @(negedge clk);
    ing_trk_lookup_valid = 1'b0;
    while (!(trk_ing_result_valid && trk_ing_result.lookup)) @(negedge clk);
    @(negedge clk);
  endtask

  // the whole of one pending sub-request in one completion, taken off the pending list
  function automatic lookup_item_t whole_answer(int pick);
    read_c r;
    int k;
    int address;
    lookup_item_t item;
    r = reads[pending_read[pick]];
    k = pending_sub[pick];
    address = r.addr + r.sub_start[k];
    item.expected = 1'b1;
    item.malformed = 1'b0;
    item.read_id = r.id;
    item.sub = k;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, k);
    item.hdr.byte_count = 13'(r.sub_bytes[k]);
    item.hdr.lower_addr = 7'(address);
    item.hdr.cpl_status = CPL_SC;
    item.hdr.length = 10'((address + r.sub_bytes[k] + 3) / 4 - address / 4);
    r.sub_sent[k] = r.sub_bytes[k];
    r.sub_answered[k] = 1'b1;
    pending_read.delete(pick);
    pending_sub.delete(pick);
    pending_time.delete(pick);
    return item;
  endfunction

  // With the table full, a completion that ends off the completer's boundary ends its read with a
  // CA. Its entry must stay out of the free list until the rest of that sub-request has arrived,
  // so a new read given the same 8-bit tag and the same byte count cannot take that rest.
  task automatic malformed_reuse(int source);
    int pick;
    read_c r;
    read_c fresh;
    int entry;
    int address;
    int piece_end;
    int rest;
    int offered;
    lookup_item_t item;
    pick = -1;
    foreach (pending_read[i]) begin
      r = reads[pending_read[i]];
      address = r.addr + r.sub_start[pending_sub[i]];
      piece_end = (address / 4 + 1) * 4;
      if (piece_end % 64 == 0) piece_end += 4;
      if (pick < 0 && r.source == source && piece_end < address + r.sub_bytes[pending_sub[i]] &&
          (address + r.sub_bytes[pending_sub[i]]) % 64 != 0) begin
        pick = i;
      end
    end
    if (pick < 0) begin
      error($sformatf("no read of source %0d to answer off the boundary", source));
      return;
    end
    r = reads[pending_read[pick]];
    pending_read.delete(pick);
    pending_sub.delete(pick);
    pending_time.delete(pick);
    entry = r.sub_entry[0];
    r.sub_short[0] = 1'b1;
    address = r.addr;
    piece_end = (address / 4 + 1) * 4;
    if (piece_end % 64 == 0) piece_end += 4;
    rest = r.bytes - (piece_end - address);

    // the off-boundary piece, taken as the read's CA
    item.expected = 1'b1;
    item.malformed = 1'b1;
    item.read_id = r.id;
    item.sub = 0;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, 0);
    item.hdr.byte_count = 13'(r.bytes);
    item.hdr.lower_addr = 7'(address);
    item.hdr.cpl_status = CPL_SC;
    item.hdr.length = 10'((piece_end + 3) / 4 - address / 4);
    r.sub_sent[0] = piece_end - address;
    r.sub_refused[0] = 1'b1;
    r.sub_answered[0] = 1'b1;
    malformed_sent++;
    used[source]--;
    send_lookup(item);
    if (!r.ended) error($sformatf("read %0d: off-boundary completion did not end it", r.id));
    idle_cycles(2);
    check_counts(ENTRIES - 3, 1, "after an off-boundary completion");

    // every entry offered is taken by a read that expects exactly the rest
    offered = 0;
    for (int n = 0; n < 40; n++) begin
      idle_cycles(1);
      for (int s = 0; s < NUM_PORTS; s++) begin
        if (!egr_trk_alloc_valid && trk_egr_avail[s]) begin
          drive_single(s, 1'b0);
          fresh = reads[open_read[s]];
          fresh.addr = 0;
          fresh.bytes = rest;
          fresh.sub_bytes[0] = rest;
          fresh.sub_short[0] = 1'b1;
          egr_trk_alloc_entry.lower_addr = '0;
          egr_trk_alloc_entry.byte_count = 13'(rest);
          egr_trk_alloc_entry.sub_bytes = 13'(rest);
          used[s]++;
          offered++;
          reuse_allocs++;
        end
      end
    end
    idle_cycles(2);
    if (offered != 2) begin
      error($sformatf("%0d entries offered after an off-boundary completion", offered));
    end

    // the rest of the old sub-request in one completion, which must be dropped
    item.expected = 1'b0;
    item.malformed = 1'b0;
    item.read_id = -1;
    item.hdr.tag = 10'(entry);
    item.hdr.byte_count = 13'(rest);
    item.hdr.lower_addr = 7'(piece_end);
    item.hdr.length = 10'((address + r.bytes + 3) / 4 - piece_end / 4);
    r.sub_sent[0] = r.bytes;
    refused_sent++;
    send_lookup(item);
    idle_cycles(2);
    check_counts(ENTRIES - 1, 0, "after the rest of a refused sub-request");
  endtask

  // model side of a purge of one port, taken in the cycle its pulse is driven
  task automatic contain_start(int port);
    read_c r;
    if (port == PORT) begin
      own_purge = 1'b1;
      // the port takes nothing more until it is released
      allocs_on = 1'b0;
      answers_on = 1'b0;
      pending_read = {};
      pending_sub = {};
      pending_time = {};
      refused_read = {};
      refused_sub = {};
    end else begin
      excluded_sources[port] = 1'b1;
      if (open_read[port] >= 0) begin
        contained_first[port] = reads[open_read[port]].sub_entry[0];
        open_read[port] = -1;
      end
      foreach (reads[i]) begin
        r = reads[i];
        if (r.source == port && !r.ended && !r.complete && !r.abandoned) begin
          r.abandon   = 1'b1;
          r.abandoned = 1'b1;
          r.contained = 1'b1;
          r.contain_time = now;
          live_reads--;
          contained_reads++;
        end
      end
    end
    purge_request[port] = 1'b1;
  endtask

  // The logged header is that of the error completion the egress sends, which also covers the
  // queued bytes after the requester's last completion boundary, since the egress still holds them.
  task automatic check_timeout_log(read_c r);
    int queued_end;
    int boundary;
    int held_bytes;
    int expected_bytes;
    bit [6:0] expected_addr;
    queued_end = r.addr + r.queued;
    boundary = queued_end - queued_end % (rcb_128[r.source] ? 128 : 64);
    held_bytes = queued_end - ((boundary > r.addr) ? boundary : r.addr);
    expected_bytes = r.bytes - r.queued + held_bytes;
    expected_addr = 7'(queued_end - held_bytes);
    if (held_bytes != 0) held_logs++;
    if (int'(trk_regs_err.hdr.byte_count) != expected_bytes ||
        trk_regs_err.hdr.lower_addr != expected_addr) begin
      error($sformatf(
            "read %0d: timeout logged with byte count %0d at %h, expected %0d at %h",
            r.id,
            trk_regs_err.hdr.byte_count,
            trk_regs_err.hdr.lower_addr,
            expected_bytes,
            expected_addr
            ));
    end
  endtask

  // the status counts against what the model expects to be held
  task automatic check_counts(int allocated, int quarantined, string when);
    if (int'(trk_regs_allocated) != allocated || int'(trk_regs_quarantined) != quarantined) begin
      error($sformatf("%s: %0d entries allocated and %0d in quarantine, expected %0d and %0d",
                      when, trk_regs_allocated, trk_regs_quarantined, allocated, quarantined));
    end
    count_checks++;
  endtask

  task automatic contain_finish();
    purge_finished = 1'b1;
    if (own_purge) begin
      if (live_reads != 0) error($sformatf("%0d reads unanswered after the own purge", live_reads));
      if (held.size() != 0) begin
        error($sformatf("%0d held completions left after the own purge", held.size()));
      end
      foreach (open_read[s]) open_read[s] = -1;
      check_counts(0, 0, "after the own purge");
      own_purge  = 1'b0;
      allocs_on  = 1'b1;
      answers_on = 1'b1;
    end
  endtask

  // a purge of one port by containment, with its done pulse expected within 2,048 cycles
  task automatic contain(int port);
    int wait_cycles;
    // let the inputs driven last take effect before the model changes
    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    contain_start(port);
    cycle();
    wait_cycles = 0;
    while (!trk_ctn_purge_done[port] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
    end
    if (!trk_ctn_purge_done[port]) error($sformatf("purge of port %0d not done", port));
    if (wait_cycles > 2048)
      error($sformatf("purge of port %0d took %0d cycles", port, wait_cycles));
    if (wait_cycles > single_purge_cycles) single_purge_cycles = wait_cycles;
    purges++;
    repeat (4) cycle();
    contain_finish();
  endtask

  // Purges of several ports that overlap, each started the given number of cycles after the
  // first. Every pulse must be answered exactly once and within the time of one pass over the
  // entries from the last pulse of its port, with lookups taking every other cycle. Waiting for
  // the walk of another port to end would take close to two passes. A case that loads the walk
  // with many reads of a purged source is held to the containment limit instead. A port listed
  // twice is first blocked and then fenced while its block walk is open.
  task automatic contain_overlap(int ports[$], int delays[$], int fixed_limit);
    longint pulse_time[NUM_PORTS];
    int done_count[NUM_PORTS];
    int pulse_count[NUM_PORTS];
    int held_at_pulse[NUM_PORTS];
    int limit;
    int elapsed;
    bit all_done;
    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    foreach (done_count[p]) done_count[p] = 0;
    foreach (pulse_count[p]) pulse_count[p] = 0;
    foreach (ports[i]) pulse_count[ports[i]]++;
    elapsed = 0;
    all_done = 1'b0;
    purge_open = 1'b1;
    while (!all_done && elapsed < 6000) begin
      // A later pulse also waits for the edge that takes the inputs of the last cycle, because
      // an entry offered to its source in that cycle is still recorded against the open read.
      if (elapsed != 0 && elapsed inside {delays}) begin
        @(posedge clk);
        #0.5;
      end
      foreach (ports[i]) begin
        if (delays[i] == elapsed) begin
          if (pulse_count[ports[i]] > 1 && i == ports.find_first_index(x) with (x == ports[i])[0])
              begin
            purge_block_request[ports[i]] = 1'b1;
          end
          contain_start(ports[i]);
          pulse_time[ports[i]] = now;
          held_at_pulse[ports[i]] = held.size();
        end
      end
      cycle();
      elapsed++;
      foreach (trk_ctn_purge_done[p]) begin
        if (trk_ctn_purge_done[p]) begin
          done_count[p]++;
          if (!(p inside {ports})) error($sformatf("purge done of port %0d, never purged", p));
          limit = (fixed_limit != 0) ? fixed_limit : 3 * ENTRIES + 2 * held_at_pulse[p];
          $display("overlapping purge of port %0d done %0d cycles after its pulse, limit %0d", p,
                   now - pulse_time[p], limit);
          if (now - pulse_time[p] > limit) begin
            error($sformatf("overlapping purge of port %0d took %0d cycles, limit %0d", p,
                            now - pulse_time[p], limit));
          end
        end
      end
      all_done = 1'b1;
      foreach (ports[i]) begin
        if (done_count[ports[i]] < pulse_count[ports[i]]) all_done = 1'b0;
      end
    end
    purge_open = 1'b0;
    repeat (64) begin
      cycle();
      foreach (trk_ctn_purge_done[p]) begin
        if (trk_ctn_purge_done[p]) done_count[p]++;
      end
    end
    foreach (pulse_count[p]) begin
      if (done_count[p] != pulse_count[p]) begin
        error($sformatf("overlapping purge of port %0d answered %0d times for %0d pulses", p,
                        done_count[p], pulse_count[p]));
      end
    end
    foreach (ports[i]) begin
      purges++;
      overlap_purges++;
    end
    contain_finish();
  endtask

  function automatic bit issued_in_flight(read_c r);
    if (r.issued == 0) return 1'b0;
    return r.queued < r.sub_start[r.issued-1] + r.sub_bytes[r.issued-1];
  endfunction

  // whether an issued sub-request of one of the reads sits on the entry
  function automatic bit holds_entry(read_c list[$], int entry);
    foreach (list[i]) begin
      for (int sub = 0; sub < list[i].issued; sub++) begin
        if (list[i].sub_entry[sub] == entry) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the read of the blocked source has a sub-request in flight and at least two left to issue
  function automatic bit block_ready();
    read_c r;
    if (open_read[BLOCK_SOURCE] < 0) return 1'b0;
    r = reads[open_read[BLOCK_SOURCE]];
    return issued_in_flight(r) && r.issued < r.subs - 1 && !r.ended;
  endfunction

  // a read of the blocked source issued in full and not answered at all, which the block leaves
  // to its completions
  function automatic int block_other();
    read_c r;
    foreach (pending_read[i]) begin
      r = reads[pending_read[i]];
      if (r.source == BLOCK_SOURCE && r.id != open_read[BLOCK_SOURCE] && r.issued == r.subs &&
          !r.ended && !r.complete && !r.abandoned && pending_sub[i] == 0 && r.queued == 0 &&
          r.sub_sent[0] == 0 && now - r.sub_alloc_time[0] < 2000) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A stall block of the own port, with a source issuing a split read whose issued
  // sub-requests the blocked host never answers. Every read still being issued gets one CA
  // for the bytes not yet queued, and its issued entries stay in quarantine. The egress keeps
  // issuing that read until the cancel arrives, and the host answers those sub-requests after
  // the block, which the tracker must drop.

  task automatic block_own();
    read_c r;
    read_c ending[$];
    int wait_cycles;
    bit ready;
    int other;
    lookup_item_t item;
    quiet_source = BLOCK_SOURCE;

    // results and allocations still in flight can change the read, so it is checked again once
    // the tracker has settled
    ready = 1'b0;
    for (int attempt = 0; attempt < 50 && !ready; attempt++) begin
      allocs_on  = 1'b1;
      lookups_on = 1'b1;
      wait_cycles = 0;
      while (wait_cycles < 20000 && !(block_ready() && block_other() >= 0)) begin
        cycle();
        wait_cycles++;
      end
      allocs_on  = 1'b0;
      lookups_on = 1'b0;
      repeat (16) cycle();
      ready = block_ready() && block_other() >= 0;
    end
    if (!ready) begin
      error("no split read with a sub-request in flight for the block");
      allocs_on  = 1'b1;
      lookups_on = 1'b1;
      quiet_source = -1;
      return;
    end
    foreach (open_read[s]) begin
      if (open_read[s] >= 0 && reads[open_read[s]].issued > 0 && !reads[open_read[s]].ended) begin
        ending.push_back(reads[open_read[s]]);
      end
    end

    // A read with a sub-request still in flight is ended from its head, and the cancel must come
    // before the error completion so that no further sub-request joins the read.
    foreach (ending[i]) begin
      if (issued_in_flight(ending[i])) begin
        ending[i].cancel_before_end = 1'b1;
        block_chains++;
      end
    end

    // A read of the same source whose sub-requests were all issued is answered while the block
    // ends the read being issued. It gets that answer unless the walk has already given it a CA.
    other = block_other();
    if (other < 0) error("no read of the blocked source issued in full before the block");

    @(posedge clk);
    #0.5;
    block_purge = 1'b1;
    block_issue = 1'b1;
    purge_request = NUM_PORTS'(1) << PORT;
    cycle();
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
      // the walk state only times the stimulus
      if (other >= 0 && trk_ing_lookup_ready && u_dut.purge_block_hold &&
          holds_entry(ending, int'(u_dut.engine_entry_q))) begin
        item = whole_answer(other);
        other = -1;
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
        block_other_answers++;
      end
    end
    if (other >= 0) error("the block ended no read of the blocked source");
    if (!trk_ctn_purge_done[PORT]) error("block purge not done");
    if (wait_cycles > 2048) error($sformatf("block purge took %0d cycles", wait_cycles));
    repeat (16) cycle();
    block_issue = 1'b0;
    block_purge = 1'b0;
    purges++;
    foreach (ending[i]) begin
      if (!ending[i].ended) begin
        error($sformatf("read %0d being issued at the block has no error completion", ending[i].id));
      end
      if (open_read[ending[i].source] == ending[i].id) begin
        error($sformatf("read %0d being issued at the block was not cancelled", ending[i].id));
      end
    end
    quiet_source = -1;
    allocs_on = 1'b1;
    lookups_on = 1'b1;
  endtask

  // Run until every read issued is answered, ended or abandoned and every answer is looked up.
  task automatic drain_answers(string when);
    stall = 0;
    while ((!all_settled() || pending_read.size() != 0) && stall < 20000) begin
      cycle();
      stall++;
    end
    if (!all_settled() || pending_read.size() != 0) begin
      error($sformatf("reads still outstanding %s", when));
    end
    repeat (20) cycle();
  endtask

  task automatic purge_counted_phase();
    int wait_cycles;
    int contained_before;
    allocs_on = 1'b0;
    answers_on = 1'b0;
    lookups_on = 1'b1;
    quiet_source = -1;
    for (int n = 0; n < 16; n++) issue_single(3, 1'b0);
    idle_cycles(8);
    check_counts(16, 0, "before the purge of a requester");

    // the answers start once the purge holds the requester's entries
    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    contained_before = contained_reads;
    contain_start(3);
    purge_counted_reads = contained_reads - contained_before;
    cycle();
    wait_cycles = 0;
    while (!u_dut.purge_frozen[3] && wait_cycles < 16) begin
      cycle();
      wait_cycles++;
    end
    answers_on = 1'b1;
    wait_cycles = 0;
    while (!trk_ctn_purge_done[3] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
    end
    if (!trk_ctn_purge_done[3]) error("purge of port 3 not done");
    if (wait_cycles > CONTAIN_LIMIT) begin
      error($sformatf("purge of port 3 took %0d cycles", wait_cycles));
    end
    purges++;
    repeat (4) cycle();
    contain_finish();
    drain_answers("after the purge of an answering requester");
    check_counts(0, 0, "after the purge of an answering requester");
    excluded_sources[3] = 1'b0;
    contained_first[3] = -1;
  endtask

  task automatic quarantine_reserve_phase();
    answers_on = 1'b0;
    lookups_on = 1'b0;
    allocs_on = 1'b0;
    rcb_128 = '0;
    idle_cycles(6);
    for (int s = 0; s < NUM_PORTS; s++) used[s] = 0;
    exhaust(0, 1'b0);
    if (used[0] != int'(RESERVED + SHARED)) begin
      error($sformatf("source 0 took %0d entries, expected %0d", used[0], RESERVED + SHARED));
    end
    contain(0);
    idle_cycles(2);
    check_counts(0, RESERVED + SHARED, "after the purge of a requester holding the shared pool");
    exhaust(2, 1'b0);
    exhaust(3, 1'b1);
    idle_cycles(3);
    if (used[2] != int'(RESERVED) || used[3] != int'(RESERVED)) begin
      error($sformatf(
            "sources 2 and 3 took %0d and %0d entries beside a purged requester, expected %0d",
            used[2], used[3], RESERVED));
    end
    quarantine_reserve_rounds++;

    // the late answers of the purged requester free its entries
    answers_on = 1'b1;
    lookups_on = 1'b1;
    drain_answers("after the late answers of a purged requester");
    check_counts(0, 0, "after the late answers of a purged requester");
    excluded_sources[0] = 1'b0;
    contained_first[0] = -1;
  endtask

  // A split read that ends in error while later sub-requests are in flight. The egress issues
  // the next sub-request whenever the split-read pool has cells for it, a few cycles after the
  // tracker gives cells back, and stops at the cancel. No sub-request may leave after the read
  // has ended, except one granted before the cancel reached the egress. The head is answered
  // late and every later sub-request with UR, so the read ends at the splice of the second
  // (case 0), or the head is answered with UR (case 1), or it is never answered and times out
  // (case 2), or the second is made the head and answered with UR (case 3). In case 4 nothing
  // is answered and the source is blocked, which ends the read by the purge walk without an
  // error completion, while the egress of this port goes on issuing it. In case 5 the second
  // sub-request is answered in full and the third sends 64 bytes and then a completion off its
  // boundary, all held, so the head ends with data and the error sits two entries behind it.
  // The sub-requests still in flight at the end are answered afterwards, and the tracker must
  // drop those answers and empty its quarantine. No split-read cells may come back between the
  // end of the read and its cancel.
  localparam int CHASE_SOURCE = 2;
  localparam int CHASE_SUBS = 32;
  localparam int CHASE_SUB_BYTES = 128;
  localparam int CHASE_POOL = 16;
  localparam int CHASE_POOL_DELAY = 3;
  localparam int CHASE_HEAD_DELAY = 300;
  localparam int CHASE_EARLY_DELAY = 40;
  localparam int CHASE_FIRST_PIECE = 64;
  localparam int CHASE_MALFORMED_PIECE = 36;

  int chase_cases;
  int chase_after_end;

  function automatic read_c new_chase_read(int source);
    read_c r;
    r = new_read(source);
    r.addr = 0;
    r.bytes = CHASE_SUBS * CHASE_SUB_BYTES;
    r.subs = CHASE_SUBS;
    r.sub_start.delete();
    r.sub_bytes.delete();
    r.sub_entry.delete();
    r.sub_generation.delete();
    r.sub_short.delete();
    r.sub_alloc_time.delete();
    r.sub_sent.delete();
    r.sub_held_cells.delete();
    r.sub_lost.delete();
    r.sub_answered.delete();
    r.sub_refused.delete();
    r.sub_unreserved.delete();
    r.sub_error.delete();
    r.sub_cut.delete();
    // every sub-request is answered by the phase itself, none from the pending list
    for (int k = 0; k < CHASE_SUBS; k++) begin
      r.sub_start.push_back(k * CHASE_SUB_BYTES);
      r.sub_bytes.push_back(CHASE_SUB_BYTES);
      r.sub_entry.push_back(-1);
      r.sub_generation.push_back(2'b00);
      r.sub_short.push_back(1'b0);
      r.sub_alloc_time.push_back(0);
      r.sub_sent.push_back(0);
      r.sub_held_cells.push_back(0);
      r.sub_lost.push_back(1'b1);
      r.sub_answered.push_back(1'b0);
      r.sub_refused.push_back(1'b0);
      r.sub_unreserved.push_back(1'b0);
      r.sub_error.push_back(CPL_SC);
      r.sub_cut.push_back(1'b0);
    end
    r.any_lost = 1'b0;
    r.any_error = 1'b1;
    r.abandon = 1'b0;
    return r;
  endfunction

  function automatic lookup_item_t chase_answer(read_c r, int k, kntb_cpl_status_e status);
    lookup_item_t item;
    int address;
    address = r.addr + r.sub_start[k];
    item.expected = 1'b1;
    item.malformed = 1'b0;
    item.read_id = r.id;
    item.sub = k;
    item.hdr = '0;
    item.hdr.tag = wire_tag(r, k);
    item.hdr.byte_count = 13'(r.sub_bytes[k]);
    item.hdr.lower_addr = 7'(address);
    item.hdr.cpl_status = status;
    if (status == CPL_SC) begin
      item.hdr.tlp_type = TLP_CPLD;
      item.hdr.length = 10'(r.sub_bytes[k] / 4);
    end else begin
      item.hdr.tlp_type = TLP_CPL;
    end
    r.sub_sent[k] = r.sub_bytes[k];
    r.sub_answered[k] = 1'b1;
    return item;
  endfunction

  // a completion of a sub-request that ends off the completer's boundary, taken as a CA
  function automatic lookup_item_t chase_malformed(read_c r, int k, int bytes);
    lookup_item_t item;
    item = block_late_piece(r, k, bytes, 1'b1);
    item.malformed = 1'b1;
    r.sub_refused[k] = 1'b1;
    r.sub_answered[k] = 1'b1;
    malformed_sent++;
    return item;
  endfunction

  // A block of the own port holds the head of a split read being issued while the completer
  // answers that head. The answer is dropped, because the block's CA covers its bytes, but the
  // bytes count, so the head leaves quarantine with its last byte instead of at the sweep. In
  // case 0 the whole head arrives while the block holds it, in case 1 only its first half, and
  // the rest follows the CA.
  localparam int BLOCK_LATE_SUBS = 3;
  localparam int BLOCK_LATE_SUB_BYTES = 128;
  localparam int BLOCK_LATE_SETTLE = 64;

  int block_late_rounds;

  function automatic read_c new_block_late_read(int source);
    read_c r;
    r = new_read(source);
    r.addr = 0;
    r.bytes = BLOCK_LATE_SUBS * BLOCK_LATE_SUB_BYTES;
    r.subs = BLOCK_LATE_SUBS;
    r.sub_start.delete();
    r.sub_bytes.delete();
    r.sub_entry.delete();
    r.sub_generation.delete();
    r.sub_short.delete();
    r.sub_alloc_time.delete();
    r.sub_sent.delete();
    r.sub_held_cells.delete();
    r.sub_lost.delete();
    r.sub_answered.delete();
    r.sub_refused.delete();
    r.sub_unreserved.delete();
    r.sub_error.delete();
    r.sub_cut.delete();
    // the phase answers every sub-request itself
    for (int k = 0; k < BLOCK_LATE_SUBS; k++) begin
      r.sub_start.push_back(k * BLOCK_LATE_SUB_BYTES);
      r.sub_bytes.push_back(BLOCK_LATE_SUB_BYTES);
      r.sub_entry.push_back(-1);
      r.sub_generation.push_back(2'b00);
      r.sub_short.push_back(1'b0);
      r.sub_alloc_time.push_back(0);
      r.sub_sent.push_back(0);
      r.sub_held_cells.push_back(0);
      r.sub_lost.push_back(1'b1);
      r.sub_answered.push_back(1'b0);
      r.sub_refused.push_back(1'b0);
      r.sub_unreserved.push_back(1'b0);
      r.sub_error.push_back(CPL_SC);
      r.sub_cut.push_back(1'b0);
    end
    r.any_lost = 1'b0;
    r.any_error = 1'b0;
    r.abandon = 1'b0;
    return r;
  endfunction

  // the next bytes of a sub-request in one CplD
  function automatic lookup_item_t block_late_piece(read_c r, int k, int bytes, bit expected);
    lookup_item_t item;
    int address;
    address = r.addr + r.sub_start[k] + r.sub_sent[k];
    item.expected = expected;
    item.malformed = 1'b0;
    item.read_id = expected ? r.id : -1;
    item.sub = k;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, k);
    item.hdr.byte_count = 13'(r.sub_bytes[k] - r.sub_sent[k]);
    item.hdr.lower_addr = 7'(address);
    item.hdr.length = 10'(bytes / 4);
    item.hdr.cpl_status = CPL_SC;
    r.sub_sent[k] += bytes;
    r.sub_answered[k] = r.sub_sent[k] == r.sub_bytes[k];
    return item;
  endfunction

  task automatic block_late_phase(int variant);
    read_c r;
    lookup_item_t item;
    lookup_item_t rest[$];
    int head;
    int wait_cycles;
    bit sent;
    allocs_on  = 1'b0;
    lookups_on = 1'b0;
    answers_on = 1'b0;
    idle_cycles(8);
    r = new_block_late_read(BLOCK_SOURCE);
    open_read[BLOCK_SOURCE] = r.id;

    // two sub-requests issued and the third kept back, so the read is still being issued
    wait_cycles = 0;
    while (r.issued < BLOCK_LATE_SUBS - 1 && wait_cycles < 100) begin
      cycle();
      wait_cycles++;
      if (r.issued < BLOCK_LATE_SUBS - 1 && trk_egr_avail[BLOCK_SOURCE]) drive_sub(r);
    end
    if (r.issued != BLOCK_LATE_SUBS - 1) begin
      error($sformatf("block late case %0d: %0d sub-requests issued", variant, r.issued));
      return;
    end
    idle_cycles(8);
    head = r.sub_entry[0];

    // the answer of the head is offered while the block holds it, as timed by the walk state
    @(posedge clk);
    #0.5;
    block_purge   = 1'b1;
    purge_request = NUM_PORTS'(1) << PORT;
    sent = 1'b0;
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
      if (!sent && trk_ing_lookup_ready && u_dut.u_control.u_engine.walk_chain_q &&
          u_dut.engine_q == kntb_tracker_pkg::ENG_PURGE_LINK && int'(u_dut.engine_entry_q) == head) begin
        item = block_late_piece(r, 0, (variant == 0) ? BLOCK_LATE_SUB_BYTES :
                                BLOCK_LATE_SUB_BYTES / 2, 1'b0);
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
        sent = 1'b1;
      end
    end
    if (!sent) error($sformatf("block late case %0d: the block never held the head", variant));
    if (!trk_ctn_purge_done[PORT]) error($sformatf("block late case %0d: block not done", variant));
    repeat (16) cycle();
    block_purge = 1'b0;
    if (!r.ended) error($sformatf("block late case %0d: read %0d has no CA", variant, r.id));
    if (open_read[BLOCK_SOURCE] == r.id) begin
      error($sformatf("block late case %0d: read %0d was not cancelled", variant, r.id));
      open_read[BLOCK_SOURCE] = -1;
    end

    // the completer sends the rest of what was issued, which is dropped
    if (r.sub_sent[0] < r.sub_bytes[0]) begin
      rest.push_back(block_late_piece(r, 0, r.sub_bytes[0] - r.sub_sent[0], 1'b1));
    end
    rest.push_back(block_late_piece(r, 1, r.sub_bytes[1], 1'b1));
    wait_cycles = 0;
    while ((rest.size() != 0 || lookups.size() != 0) && wait_cycles < 200) begin
      cycle();
      wait_cycles++;
      if (rest.size() != 0 && trk_ing_lookup_ready) begin
        item = rest.pop_front();
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
      end
    end

    // far short of a sweep, every entry of the read is free again
    repeat (BLOCK_LATE_SETTLE) cycle();
    if (trk_regs_allocated != '0 || trk_regs_quarantined != '0 || held.size() != 0) begin
      error($sformatf(
            "block late case %0d: %0d entries allocated and %0d in quarantine after the last byte, head entry %0d %s",
            variant, trk_regs_allocated, trk_regs_quarantined, head,
            u_dut.status_q[head].state.name()));
    end
    block_late_rounds++;
  endtask

  // Reads toward the own port whose sub-requests were all issued, and which the host leaves
  // unanswered, each get one CA from the block within the containment limit. Their entries
  // wait in quarantine until the host answers after all. In the second round the host starts
  // answering as the block begins, so a read gets its data when it arrives before the walk.
  localparam int SILENT_SINGLES = 12;
  localparam int SILENT_SPLITS = 3;
  localparam int SILENT_SOURCES[3] = '{0, 2, 3};

  int block_silent_rounds;
  int block_silent_cycles;
  int block_silent_answered;

  task automatic block_silent_phase(int variant);
    read_c silent[$];
    read_c splits[$];
    read_c r;
    lookup_item_t rest[$];
    lookup_item_t item;
    int source;
    int wait_cycles;
    int quarantined;
    allocs_on  = 1'b0;
    answers_on = 1'b0;
    lookups_on = 1'b1;
    quiet_source = -1;
    idle_cycles(8);

    // single reads answered later by the host model, and split reads answered by the phase
    for (int n = 0; n < SILENT_SINGLES; n++) begin
      source = SILENT_SOURCES[n % 3];
      issue_single(source, 1'b0);
      silent.push_back(reads[open_read[source]]);
    end
    for (int n = 0; n < SILENT_SPLITS; n++) begin
      source = SILENT_SOURCES[n];
      idle_cycles(2);
      r = new_block_late_read(source);
      open_read[source] = r.id;
      wait_cycles = 0;
      while (r.issued < BLOCK_LATE_SUBS && wait_cycles < 100) begin
        if (trk_egr_avail[source]) drive_sub(r);
        cycle();
        wait_cycles++;
      end
      if (r.issued != BLOCK_LATE_SUBS) begin
        error($sformatf("silent block %0d: %0d sub-requests of read %0d issued", variant, r.issued,
                        r.id));
      end
      silent.push_back(r);
      splits.push_back(r);
    end
    idle_cycles(8);
    check_counts(SILENT_SINGLES + SILENT_SPLITS * BLOCK_LATE_SUBS, 0, "before the silent block");

    @(posedge clk);
    #0.5;
    block_purge   = 1'b1;
    purge_request = NUM_PORTS'(1) << PORT;
    if (variant == 1) answers_on = 1'b1;
    cycle();
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
    end
    if (!trk_ctn_purge_done[PORT]) error($sformatf("silent block %0d: block not done", variant));
    if (wait_cycles > CONTAIN_LIMIT) begin
      error($sformatf("silent block %0d: block took %0d cycles", variant, wait_cycles));
    end
    if (wait_cycles > block_silent_cycles) block_silent_cycles = wait_cycles;
    repeat (16) cycle();
    block_purge = 1'b0;

    // every read is answered in full or ended by exactly one CA, which the model counts
    quarantined = 0;
    foreach (silent[i]) begin
      if (!silent[i].ended && !silent[i].complete) begin
        error($sformatf("silent block %0d: read %0d has no CA after the block", variant,
                        silent[i].id));
      end
      if (silent[i].complete) block_silent_answered++;
      if (silent[i].ended) quarantined += silent[i].issued;
    end
    if (variant == 0) begin
      check_counts(0, quarantined, "after the silent block");
    end

    // the host answers after all, and every byte is dropped as late
    answers_on = 1'b1;
    foreach (splits[i]) begin
      for (int k = 0; k < BLOCK_LATE_SUBS; k++) begin
        rest.push_back(block_late_piece(splits[i], k, BLOCK_LATE_SUB_BYTES, 1'b1));
      end
      if (open_read[splits[i].source] == splits[i].id) open_read[splits[i].source] = -1;
    end
    wait_cycles = 0;
    while ((rest.size() != 0 || lookups.size() != 0) && wait_cycles < 400) begin
      cycle();
      wait_cycles++;
      if (rest.size() != 0 && trk_ing_lookup_ready && !ing_trk_lookup_valid) begin
        item = rest.pop_front();
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
      end
    end
    drain_answers("after the silent block");
    repeat (BLOCK_LATE_SETTLE) cycle();
    check_counts(0, 0, "after the late answers of the silent block");
    allocs_on = 1'b1;
    block_silent_rounds++;
  endtask

  // A head that finishes after the block walk has passed its successor must not move its read
  // behind the walk. Its data is queued and the walk answers the rest of the read when it
  // reaches the head, which free entries scattered by the earlier phases let the phase find.
  localparam int BEHIND_READS = 16;

  int block_behind_rounds;

  task automatic block_behind_phase();
    read_c candidates[$];
    read_c r;
    read_c pick;
    lookup_item_t item;
    lookup_item_t rest[$];
    int source;
    int start;
    int walked;
    int head_offset;
    int next_offset;
    int gap;
    int wait_cycles;
    bit sent;
    allocs_on  = 1'b0;
    answers_on = 1'b0;
    lookups_on = 1'b1;
    quiet_source = -1;
    idle_cycles(8);
    for (int n = 0; n < BEHIND_READS; n++) begin
      source = SILENT_SOURCES[n % 3];
      idle_cycles(2);
      r = new_block_late_read(source);
      open_read[source] = r.id;
      wait_cycles = 0;
      while (r.issued < BLOCK_LATE_SUBS && wait_cycles < 100) begin
        if (trk_egr_avail[source]) drive_sub(r);
        cycle();
        wait_cycles++;
      end
      if (r.issued != BLOCK_LATE_SUBS) error($sformatf("behind block: read %0d not issued", r.id));
      candidates.push_back(r);
    end
    idle_cycles(8);

    @(posedge clk);
    #0.5;
    block_purge   = 1'b1;
    purge_request = NUM_PORTS'(1) << PORT;
    cycle();

    // the walk state only times the stimulus
    wait_cycles = 0;
    while (!u_dut.u_control.u_engine.u_scope.walk_scope_q[PORT] && wait_cycles < 50) begin
      cycle();
      wait_cycles++;
    end
    start = int'(u_dut.u_control.u_engine.u_scope.block_walk_start);
    pick = null;
    gap = 0;
    foreach (candidates[i]) begin
      head_offset = (candidates[i].sub_entry[0] - start + int'(ENTRIES)) % int'(ENTRIES);
      next_offset = (candidates[i].sub_entry[1] - start + int'(ENTRIES)) % int'(ENTRIES);
      if (head_offset - next_offset > gap) begin
        gap = head_offset - next_offset;
        pick = candidates[i];
      end
    end
    if (pick == null || gap < 16) begin
      error($sformatf("behind block: no second sub-request lies well ahead of its head, gap %0d", gap
            ));
    end
    sent = 1'b0;
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
      if (pick != null && !sent && trk_ing_lookup_ready && !ing_trk_lookup_valid) begin
        walked = (int'(u_dut.u_control.u_engine.u_scope.purge_index_q) - start + int'(ENTRIES)) %
            int'(ENTRIES);
        head_offset = (pick.sub_entry[0] - start + int'(ENTRIES)) % int'(ENTRIES);
        next_offset = (pick.sub_entry[1] - start + int'(ENTRIES)) % int'(ENTRIES);
        if (walked > next_offset + 2 && walked + 8 < head_offset) begin
          item = block_late_piece(pick, 0, BLOCK_LATE_SUB_BYTES, 1'b1);
          lookups.push_back(item);
          ing_trk_lookup_valid = 1'b1;
          ing_trk_lookup_hdr   = item.hdr;
          lookups_sent++;
          sent = 1'b1;
        end
      end
    end
    if (!trk_ctn_purge_done[PORT]) error("behind block: block not done");
    if (wait_cycles > CONTAIN_LIMIT) begin
      error($sformatf("behind block: block took %0d cycles", wait_cycles));
    end
    repeat (16) cycle();
    block_purge = 1'b0;
    if (!sent) error("behind block: the head's answer was never sent behind the walk");

    // the head's data first, then one CA for the rest
    if (pick != null && (pick.queued != BLOCK_LATE_SUB_BYTES || !pick.ended)) begin
      error($sformatf("behind block: read %0d queued %0d bytes and ended %b", pick.id, pick.queued,
                      pick.ended));
    end
    foreach (candidates[i]) begin
      if (!candidates[i].ended) begin
        error($sformatf("behind block: read %0d has no CA after the block", candidates[i].id));
      end
    end

    // the rest comes late and is dropped
    foreach (candidates[i]) begin
      for (int k = (candidates[i] == pick) ? 1 : 0; k < BLOCK_LATE_SUBS; k++) begin
        rest.push_back(block_late_piece(candidates[i], k, BLOCK_LATE_SUB_BYTES, 1'b1));
      end
      if (open_read[candidates[i].source] == candidates[i].id) begin
        open_read[candidates[i].source] = -1;
      end
    end
    wait_cycles = 0;
    while ((rest.size() != 0 || lookups.size() != 0) && wait_cycles < 1000) begin
      cycle();
      wait_cycles++;
      if (rest.size() != 0 && trk_ing_lookup_ready && !ing_trk_lookup_valid) begin
        item = rest.pop_front();
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
      end
    end
    repeat (BLOCK_LATE_SETTLE) cycle();
    check_counts(0, 0, "after the late answers of the behind block");
    allocs_on = 1'b1;
    block_behind_rounds++;
  endtask

  // The egress makes its last grant toward a blocked host in the cycle after it registers the
  // block pulse, so that allocation reaches the tracker two cycles after the pulse. It is driven
  // at the entry the walk starts from, with the engine already holding that entry from the last
  // walk, and the walk must still answer it. An empty block puts the engine on the walk's index,
  // and single reads then bring that entry to the head of the free FIFO.
  localparam int ALLOC_SOURCE = 0;
  localparam int ALLOC_DELAYS = 3;

  int block_alloc_rounds;

  task automatic block_alloc_phase(int delay);
    read_c r;
    int start;
    int wait_cycles;
    bit placed;
    allocs_on  = 1'b0;
    answers_on = 1'b1;
    lookups_on = 1'b1;
    quiet_source = -1;
    drain_answers("before the block allocation");

    // empty block
    @(posedge clk);
    #0.5;
    block_purge   = 1'b1;
    purge_request = NUM_PORTS'(1) << PORT;
    cycle();
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
    end
    if (!trk_ctn_purge_done[PORT]) begin
      error($sformatf("block allocation %0d: empty block not done", delay));
    end
    repeat (16) cycle();
    block_purge = 1'b0;

    // the walk state only times the stimulus
    placed = 1'b0;
    start = -1;
    for (int n = 0; n < 2 * int'(ENTRIES) && !placed; n++) begin
      start = int'(u_dut.u_control.u_engine.u_scope.purge_index_q);
      placed = int'(trk_egr_free_tag.index) == start && int'(u_dut.engine_entry_q) == start &&
          u_dut.engine_q == kntb_tracker_pkg::ENG_IDLE &&
          !u_dut.u_control.u_engine.sweep_active_q && trk_egr_avail[ALLOC_SOURCE];
      if (!placed) begin
        if (trk_egr_avail[ALLOC_SOURCE]) issue_single(ALLOC_SOURCE, 1'b0);
        drain_answers("while placing the block allocation");
      end
    end
    if (!placed) begin
      error($sformatf("block allocation %0d: walk start never reached the free FIFO head", delay));
    end

    // the block, and the allocation delay cycles after its pulse
    @(posedge clk);
    #0.5;
    block_purge   = 1'b1;
    purge_request = NUM_PORTS'(1) << PORT;
    lookups_on = 1'b0;
    answers_on = 1'b0;
    cycle();
    repeat (delay) cycle();
    drive_single(ALLOC_SOURCE, 1'b0);
    r = reads[open_read[ALLOC_SOURCE]];
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
    end
    if (!trk_ctn_purge_done[PORT]) error($sformatf("block allocation %0d: block not done", delay));
    if (wait_cycles > CONTAIN_LIMIT) begin
      error($sformatf("block allocation %0d: block took %0d cycles", delay, wait_cycles));
    end
    repeat (16) cycle();
    block_purge = 1'b0;
    if (r.sub_entry[0] != start) begin
      error($sformatf("block allocation %0d: read %0d took entry %0d, the walk started at %0d",
                      delay, r.id, r.sub_entry[0], start));
    end
    if (!r.ended) begin
      error($sformatf("block allocation %0d: read %0d at entry %0d has no CA after the block",
                      delay, r.id, r.sub_entry[0]));
    end

    // the host answers after all, and the bytes are dropped as late
    lookups_on = 1'b1;
    answers_on = 1'b1;
    drain_answers("after the block allocation");
    repeat (BLOCK_LATE_SETTLE) cycle();
    check_counts(0, 0, "after the late answer of the block allocation");
    allocs_on = 1'b1;
    block_alloc_rounds++;
  endtask

  // Completions that the host sent before its fence, and that still wait in the ingress when
  // the tracker takes the pulse of its own fence purge, are forwarded. The ingress model holds
  // its drain flag low until it has offered them all, one in every cycle the tracker takes one.
  localparam int FENCE_DRAIN_SOURCE = 3;
  localparam int FENCE_DRAIN_READS = 6;

  int fence_drain_rounds;

  task automatic fence_drain_phase();
    lookup_item_t backlog[$];
    lookup_item_t item;
    int first_read;
    int wait_cycles;
    int pick;
    allocs_on  = 1'b0;
    lookups_on = 1'b0;
    answers_on = 1'b0;
    idle_cycles(8);
    first_read = reads.size();
    for (int n = 0; n < FENCE_DRAIN_READS; n++) issue_single(FENCE_DRAIN_SOURCE, 1'b0);
    idle_cycles(8);

    // the answers are in the header queue of the ingress as the fence rises
    pick = 0;
    while (pick < pending_read.size()) begin
      if (pending_read[pick] >= first_read) backlog.push_back(whole_answer(pick));
      else pick++;
    end
    if (backlog.size() != FENCE_DRAIN_READS) begin
      error($sformatf("fence drain: %0d answers waiting, expected %0d", backlog.size(),
                      FENCE_DRAIN_READS));
    end
    ing_trk_lookup_idle = 1'b0;
    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    contain_start(PORT);
    wait_cycles = 0;
    while (!trk_ctn_purge_done[PORT] && wait_cycles < 4000) begin
      cycle();
      wait_cycles++;
      if (backlog.size() != 0 && trk_ing_lookup_ready) begin
        item = backlog.pop_front();
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
      end else if (backlog.size() == 0) begin
        ing_trk_lookup_idle = 1'b1;
      end
    end
    if (!trk_ctn_purge_done[PORT]) error("fence drain: purge of the own port not done");
    repeat (8) cycle();
    for (int id = first_read; id < reads.size(); id++) begin
      if (!reads[id].complete) begin
        error($sformatf("fence drain: read %0d %s although its answer was sent before the fence",
                        id, reads[id].ended ? "answered with a CA" : "not answered"));
      end
    end
    if (trk_regs_allocated != '0 || trk_regs_quarantined != '0) begin
      error($sformatf("fence drain: %0d entries allocated and %0d in quarantine after the purge",
                      trk_regs_allocated, trk_regs_quarantined));
    end
    purge_finished = 1'b1;
    own_purge = 1'b0;
    foreach (open_read[s]) open_read[s] = -1;
    fence_drain_rounds++;
  endtask

  // A block walk of the own port is open when the port is reset. Before the fence the host has
  // answered the second sub-request and then the head of six reads, so six splice jobs wait
  // behind the walk, and the ingress still holds the same answers for more reads when the fence
  // pulse comes. The tracker must take that backlog in at least every other cycle, so that its
  // fence walk does not wait for the block walk to end. Every answered read then gets its two
  // sub-requests and one CA for the third.
  localparam int BACKLOG_SOURCE = 2;
  localparam int BACKLOG_READS = 24;
  localparam int BACKLOG_JOBS = kntb_tracker_pkg::TRK_JOB_DEPTH - 2;
  localparam int BACKLOG_AHEAD = 64;
  localparam int BACKLOG_ALLOWANCE = 16;

  int block_backlog_rounds;
  int block_backlog_wait;

  // entries the walk still has to reach before the first two sub-requests of the read
  function automatic int backlog_margin(read_c r, int start);
    int walked;
    int first;
    int second;
    walked = (int'(u_dut.u_control.u_engine.u_scope.purge_index_q) - start + int'(ENTRIES)) %
        int'(ENTRIES);
    first = (r.sub_entry[0] - start + int'(ENTRIES)) % int'(ENTRIES);
    second = (r.sub_entry[1] - start + int'(ENTRIES)) % int'(ENTRIES);
    return ((first < second) ? first : second) - walked;
  endfunction

  task automatic block_backlog_phase();
    read_c candidates[$];
    read_c early[$];
    read_c late[$];
    read_c r;
    bit answered[int];
    lookup_item_t backlog[$];
    lookup_item_t item;
    int start;
    int wait_cycles;
    int done_count;
    int backlog_size;
    longint pulse_time;
    longint last_taken;
    longint done_time;
    allocs_on  = 1'b0;
    answers_on = 1'b0;
    lookups_on = 1'b0;
    quiet_source = -1;
    idle_cycles(8);
    for (int n = 0; n < BACKLOG_READS; n++) begin
      idle_cycles(2);
      r = new_block_late_read(BACKLOG_SOURCE);
      open_read[BACKLOG_SOURCE] = r.id;
      wait_cycles = 0;
      while (r.issued < BLOCK_LATE_SUBS && wait_cycles < 100) begin
        if (trk_egr_avail[BACKLOG_SOURCE]) drive_sub(r);
        cycle();
        wait_cycles++;
      end
      if (r.issued != BLOCK_LATE_SUBS) error($sformatf("block backlog: read %0d not issued", r.id));
      candidates.push_back(r);
    end
    open_read[BACKLOG_SOURCE] = -1;
    idle_cycles(8);

    // the block
    @(posedge clk);
    #0.5;
    purge_block_request[PORT] = 1'b1;
    contain_start(PORT);
    cycle();
    wait_cycles = 0;
    while (!u_dut.u_control.u_engine.u_scope.walk_scope_q[PORT] && wait_cycles < 50) begin
      cycle();
      wait_cycles++;
    end

    // the walk state only picks reads that it will not reach before the fence joins it
    start = int'(u_dut.u_control.u_engine.u_scope.block_walk_start);
    foreach (candidates[i]) begin
      if (backlog_margin(candidates[i], start) >= BACKLOG_AHEAD) begin
        if (early.size() < BACKLOG_JOBS) early.push_back(candidates[i]);
        else late.push_back(candidates[i]);
        answered[candidates[i].id] = 1'b1;
      end
    end
    if (early.size() != BACKLOG_JOBS || late.size() == 0) begin
      error($sformatf("block backlog: %0d and %0d reads lie ahead of the walk", early.size(),
                      late.size()));
    end
    foreach (early[i]) send_lookup(chase_answer(early[i], 1, CPL_SC));
    foreach (early[i]) send_lookup(chase_answer(early[i], 0, CPL_SC));
    repeat (2) cycle();
    if (int'(u_dut.job_count) != BACKLOG_JOBS || trk_ing_lookup_ready) begin
      error($sformatf("block backlog: %0d jobs wait behind the walk at the fence, lookup ready %b",
                      u_dut.job_count, trk_ing_lookup_ready));
    end

    // the fence, with the answers of the other reads still in the ingress
    foreach (late[i]) backlog.push_back(chase_answer(late[i], 1, CPL_SC));
    foreach (late[i]) backlog.push_back(chase_answer(late[i], 0, CPL_SC));
    backlog_size = backlog.size();
    ing_trk_lookup_idle = 1'b0;
    @(posedge clk);
    #0.5;
    contain_start(PORT);
    pulse_time = now;
    last_taken = now;
    done_time = now;
    done_count = 0;
    wait_cycles = 0;
    while (done_count < 2 && wait_cycles < 6000) begin
      cycle();
      wait_cycles++;
      if (trk_ctn_purge_done[PORT]) begin
        done_count++;
        done_time = now;
      end
      if (backlog.size() != 0 && trk_ing_lookup_ready) begin
        item = backlog.pop_front();
        lookups.push_back(item);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = item.hdr;
        lookups_sent++;
        last_taken = now;
      end else if (backlog.size() == 0) begin
        ing_trk_lookup_idle = 1'b1;
      end
    end
    repeat (40) begin
      cycle();
      if (trk_ctn_purge_done[PORT]) done_count++;
    end
    block_backlog_wait = int'(last_taken - pulse_time);
    $display("block backlog: %0d completions taken %0d cycles after the fence pulse, limit %0d",
             backlog_size, block_backlog_wait, 2 * backlog_size + BACKLOG_ALLOWANCE);
    $display("block backlog: both purges answered %0d cycles after the fence pulse",
             done_time - pulse_time);
    if (block_backlog_wait > 2 * backlog_size + BACKLOG_ALLOWANCE) begin
      error($sformatf("block backlog: the ingress drained %0d completions in %0d cycles",
                      backlog_size, block_backlog_wait));
    end
    if (done_count != 2) error($sformatf("block backlog: %0d answers to two purges", done_count));
    if (done_time - pulse_time > CONTAIN_LIMIT) begin
      error($sformatf("block backlog: fence answered %0d cycles after its pulse",
                      done_time - pulse_time));
    end

    // the answered reads get both sub-requests and one CA, the others one CA
    foreach (candidates[i]) begin
      r = candidates[i];
      if (!r.ended || r.complete) begin
        error($sformatf("block backlog: read %0d ended %b, complete %b", r.id, r.ended,
                        r.complete));
      end
      if (answered.exists(r.id) && r.queued != 2 * BLOCK_LATE_SUB_BYTES) begin
        error($sformatf("block backlog: read %0d got %0d bytes before its CA", r.id, r.queued));
      end
    end
    if (held.size() != 0 || live_reads != 0 || trk_regs_allocated != '0 ||
        trk_regs_quarantined != '0) begin
      error($sformatf(
            "block backlog: %0d held, %0d reads live, %0d entries allocated and %0d in quarantine after the purges",
            held.size(), live_reads, trk_regs_allocated, trk_regs_quarantined));
    end
    purge_finished = 1'b1;
    own_purge = 1'b0;
    allocs_on = 1'b1;
    answers_on = 1'b1;
    lookups_on = 1'b1;
    foreach (open_read[s]) open_read[s] = -1;
    block_backlog_rounds++;
  endtask

  task automatic split_error_chase(int variant);
    read_c r;
    int pool_free;
    int cells;
    int k;
    int after_end;
    int wait_cycles;
    longint cancel_time;
    longint pool_back_time[$];
    int pool_back_cells[$];
    longint answer_time[CHASE_SUBS];
    kntb_cpl_status_e answer_status[CHASE_SUBS];
    bit answer_sent[CHASE_SUBS];
    bit answered_all;
    bit ended;
    bit purge_done;
    longint end_time;
    longint last_issue_time;
    lookup_item_t extra_item[$];
    longint extra_time[$];
    bit rest_sent;
    int early_returns;
    allocs_on  = 1'b0;
    lookups_on = 1'b0;
    if (variant == 2) set_timeout(TIMEOUT_SHORT);
    repeat (8) cycle();
    r = new_chase_read(CHASE_SOURCE);
    r.any_lost = variant == 2;
    open_read[CHASE_SOURCE] = r.id;
    pool_free = CHASE_POOL;
    cancel_time = -1;
    ended = 1'b0;
    purge_done = variant != 4;
    end_time = 0;
    last_issue_time = now;
    rest_sent = 1'b0;
    early_returns = 0;
    foreach (answer_time[i]) begin
      answer_time[i] = -1;
      answer_sent[i] = 1'b0;
    end

    wait_cycles = 0;
    answered_all = 1'b0;
    while (wait_cycles < 12000 && !(ended && now > end_time + 300 && answered_all)) begin
      cycle();
      wait_cycles++;
      if (r.cancelled && cancel_time < 0) cancel_time = now;
      if (variant != 4 && r.ended && !ended) begin
        ended = 1'b1;
        end_time = r.end_time;
      end
      if (trk_ctn_purge_done[CHASE_SOURCE]) begin
        purge_done = 1'b1;
        purge_finished = 1'b1;
      end

      // a block of the source once the pool is used up, answered by the purge alone
      if (variant == 4 && !ended && now > last_issue_time + 100) begin
        r.abandon = 1'b1;
        r.abandoned = 1'b1;
        r.contained = 1'b1;
        r.contain_time = now;
        live_reads--;
        purge_finished = 1'b0;
        purge_request[CHASE_SOURCE] = 1'b1;
        purge_block_request[CHASE_SOURCE] = 1'b1;
        ended = 1'b1;
        end_time = now + 1;
      end

      // split-read pool of the egress
      if (trk_cbuf_split_return_valid && r.ended && !r.cancelled && r.issued < r.subs) begin
        early_returns++;
      end
      if (trk_cbuf_split_return_valid) begin
        pool_back_time.push_back(now + CHASE_POOL_DELAY);
        pool_back_cells.push_back(int'(trk_cbuf_split_return_cells));
      end
      while (pool_back_time.size() != 0 && pool_back_time[0] <= now) begin
        void'(pool_back_time.pop_front());
        pool_free += pool_back_cells.pop_front();
      end

      // egress: the next sub-request once it has an entry and its pool cells
      if (open_read[CHASE_SOURCE] == r.id && trk_egr_avail[CHASE_SOURCE]) begin
        k = r.issued;
        cells = (k == 0 || head_next_granted[CHASE_SOURCE]) ? 0 :
            (r.sub_bytes[k] + 63) / 64;
        if (cells <= pool_free) begin
          pool_free -= cells;
          drive_sub(r);
          last_issue_time = now;
          if (!ended) begin
            case (variant)
              0: begin
                answer_time[k] = (k == 0) ? now + CHASE_HEAD_DELAY : now + $urandom_range(40, 80);
                answer_status[k] = (k == 0) ? CPL_SC : CPL_UR;
              end
              1: begin
                answer_time[k] = (k == 0) ? now + CHASE_HEAD_DELAY : -1;
                answer_status[k] = CPL_UR;
              end
              3: begin
                answer_time[k] = (k == 0) ? now + CHASE_HEAD_DELAY / 2 :
                    ((k == 1) ? now + CHASE_HEAD_DELAY : -1);
                answer_status[k] = (k == 0) ? CPL_SC : CPL_UR;
              end
              5: begin
                answer_time[k] = (k == 0) ? now + CHASE_HEAD_DELAY :
                    ((k < 3) ? now + CHASE_EARLY_DELAY : -1);
                answer_status[k] = CPL_SC;
              end
              default: ;
            endcase
          end
        end
      end

      // once the read has ended, and its purge is done, everything issued is answered
      if (ended && now > end_time + 300 && purge_done) begin
        answered_all = extra_item.size() == 0;
        if (variant == 5 && !rest_sent) begin
          extra_item.push_back(block_late_piece(r, 2, r.sub_bytes[2] - r.sub_sent[2], 1'b0));
          extra_time.push_back(now);
          rest_sent = 1'b1;
          answered_all = 1'b0;
        end
        for (int i = 0; i < r.issued; i++) begin
          if (answer_time[i] < 0) begin
            answer_time[i] = now;
            answer_status[i] = CPL_SC;
          end
          if (!answer_sent[i]) answered_all = 1'b0;
        end
      end

      // completer: one answer a cycle
      if (trk_ing_lookup_ready && extra_item.size() != 0 && extra_time[0] <= now) begin
        lookups.push_back(extra_item[0]);
        ing_trk_lookup_valid = 1'b1;
        ing_trk_lookup_hdr   = extra_item[0].hdr;
        if (extra_item[0].expected) lookups_sent++;
        else refused_sent++;
        void'(extra_item.pop_front());
        void'(extra_time.pop_front());
      end else if (trk_ing_lookup_ready) begin
        for (int i = 0; i < CHASE_SUBS; i++) begin
          if (answer_time[i] >= 0 && answer_time[i] <= now && !answer_sent[i]) begin
            lookup_item_t item;
            if (variant == 5 && i == 2) begin
              // the rest of the third sub-request follows as a completion off its boundary
              item = block_late_piece(r, i, CHASE_FIRST_PIECE, 1'b1);
              extra_item.push_back(chase_malformed(r, i, CHASE_MALFORMED_PIECE));
              extra_time.push_back(now + 6);
            end else begin
              item = chase_answer(r, i, answer_status[i]);
            end
            answer_sent[i] = 1'b1;
            lookups.push_back(item);
            ing_trk_lookup_valid = 1'b1;
            ing_trk_lookup_hdr   = item.hdr;
            lookups_sent++;
            break;
          end
        end
      end
    end

    // the tracker empties once the late answers are in
    wait_cycles = 0;
    while (wait_cycles < 4000 && (held.size() != 0 || lookups.size() != 0 ||
                                  trk_regs_allocated != '0 || trk_regs_quarantined != '0)) begin
      cycle();
      wait_cycles++;
      if (r.cancelled && cancel_time < 0) cancel_time = now;
    end

    after_end = 0;
    for (int i = 0; i < r.issued; i++) begin
      if (r.sub_alloc_time[i] > end_time) after_end++;
    end
    $display(
        "split read ended, case %0d: %0d of %0d sub-requests issued, %0d after its end, cancel %0d cycles after it, %0d returns between",
        variant, r.issued, r.subs, after_end, (cancel_time < 0) ? -1 : cancel_time - end_time,
        early_returns);
    if (!ended) begin
      error($sformatf("split read %0d of case %0d never ended", r.id, variant));
    end else begin
      if (after_end > 1) begin
        error($sformatf("split read %0d of case %0d: %0d sub-requests issued after its end", r.id,
                        variant, after_end));
      end
      if (r.issued < r.subs && !r.cancelled) begin
        error($sformatf("split read %0d of case %0d ended without a cancel", r.id, variant));
      end
      if (early_returns != 0) begin
        error($sformatf(
              "split read %0d of case %0d: %0d split-read returns after its end and before its cancel",
              r.id, variant, early_returns));
      end
    end
    if (held.size() != 0 || trk_regs_allocated != '0 || trk_regs_quarantined != '0) begin
      error($sformatf(
            "split read %0d of case %0d: %0d held, %0d entries allocated and %0d in quarantine at the end",
            r.id, variant, held.size(), trk_regs_allocated, trk_regs_quarantined));
    end
    if (open_read[CHASE_SOURCE] == r.id) open_read[CHASE_SOURCE] = -1;
    if (variant == 2) set_timeout(TIMEOUT_LONG);
    chase_cases++;
    chase_after_end += after_end;
  endtask

  // A split read whose later sub-requests were answered first finishes its head while the walk
  // of another port's purge holds the engine, so the splice of the held completions waits behind
  // the walk. The own port is then fenced. The host sent every held completion before its fence,
  // so the fence forwards them all (case 0), forwards the held start of the last sub-request and
  // covers only its missing bytes with a CA (case 1), or ends the read with exactly one error
  // completion when an error completion is held, at the new head (case 2) or at a later
  // sub-request (case 3).
  localparam int FENCE_SOURCE = 2;
  localparam int FENCE_WALKER = 0;
  localparam int FENCE_SUBS = 3;
  localparam int FENCE_SUB_BYTES = 128;

  int fence_splice_cases;

  function automatic read_c new_fence_read(int source);
    read_c r;
    r = new_read(source);
    r.addr = 0;
    r.bytes = FENCE_SUBS * FENCE_SUB_BYTES;
    r.subs = FENCE_SUBS;
    r.sub_start.delete();
    r.sub_bytes.delete();
    r.sub_entry.delete();
    r.sub_generation.delete();
    r.sub_short.delete();
    r.sub_alloc_time.delete();
    r.sub_sent.delete();
    r.sub_held_cells.delete();
    r.sub_lost.delete();
    r.sub_answered.delete();
    r.sub_refused.delete();
    r.sub_unreserved.delete();
    r.sub_error.delete();
    r.sub_cut.delete();
    // answered by the phase alone, so nothing goes on the pending list
    for (int k = 0; k < FENCE_SUBS; k++) begin
      r.sub_start.push_back(k * FENCE_SUB_BYTES);
      r.sub_bytes.push_back(FENCE_SUB_BYTES);
      r.sub_entry.push_back(-1);
      r.sub_generation.push_back(2'b00);
      r.sub_short.push_back(1'b0);
      r.sub_alloc_time.push_back(0);
      r.sub_sent.push_back(0);
      r.sub_held_cells.push_back(0);
      r.sub_lost.push_back(1'b1);
      r.sub_answered.push_back(1'b0);
      r.sub_refused.push_back(1'b0);
      r.sub_unreserved.push_back(1'b0);
      r.sub_error.push_back(CPL_SC);
      r.sub_cut.push_back(1'b0);
    end
    r.any_lost = 1'b0;
    r.any_error = 1'b0;
    r.abandon = 1'b0;
    return r;
  endfunction

  // the first 64 bytes of a sub-request, ending on the completer's boundary
  function automatic lookup_item_t fence_piece(read_c r, int k);
    lookup_item_t item;
    int address;
    address = r.addr + r.sub_start[k];
    item.expected = 1'b1;
    item.malformed = 1'b0;
    item.read_id = r.id;
    item.sub = k;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, k);
    item.hdr.byte_count = 13'(r.sub_bytes[k]);
    item.hdr.lower_addr = 7'(address);
    item.hdr.cpl_status = CPL_SC;
    item.hdr.length = 10'd16;
    r.sub_sent[k] = 64;
    return item;
  endfunction

  task automatic fence_splice_case(int variant);
    read_c r;
    int wait_cycles;
    int links_before;
    int synths_before;
    int frees_before;
    int want_links;
    int want_synths;
    int want_queued;
    int done_count[NUM_PORTS];
    bit want_ended;
    allocs_on  = 1'b0;
    lookups_on = 1'b0;
    answers_on = 1'b0;
    repeat (8) cycle();
    foreach (done_count[p]) done_count[p] = 0;

    // the egress issues all three sub-requests
    r = new_fence_read(FENCE_SOURCE);
    open_read[FENCE_SOURCE] = r.id;
    for (int k = 0; k < FENCE_SUBS; k++) begin
      wait_cycles = 0;
      while (!trk_egr_avail[FENCE_SOURCE] && wait_cycles < 16) begin
        idle_cycles(1);
        wait_cycles++;
      end
      drive_sub(r);
      idle_cycles(1);
    end
    idle_cycles(4);

    // the later sub-requests are answered first and held
    case (variant)
      0: begin
        send_lookup(chase_answer(r, 1, CPL_SC));
        send_lookup(chase_answer(r, 2, CPL_SC));
      end
      1: begin
        send_lookup(chase_answer(r, 1, CPL_SC));
        send_lookup(fence_piece(r, 2));
      end
      2: send_lookup(chase_answer(r, 1, CPL_UR));
      default: begin
        send_lookup(chase_answer(r, 1, CPL_SC));
        send_lookup(chase_answer(r, 2, CPL_UR));
      end
    endcase
    repeat (10) cycle();
    links_before  = links;
    synths_before = synths;
    frees_before  = frees;

    // another port's walk starts, and the head is answered while it runs
    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    contain_start(FENCE_WALKER);
    cycle();
    wait_cycles = 0;
    while (!u_dut.purge_frozen[FENCE_WALKER] && wait_cycles < 16) begin
      cycle();
      wait_cycles++;
    end
    send_lookup(chase_answer(r, 0, CPL_SC));
    repeat (4) cycle();
    if (u_dut.job_count == 0 || u_dut.purge_frozen[FENCE_WALKER] == 1'b0) begin
      error($sformatf("fence case %0d: no splice waits behind the walk at the fence", variant));
    end

    // the own port is fenced while the splice waits
    @(posedge clk);
    #0.5;
    contain_start(PORT);
    cycle();
    wait_cycles = 0;
    while ((done_count[FENCE_WALKER] == 0 || done_count[PORT] == 0) && wait_cycles < 6000) begin
      cycle();
      wait_cycles++;
      foreach (done_count[p]) done_count[p] += int'(trk_ctn_purge_done[p]);
    end
    repeat (40) begin
      cycle();
      foreach (done_count[p]) done_count[p] += int'(trk_ctn_purge_done[p]);
    end
    purge_finished = 1'b1;

    // what the requester received
    want_links = (variant == 2) ? 1 : 2;
    want_synths = (variant == 1) ? 1 : 0;
    want_queued = (variant == 0) ? 384 : ((variant == 1) ? 320 : ((variant == 2) ? 128 : 256));
    want_ended = variant != 0;
    foreach (done_count[p]) begin
      if (done_count[p] != int'(p == FENCE_WALKER || p == PORT)) begin
        error($sformatf("fence case %0d: %0d purge answers for port %0d", variant,
                        done_count[p], p));
      end
    end
    if (links - links_before != want_links || synths - synths_before != want_synths ||
        frees != frees_before) begin
      error($sformatf(
            "fence case %0d: %0d held completions linked, %0d freed and %0d CA built, expected %0d, 0 and %0d",
            variant, links - links_before, frees - frees_before, synths - synths_before,
            want_links, want_synths));
    end
    if (r.queued != want_queued || r.ended != want_ended || r.complete == want_ended) begin
      error($sformatf("fence case %0d: read %0d got %0d bytes, ended %b, complete %b", variant,
                      r.id, r.queued, r.ended, r.complete));
    end
    if (held.size() != 0 || live_reads != 0 || trk_regs_allocated != '0 ||
        trk_regs_quarantined != '0) begin
      error($sformatf(
            "fence case %0d: %0d held, %0d reads live, %0d entries allocated and %0d in quarantine after the purges",
            variant, held.size(), live_reads, trk_regs_allocated, trk_regs_quarantined));
    end
    own_purge = 1'b0;
    excluded_sources[FENCE_WALKER] = 1'b0;
    contained_first[FENCE_WALKER] = -1;
    foreach (open_read[s]) open_read[s] = -1;
    fence_splice_cases++;
  endtask

  // A requester holding its reserve and the whole shared pool in single reads is purged, and the
  // completer answers the entry that the walk holds in 64-byte pieces whenever the tracker takes
  // a lookup. Those bytes count as late bytes, and the walk must still end within the
  // containment figure.
  localparam int WALK_SOURCE = 2;
  localparam int WALK_READ_BYTES = 512;

  int walk_piece_rounds;

  function automatic lookup_item_t walked_piece(read_c r);
    lookup_item_t item;
    int address;
    int remaining;
    int piece_end;
    address = r.addr + r.sub_start[0] + r.sub_sent[0];
    remaining = r.sub_bytes[0] - r.sub_sent[0];
    piece_end = (address / 64 + 1) * 64;
    if (piece_end > address + remaining) piece_end = address + remaining;
    item.expected = 1'b1;
    item.malformed = 1'b0;
    item.read_id = r.id;
    item.sub = 0;
    item.hdr = '0;
    item.hdr.tlp_type = TLP_CPLD;
    item.hdr.tag = wire_tag(r, 0);
    item.hdr.byte_count = 13'(remaining);
    item.hdr.lower_addr = 7'(address);
    item.hdr.cpl_status = CPL_SC;
    item.hdr.length = 10'((piece_end + 3) / 4 - address / 4);
    r.sub_sent[0] += piece_end - address;
    if (r.sub_sent[0] == r.sub_bytes[0]) r.sub_answered[0] = 1'b1;
    return item;
  endfunction

  task automatic walk_late_pieces_phase();
    int wait_cycles;
    int pieces;
    int index;
    read_c r;
    lookup_item_t item;
    answers_on = 1'b0;
    lookups_on = 1'b0;
    allocs_on = 1'b0;
    rcb_128 = '0;
    idle_cycles(6);
    for (int s = 0; s < NUM_PORTS; s++) used[s] = 0;
    // 512-byte reads, so each walked entry takes eight pieces
    for (int n = 0; n < 1000 && used[WALK_SOURCE] < int'(RESERVED + SHARED); n++) begin
      idle_cycles(1);
      if (!trk_egr_avail[WALK_SOURCE]) continue;
      drive_single(WALK_SOURCE, 1'b0);
      r = reads[$];
      r.addr = 0;
      r.bytes = WALK_READ_BYTES;
      r.sub_bytes[0] = WALK_READ_BYTES;
      egr_trk_alloc_entry.lower_addr = '0;
      egr_trk_alloc_entry.byte_count = 13'(WALK_READ_BYTES);
      egr_trk_alloc_entry.sub_bytes = 13'(WALK_READ_BYTES);
      used[WALK_SOURCE]++;
    end
    idle_cycles(4);
    if (used[WALK_SOURCE] != int'(RESERVED + SHARED)) begin
      error($sformatf("source %0d took %0d entries, expected %0d", WALK_SOURCE,
                      used[WALK_SOURCE], RESERVED + SHARED));
    end

    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    contain_start(WALK_SOURCE);
    cycle();
    wait_cycles = 0;
    pieces = 0;
    while (!trk_ctn_purge_done[WALK_SOURCE] && wait_cycles < 6000) begin
      cycle();
      wait_cycles++;
      if (!trk_ing_lookup_ready || !u_dut.purge_frozen[WALK_SOURCE]) continue;
      index = int'(u_dut.u_control.u_engine.engine_entry_q);
      if (entry_read[index] < 0) continue;
      r = reads[entry_read[index]];
      if (r.source != WALK_SOURCE || r.sub_entry[0] != index || r.sub_sent[0] >= r.sub_bytes[0])
        continue;
      item = walked_piece(r);
      if (r.sub_answered[0]) begin
        foreach (pending_read[i]) begin
          if (pending_read[i] == r.id) begin
            pending_read.delete(i);
            pending_sub.delete(i);
            pending_time.delete(i);
            break;
          end
        end
      end
      lookups.push_back(item);
      ing_trk_lookup_valid = 1'b1;
      ing_trk_lookup_hdr   = item.hdr;
      lookups_sent++;
      pieces++;
    end
    $display("purge of a requester answered in walk order in 64-byte pieces: done after %0d cycles, %0d pieces",
             wait_cycles, pieces);
    if (!trk_ctn_purge_done[WALK_SOURCE]) begin
      error($sformatf("purge of port %0d not done", WALK_SOURCE));
    end else if (wait_cycles > CONTAIN_LIMIT) begin
      error($sformatf("purge of port %0d answered in walk order took %0d cycles", WALK_SOURCE,
                      wait_cycles));
    end
    if (pieces < int'(RESERVED + SHARED)) begin
      error($sformatf("only %0d pieces reached the walked entries", pieces));
    end
    purge_finished = 1'b1;

    // the rest of the answers end the quarantine of every entry
    answers_on = 1'b1;
    lookups_on = 1'b1;
    drain_answers("after the walk answered in pieces");
    if (trk_regs_allocated != '0 || trk_regs_quarantined != '0) begin
      error($sformatf("%0d entries allocated and %0d in quarantine after the walk answered in pieces",
                      trk_regs_allocated, trk_regs_quarantined));
    end
    excluded_sources[WALK_SOURCE] = 1'b0;
    contained_first[WALK_SOURCE] = -1;
    walk_piece_rounds++;
  endtask

  // A fence of the own port with reads of two requesters, one of which takes none of its error
  // completions. The other's are all emitted within the containment limit. The withholding
  // requester holds its own share and the shared descriptors, the purge waits for it, and its
  // other reads are answered once it takes its completions (variant 0) or given up without an
  // answer after the hold time (variant 1), or takes one completion every TRICKLE_GAP cycles until
  // it takes them all (variant 2).
  localparam int WITHHELD_SOURCE = 2;
  localparam int ANSWERED_SOURCE = 0;
  localparam int WITHHELD_READS = 24;
  localparam int ANSWERED_READS = 16;
  localparam int WITHHELD_WAIT = 3000;
  localparam int SYNTH_OWN = kntb_tracker_pkg::TRK_SYNTH_OWN;
  localparam int SYNTH_SHARED = SYNTH_DESCS - (NUM_PORTS - 1) * SYNTH_OWN;
  localparam int ROOM_HOLD = kntb_tracker_pkg::TRK_ROOM_HOLD;
  localparam int TRICKLE_GAP = 1000;

  int withheld_rounds;

  task automatic withheld_room_phase(int variant);
    read_c withheld_reads[$];
    read_c answered_reads[$];
    longint pulse_time;
    longint release_time;
    int last_answer;
    int answered_early;
    int given_up;
    int unanswered_before;
    int wait_cycles;
    int trickled;
    bit done_seen;
    allocs_on  = 1'b0;
    answers_on = 1'b0;
    lookups_on = 1'b1;
    quiet_source = -1;
    idle_cycles(8);

    for (int n = 0; n < WITHHELD_READS; n++) begin
      issue_single(WITHHELD_SOURCE, 1'b0);
      withheld_reads.push_back(reads[open_read[WITHHELD_SOURCE]]);
    end
    for (int n = 0; n < ANSWERED_READS; n++) begin
      issue_single(ANSWERED_SOURCE, 1'b0);
      answered_reads.push_back(reads[open_read[ANSWERED_SOURCE]]);
    end
    idle_cycles(8);
    check_counts(WITHHELD_READS + ANSWERED_READS, 0, "before the withheld fence");

    withhold[WITHHELD_SOURCE] = 1'b1;
    unanswered_before = unanswered_seen;
    @(posedge clk);
    #0.5;
    purge_finished = 1'b0;
    contain_start(PORT);
    pulse_time = now;
    cycle();

    // every error completion of the requester that takes them, within the limit
    done_seen = 1'b0;
    wait_cycles = 0;
    trickled = 0;
    while (wait_cycles < WITHHELD_WAIT) begin
      cycle();
      wait_cycles++;
      if (trk_ctn_purge_done[PORT]) done_seen = 1'b1;
      if (variant == 2 && wait_cycles % TRICKLE_GAP == 0 && withheld[WITHHELD_SOURCE] != 0) begin
        withheld[WITHHELD_SOURCE]--;
        synth_back[WITHHELD_SOURCE].push_back(now + 1);
        trickled++;
      end
    end
    last_answer = 0;
    foreach (answered_reads[i]) begin
      if (!answered_reads[i].ended) begin
        error($sformatf("withheld fence %0d: read %0d of source %0d has no CA %0d cycles after the fence",
                        variant, answered_reads[i].id, ANSWERED_SOURCE, WITHHELD_WAIT));
      end else if (int'(answered_reads[i].end_time - pulse_time) > last_answer) begin
        last_answer = int'(answered_reads[i].end_time - pulse_time);
      end
    end
    if (last_answer > CONTAIN_LIMIT) begin
      error($sformatf("withheld fence %0d: last CA of source %0d %0d cycles after the fence",
                      variant, ANSWERED_SOURCE, last_answer));
    end
    answered_early = 0;
    foreach (withheld_reads[i]) answered_early += int'(withheld_reads[i].ended);
    if (answered_early < SYNTH_OWN || answered_early > SYNTH_OWN + SYNTH_SHARED + trickled) begin
      error($sformatf("withheld fence %0d: %0d CAs toward the withholding source, expected %0d to %0d",
                      variant, answered_early, SYNTH_OWN, SYNTH_OWN + SYNTH_SHARED + trickled));
    end
    if (done_seen) error($sformatf("withheld fence %0d: purge done while CAs are owed", variant));
    $display("withheld fence %0d: last CA of the answering source %0d cycles after the fence, %0d CAs toward the withholding source",
             variant, last_answer, answered_early);

    // the withholding requester takes its completions, or is given up after the hold time
    if (variant != 1) release_withheld(WITHHELD_SOURCE);
    release_time = now;
    wait_cycles = 0;
    while (!done_seen && wait_cycles < ROOM_HOLD + 8000) begin
      cycle();
      wait_cycles++;
      if (trk_ctn_purge_done[PORT]) done_seen = 1'b1;
    end
    if (!done_seen) error($sformatf("withheld fence %0d: purge not done", variant));
    given_up = 0;
    foreach (withheld_reads[i]) begin
      if (!withheld_reads[i].ended) begin
        given_up++;
        withheld_reads[i].abandoned = 1'b1;
        live_reads--;
      end
    end
    if (variant != 1 && (given_up != 0 || wait_cycles > CONTAIN_LIMIT)) begin
      error($sformatf("withheld fence %0d: %0d reads unanswered, purge done %0d cycles after the release",
                      variant, given_up, wait_cycles));
    end
    if (variant == 1 && (given_up != WITHHELD_READS - answered_early ||
                         unanswered_seen - unanswered_before != given_up ||
                         now - pulse_time < ROOM_HOLD || now - pulse_time > ROOM_HOLD + 6000)) begin
      error($sformatf("withheld fence 1: %0d reads given up, %0d counted, purge done %0d cycles after the fence",
                      given_up, unanswered_seen - unanswered_before, now - pulse_time));
    end
    $display("withheld fence %0d: purge done %0d cycles after the fence, %0d reads given up",
             variant, now - pulse_time, given_up);
    release_withheld(WITHHELD_SOURCE);
    repeat (4) cycle();
    contain_finish();
    repeat (64) cycle();
    withheld_rounds++;
  endtask

  initial begin
    errors = 0;
    block_other_answers = 0;
    purge_counted_reads = 0;
    quarantine_reserve_rounds = 0;
    malformed_sent = 0;
    malformed_taken = 0;
    refused_sent = 0;
    reuse_allocs = 0;
    quiet_timeouts = 0;
    purges = 0;
    overlap_purges = 0;
    count_checks = 0;
    log_due_valid = 1'b0;
    held_logs = 0;
    single_purge_cycles = 0;
    contained_reads = 0;
    purge_answers = 0;
    block_answers = 0;
    block_chains = 0;
    block_subs = 0;
    block_issue = 1'b0;
    purge_finished = 1'b0;
    own_purge = 1'b0;
    block_purge = 1'b0;
    excluded_sources = '0;
    quiet_source = -1;
    quiet_all = 1'b0;
    ctn_purge = '0;
    ctn_purge_fence = '0;
    purge_request = '0;
    purge_block_request = '0;
    for (int s = 0; s < NUM_PORTS; s++) contained_first[s] = -1;
    abandon_percent = 0;
    abandoned_reads = 0;
    pool_reserved = 0;
    pool_held = 0;
    pool_returned = 0;
    head_next_allocs = 0;
    now = 0;
    live_reads = 0;
    max_outstanding = 200;
    error_percent = 0;
    lost_percent = 0;
    max_subs = 8;
    allocs_on = 1'b1;
    lookups_on = 1'b1;
    new_reads_on = 1'b1;
    answers_on = 1'b1;
    late_on = 1'b0;
    lookups_every_cycle = 1'b0;
    purge_open = 1'b0;
    regs_trk_cfg = '0;
    rcb_128 = RCB_128;
    tail_rounds = 0;
    set_timeout(TIMEOUT_LONG);
    egr_trk_alloc_valid = 1'b0;
    egr_trk_alloc_entry = '0;
    ing_trk_lookup_valid = 1'b0;
    ing_trk_lookup_hdr = '0;
    ing_trk_op_credit = 1'b0;
    ing_trk_held_valid = 1'b0;
    ing_trk_held_dropped = 1'b0;
    ing_trk_held_cells = '0;
    ing_trk_held_entry = '0;
    ing_trk_held_desc = '0;
    ing_trk_lookup_idle = 1'b1;
    ing_trk_synth_skip = '0;
    cbuf_trk_synth_release = '0;
    cbuf_trk_synth_dest = '0;
    cbuf_trk_synth_discard = '0;
    synth_used = 0;
    synth_stalls = 0;
    stream_stalled = 1'b0;
    unanswered_seen = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      withhold[s] = 1'b0;
      withheld[s] = 0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      entry_read[i] = -1;
      entry_generation[i] = 2'b11;
    end
    for (int i = 0; i < DESCS; i++) desc_free.push_back(i);
    for (int s = 0; s < NUM_PORTS; s++) open_read[s] = -1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // split reads answered in interleaved pieces, later sub-requests often first
    repeat (15000) cycle();

    // error status on any sub-request, and some held completions dropped by the ingress
    error_percent   = 8;
    abandon_percent = 40;
    repeat (10000) cycle();

    // lost sub-requests time out, and their late completions are dropped
    abandon_percent = 0;
    error_percent = 3;
    lost_percent = 6;
    max_outstanding = 24;
    max_subs = 4;
    set_timeout(TIMEOUT_SHORT);
    late_on = 1'b1;
    repeat (40000) cycle();

    // containment of a requester, then of the own port
    late_on = 1'b0;
    error_percent = 0;
    lost_percent = 0;
    max_outstanding = 48;
    max_subs = 8;
    repeat (3000) cycle();
    // the completer leaves the reads of source 0 unanswered, so several are in flight
    quiet_source = 0;
    stall = 0;
    while (live_reads_of(
        0
    ) < 6 && stall < 5000) begin
      cycle();
      stall++;
    end
    contain(0);
    quiet_source = -1;
    repeat (3000) cycle();
    quiet_all = 1'b1;
    repeat (300) cycle();
    quiet_all = 1'b0;
    contain(PORT);
    repeat (2000) cycle();
    block_own();
    repeat (2000) cycle();

    // overlapping purges: a requester joins the walk of another, then two requesters in one
    // cycle are joined by the own port
    contained_sources = excluded_sources;
    quiet_source = 2;
    stall = 0;
    while (live_reads_of(2) < 4 && stall < 5000) begin
      cycle();
      stall++;
    end
    quiet_source = -1;
    contain_overlap('{2, 3}, '{0, 40}, 0);
    excluded_sources = contained_sources;
    repeat (3000) cycle();
    contain_overlap('{0, 3, PORT}, '{0, 0, 60}, 0);
    excluded_sources = contained_sources;
    repeat (2000) cycle();

    // A requester with 60 short reads in flight is purged and joined by another, while a
    // completion is offered in every cycle the tracker takes one, each naming the entry the
    // walk holds.
    max_outstanding = 200;
    max_subs = 1;
    lookups_every_cycle = 1'b1;
    repeat (3000) cycle();
    quiet_source = 2;
    stall = 0;
    while (live_reads_of(2) < 60 && stall < 5000) begin
      cycle();
      stall++;
    end
    quiet_source = -1;
    $display("reads of source 2 in flight at its purge %0d", live_reads_of(2));
    contained_sources = excluded_sources;
    contain_overlap('{2, 3}, '{0, 30}, CONTAIN_LIMIT);
    excluded_sources = contained_sources;
    repeat (1000) cycle();

    // the own port is fenced a few cycles after a requester, while that requester has reads
    // with held completions
    max_subs = 8;
    lookups_every_cycle = 1'b0;
    repeat (3000) cycle();
    quiet_source = 3;
    stall = 0;
    while (live_reads_of(3) < 6 && stall < 5000) begin
      cycle();
      stall++;
    end
    quiet_source = -1;
    contained_sources = excluded_sources;
    contain_overlap('{3, PORT}, '{0, 5}, 0);
    excluded_sources = contained_sources;
    repeat (2000) cycle();

    // a requester with reads in flight is blocked, and fenced 40 cycles later while the walk of
    // its block is open
    repeat (3000) cycle();
    quiet_source = 2;
    stall = 0;
    while (live_reads_of(2) < 6 && stall < 5000) begin
      cycle();
      stall++;
    end
    quiet_source = -1;
    $display("reads of source 2 in flight at its block %0d", live_reads_of(2));
    contained_sources = excluded_sources;
    contain_overlap('{2, 2}, '{0, 40}, 0);
    excluded_sources = contained_sources;
    repeat (2000) cycle();

    // drain, let the quarantine run out, and check that every entry is free again
    new_reads_on = 1'b0;
    stall = 0;
    while (!all_settled() && stall < 40000) begin
      cycle();
      stall++;
    end
    if (!all_settled()) begin
      error("reads still outstanding after the drain");
      foreach (reads[i]) begin
        if (!reads[i].ended && !reads[i].complete && errors < 40) begin
          $display(
              "read %0d source %0d subs %0d issued %0d queued %0d of %0d lost %b error %b cancelled %b",
              i, reads[i].source, reads[i].subs, reads[i].issued, reads[i].queued, reads[i].bytes,
              reads[i].any_lost, reads[i].any_error, reads[i].cancelled);
          for (int k = 0; k < reads[i].issued; k++) begin
            $display("  sub %0d entry %0d bytes %0d sent %0d lost %b status %s dut %p", k,
                     reads[i].sub_entry[k], reads[i].sub_bytes[k], reads[i].sub_sent[k],
                     reads[i].sub_lost[k], reads[i].sub_error[k].name(),
                     u_dut.status_q[reads[i].sub_entry[k]]);
          end
        end
      end
      $display("engine %s entry %0d jobs %0d credits %0d held %0d", u_dut.engine_q.name(),
               u_dut.engine_entry_q, u_dut.job_count, u_dut.op_credits_q, held.size());
    end
    late_on = 1'b0;
    repeat (6 * TIMEOUT_SHORT / 4 + 2000) cycle();
    check_counts(0, 0, "after the drain");

    // with no lookups the sweep keeps the phase of the tick, so single reads left unanswered
    // time out at the same cycle modulo the tick period, offset by their entry index
    allocs_on  = 1'b0;
    lookups_on = 1'b0;
    tick_phase = -1;
    for (int n = 0; n < 6; n++) begin
      int id;
      int phase;
      repeat ($urandom_range(1, tick_period)) cycle();
      issue_single((n % 2 == 0) ? 0 : 3, 1'b1);
      id = reads.size() - 1;
      stall = 0;
      while (!reads[id].ended && stall < 6 * tick_period) begin
        cycle();
        stall++;
      end
      if (!reads[id].ended) begin
        error($sformatf("read %0d never timed out", id));
        continue;
      end
      phase = int'((reads[id].end_time - longint'(reads[id].sub_entry[0])) % tick_period);
      if (phase < 0) phase += tick_period;
      if (tick_phase < 0) begin
        tick_phase = phase;
      end else if (phase != tick_phase) begin
        error($sformatf(
              "read %0d at entry %0d timed out at phase %0d of the tick, expected %0d",
              id,
              reads[id].sub_entry[0],
              phase,
              tick_phase
              ));
      end
      quiet_timeouts++;
    end
    lookups_on = 1'b1;
    repeat (5 * tick_period) cycle();
    set_timeout(TIMEOUT_LONG);
    allocs_on = 1'b0;
    repeat (16) cycle();

    // exhaust the shared pool from one source, then the reserves of the others
    answers_on = 1'b0;
    max_outstanding = ENTRIES;
    max_subs = 1;
    error_percent = 0;
    lost_percent = 0;
    rcb_128 = '0;
    idle_cycles(4);
    for (int s = 0; s < NUM_PORTS; s++) used[s] = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (s == PORT) continue;
      exhaust(s, s == 0);
      idle_cycles(3);
      if (s == 0 && used[0] != int'(RESERVED + SHARED)) begin
        error($sformatf("source 0 took %0d entries, expected %0d", used[0], RESERVED + SHARED));
      end
      if (s != 0 && used[s] != int'(RESERVED)) begin
        error($sformatf(
              "source %0d took %0d entries after exhaustion, expected %0d", s, used[s], RESERVED));
      end
    end
    if (trk_egr_avail != '0) error("entries offered with the table full");
    check_counts(ENTRIES, 0, "table full");

    // a source at its reservation, then one in the shared pool, each gives back one entry
    release_one(2);
    release_one(0);
    malformed_reuse(3);

    // answer everything and drain again
    answers_on = 1'b1;
    stall = 0;
    while (!all_settled() && stall < 20000) begin
      cycle();
      stall++;
    end
    if (!all_settled()) error("reads still outstanding after the last drain");
    repeat (20) cycle();

    // The reads of sources 0 and 3 can leave tails and share the cap, at the reset values and
    // with a larger posted reserve and a split-read pool. Source 0 takes the whole cap, source 3
    // gets nothing although it is below its reserve, and source 2 is not capped. An entry given
    // back by source 0 is then offered to source 3.
    rcb_128 = RCB_128;
    for (int setting = 0; setting < 2; setting++) begin
      int cap;
      int shared_taken;
      answers_on = 1'b0;
      if (setting == 1) begin
        regs_trk_cfg.port[PORT].cell_reserve[CLS_P] = CELL_CNT_W'(100);
        regs_trk_cfg.port[PORT].split_pool = CELL_CNT_W'(40);
      end
      idle_cycles(6);
      cap = expected_tail_cap();
      for (int s = 0; s < NUM_PORTS; s++) used[s] = 0;
      exhaust(0, 1'b0);
      exhaust(3, 1'b1);
      exhaust(2, 1'b0);
      idle_cycles(3);
      shared_taken = (used[0] > int'(RESERVED)) ? used[0] - int'(RESERVED) : 0;
      if (used[0] != cap || used[3] != 0 ||
          used[2] != int'(RESERVED + SHARED) - shared_taken) begin
        error($sformatf("tail cap %0d: sources took %0d, %0d and %0d entries", cap, used[0],
                        used[2], used[3]));
      end
      release_one(0);
      exhaust(3, 1'b0);
      idle_cycles(3);
      if (used[0] + used[3] != cap) begin
        error($sformatf("tail cap %0d: %0d entries after a release", cap, used[0] + used[3]));
      end
      tail_rounds++;
      $display("tail cap %0d: sources 0, 3 and 2 took %0d, %0d and %0d entries", cap, used[0],
               used[3], used[2]);
      answers_on = 1'b1;
      stall = 0;
      while (!all_settled() && stall < 20000) begin
        cycle();
        stall++;
      end
      if (!all_settled()) error("reads still outstanding after the tail cap run");
      repeat (20) cycle();
    end
    // Held first entries of split reads count against their source, so a source whose reads
    // are answered only in their first sub-requests leaves the reserves of the others intact.
    answers_on = 1'b0;
    rcb_128 = '0;
    idle_cycles(6);
    for (int s = 0; s < NUM_PORTS; s++) used[s] = 0;
    split_reads_hold_firsts(0);
    exhaust(2, 1'b0);
    exhaust(3, 1'b1);
    idle_cycles(3);
    if (used[2] != int'(RESERVED) || used[3] != int'(RESERVED)) begin
      error($sformatf("sources 2 and 3 took %0d and %0d entries beside held first entries, expected %0d",
                      used[2], used[3], RESERVED));
    end
    answers_on = 1'b1;
    stall = 0;
    while (!all_settled() && stall < 20000) begin
      cycle();
      stall++;
    end
    if (!all_settled()) error("reads still outstanding after the held first entries");
    repeat (20) cycle();

    // Completions of a requester's reads that arrive during its purge are dropped, but their
    // bytes count, so every entry the walk puts in quarantine leaves it with its last byte.
    purge_counted_phase();

    // A requester holding its reserve and the whole shared pool is purged, and its entries stay
    // charged to it in quarantine, so the other sources still get their reserves.
    quarantine_reserve_phase();

    // split reads that end in error while later sub-requests are in flight
    chase_cases = 0;
    chase_after_end = 0;
    for (int variant = 0; variant < 6; variant++) split_error_chase(variant);

    // answers of a head that a block of the own port holds
    block_late_rounds = 0;
    for (int variant = 0; variant < 2; variant++) block_late_phase(variant);

    // a fence of the own port while a splice waits behind another port's walk
    fence_splice_cases = 0;
    for (int variant = 0; variant < 4; variant++) fence_splice_case(variant);

    // late bytes for the entry the walk holds
    walk_piece_rounds = 0;
    walk_late_pieces_phase();

    // completions still in the ingress at the fence of the own port
    fence_drain_rounds = 0;
    fence_drain_phase();

    // reads issued in full toward the own port, then blocked with the host silent
    block_silent_rounds = 0;
    block_silent_cycles = 0;
    block_silent_answered = 0;
    for (int variant = 0; variant < 2; variant++) block_silent_phase(variant);

    // a head finished after the block walk has passed its successor
    block_behind_rounds = 0;
    block_behind_phase();

    // an allocation in the cycles around a block's pulse, at the entry its walk starts from
    block_alloc_rounds = 0;
    for (int delay = 0; delay < ALLOC_DELAYS; delay++) block_alloc_phase(delay);

    // a reset of the own port while its block walk is open and splice jobs wait behind it
    block_backlog_rounds = 0;
    block_backlog_phase();
    // a fence of the own port with one requester withholding its error completions
    withheld_rounds = 0;
    for (int variant = 0; variant < 3; variant++) withheld_room_phase(variant);

    if (held.size() != 0)
      error($sformatf("%0d held descriptors never linked or freed", held.size()));
    check_counts(0, 0, "at the end");
    if (pool_returned + pool_held != pool_reserved) begin
      error($sformatf(
            "split-read pool: %0d returned and %0d held of %0d reserved at the end",
            pool_returned,
            pool_held,
            pool_reserved
            ));
    end
    if (credit_return_time.size() != 0) error("operation credits still owed");
    if (synth_used != 0) error($sformatf("%0d built-completion descriptors still in use", synth_used));

    $display("reads %0d, completed %0d, ended by error %0d, lookups %0d, unexpected %0d, late %0d",
             reads.size(), reads_done, error_ends, lookups_sent, unexpected_sent, late_sent);
    $display("queued %0d, held %0d, linked %0d, freed %0d, timeouts %0d, cancels %0d",
             queued_results, held_results, links, frees, synths, cancels);
    $display("split-read pool: %0d cells reserved, %0d held, %0d returned", pool_reserved,
             pool_held, pool_returned);
    $display("later sub-requests issued as the head without a reservation %0d", head_next_allocs);
    $display("reads abandoned by dropped held completions %0d", abandoned_reads);
    $display("purges %0d, reads of a contained requester %0d, reads answered by the own purge %0d",
             purges, contained_reads, purge_answers);
    $display("reads answered by the block of the own port %0d, with a sub-request in flight %0d",
             block_answers, block_chains);
    $display("sub-requests issued during the block %0d, other reads of its source answered %0d",
             block_subs, block_other_answers);
    $display("timeouts logged with a held tail %0d", held_logs);
    $display("reads answered during their requester's purge %0d, reserve rounds %0d",
             purge_counted_reads, quarantine_reserve_rounds);
    $display("completions off the completer's boundary %0d, taken as CA %0d", malformed_sent,
             malformed_taken);
    $display("rest of refused sub-requests %0d, entries offered after an off-boundary CA %0d",
             refused_sent, reuse_allocs);
    $display("block rounds with answers of the held head %0d", block_late_rounds);
    $display("fence rounds with completions still in the ingress %0d", fence_drain_rounds);
    $display("silent block rounds %0d, longest block %0d cycles, reads answered in full %0d",
             block_silent_rounds, block_silent_cycles, block_silent_answered);
    $display("block rounds with a head finished behind the walk %0d", block_behind_rounds);
    $display("block rounds with an allocation at the walk's start %0d", block_alloc_rounds);
    $display("block rounds reset with a backlog of completions %0d", block_backlog_rounds);
    $display("withheld fence rounds %0d, reads given up %0d", withheld_rounds, unanswered_seen);
    if (errors == 0 && reads_done > 1000 && held_results > 500 && links > 300 && frees > 100 &&
        synths > 10 && error_ends > synths + 10 && cancels > 0 && unexpected_sent > 100 &&
        abandoned_reads > 5 && purges == 16 && overlap_purges == 11 &&
        count_checks == 24 + ALLOC_DELAYS && withheld_rounds == 3 && synth_stalls == 0 &&
        held_logs > 5 && block_answers > 0 && block_chains > 0 &&
        block_other_answers == 1 && purge_counted_reads == 16 && quarantine_reserve_rounds == 1 &&
        block_subs > 0 && contained_reads > 2 && purge_answers > 2 && late_sent > 10 &&
        quiet_timeouts == 6 && head_next_allocs > 10 && malformed_taken > 10 &&
        refused_sent > 10 && reuse_allocs == 2 && tail_rounds == 2 && chase_cases == 6 &&
        block_late_rounds == 2 && fence_splice_cases == 4 && walk_piece_rounds == 1 &&
        fence_drain_rounds == 1 && block_silent_rounds == 2 &&
        block_behind_rounds == 1 && block_alloc_rounds == ALLOC_DELAYS &&
        block_backlog_rounds == 1)
        begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("tracker test failed");
    end
    $finish;
  end

endmodule
