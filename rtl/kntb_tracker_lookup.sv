module kntb_tracker_lookup
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter  int unsigned PORT    = 0,
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    // stage 1 of the lookup
    input logic lookup_valid_l1,
    input logic lookup_usable_l1,
    input kntb_tlp_hdr_t lookup_hdr_l1,
    input logic lookup_malformed_l1,
    input kntb_trk_status_t status_l1,
    input kntb_trk_status_t successor_l1,
    input kntb_trk_static_t ram_static,
    input logic [NUM_PORTS-1:0] rcb_128,

    // engine and purges that own entries
    input kntb_trk_engine_e engine_q,
    input logic [INDEX_W-1:0] engine_entry_q,
    input logic [NUM_PORTS-1:0] purge_frozen,
    input logic purge_block_hold,
    input logic own_fence_wait,
    input logic block_walk,
    input logic [INDEX_W-1:0] block_walk_start,
    input logic [INDEX_W-1:0] block_walk_index,

    // chains being issued
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [  INDEX_W-1:0] open_head [NUM_PORTS],

    // decision
    output logic [INDEX_W-1:0] index_l1,
    output logic error_l1,
    output logic active_hit_l1,
    output logic late_hit_l1,
    output logic hold_l1,
    output logic purged_l1,
    output logic done_l1,
    output logic late_release_l1,
    output logic quarantine_l1,
    output logic [BC_W-1:0] remaining_next_l1,
    output logic crossed_l1,
    output logic [TRK_RESERVE_W-1:0] reserve_after_hold_l1,
    output kntb_trk_result_t lookup_result,

    // events of the lookup
    output logic l1_release_valid,
    output logic l1_uncharge_valid,
    output logic [NUM_PORTS-1:0] l1_finish_open,
    output logic [NUM_PORTS-1:0] l1_cancel_open,
    output logic l1_promote_valid,
    output logic job_push,
    output kntb_trk_job_t job_push_data
);

  logic queue_l1;

  // match
  logic [TRK_GEN_W-1:0] tag_generation_l1;
  logic [BC_W-1:0] span_l1;
  logic completion_ok_l1;
  logic generation_ok_l1;
  logic match_l1;
  logic last_l1;
  logic completer_last_l1;
  logic direct_l1;
  logic owned_l1;
  logic [TRK_RESERVE_W-1:0] piece_cells_l1;
  logic malformed_l1;

  assign index_l1 = lookup_hdr_l1.tag[INDEX_W-1:0];
  assign tag_generation_l1 = lookup_hdr_l1.tag[TAG_W-1:TRK_W];
  assign span_l1 = trk_payload_span(lookup_hdr_l1.length, lookup_hdr_l1.lower_addr[1:0]);

  // an 8-bit tag carries no generation and matches by index alone
  assign generation_ok_l1 = tag_generation_l1 == '0 || tag_generation_l1 == status_l1.generation;
  assign completion_ok_l1 = lookup_hdr_l1.tlp_type == TLP_CPLD ||
      (lookup_hdr_l1.tlp_type == TLP_CPL && lookup_hdr_l1.cpl_status != CPL_SC);

  // A purge owns every entry in its scope until it is done, so none of their completions is
  // forwarded. Those of a requester's purge, and those of the entry a stall block holds, still
  // have their bytes counted, so that an entry put in quarantine leaves it once its bytes have
  // arrived. The own fence releases every entry and counts nothing.
  logic ignored_l1;
  logic [NUM_PORTS-1:0] purged_sources;

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      purged_sources[source] = purge_frozen[PORT] || purge_frozen[source];
    end
  end

  assign ignored_l1 = purge_frozen[PORT];
  assign purged_l1 = purged_sources[status_l1.source] ||
      (purge_block_hold && index_l1 == engine_entry_q);
  assign match_l1 = lookup_valid_l1 && lookup_usable_l1 && generation_ok_l1 && completion_ok_l1 &&
      lookup_hdr_l1.byte_count == status_l1.remaining && status_l1.remaining != '0 && !ignored_l1;
  // A completion that is not the last of its sub-request must end on the completer's own
  // boundary. One that does not is taken as a CA in its place, so that no joined piece ends off
  // the requester's boundary. The check is made as the lookup is accepted.
  assign malformed_l1 = lookup_malformed_l1;
  assign error_l1 = lookup_hdr_l1.cpl_status != CPL_SC || malformed_l1;
  assign last_l1 = error_l1 || lookup_hdr_l1.byte_count <= span_l1;
  // The completer still sends the rest of the sub-request after a malformed completion, so the
  // entry keeps counting those bytes and is quarantined instead of released.
  assign completer_last_l1 = lookup_hdr_l1.cpl_status != CPL_SC ||
      lookup_hdr_l1.byte_count <= span_l1;
  assign remaining_next_l1 = completer_last_l1 ? '0 : lookup_hdr_l1.byte_count - span_l1;

  // The head of a read queues at once unless earlier held completions still wait to be linked.
  // An entry that the engine is splicing or ending is released only by the engine, so a
  // completion for it is held and a late one does not release it.
  assign owned_l1 = engine_q inside {ENG_SPLICE, ENG_END, ENG_PURGE_LINK, ENG_PURGE_READ,
                                     ENG_PURGE_SYNTH} && engine_entry_q == index_l1;
  // While the own fence waits for the ingress, no completion makes a job, because the jobs
  // queued may not run before a block walk ends. An error completion that would end a head with
  // a successor is held instead, and the fence walk links it and ends the read.
  logic fence_held_l1;

  assign fence_held_l1 = own_fence_wait && error_l1 && status_l1.has_successor;
  assign direct_l1 = status_l1.head && status_l1.held == '0 && !owned_l1 && !fence_held_l1;
  // an entry ended by a malformed completion and not yet spliced, or one a purge holds, takes
  // the completion as late bytes
  assign active_hit_l1 = match_l1 && status_l1.state == TRK_ACTIVE && !status_l1.errored &&
      !purged_l1;
  assign late_hit_l1 = match_l1 && (status_l1.state == TRK_QUARANTINE ||
                                    (status_l1.state == TRK_ACTIVE &&
                                     (status_l1.errored || purged_l1)));
  assign queue_l1 = active_hit_l1 && direct_l1;
  assign hold_l1 = active_hit_l1 && !direct_l1;
  // A block walk takes each read at its head. A head that finishes while its successor lies
  // where the walk has already been is queued but kept as the head with no bytes left, so that
  // the read cannot move behind the walk and miss its CA. The walk then answers the rest. While
  // the own fence waits, a head whose successor would need a splice is kept in the same way, and
  // the fence walk links what the successor holds.
  logic [INDEX_W-1:0] successor_offset_l1;
  logic [INDEX_W-1:0] walk_offset_l1;
  logic splice_l1;
  logic deferred_l1;

  assign successor_offset_l1 = status_l1.successor[INDEX_W-1:0] - block_walk_start;
  assign walk_offset_l1 = block_walk_index - block_walk_start;
  assign splice_l1 = successor_l1.held != '0 || successor_l1.remaining == '0 ||
      successor_l1.errored;
  assign deferred_l1 = status_l1.has_successor && !error_l1 &&
      ((block_walk && successor_offset_l1 <= walk_offset_l1) || (own_fence_wait && splice_l1));
  assign done_l1 = queue_l1 && last_l1 && !deferred_l1;
  assign quarantine_l1 = done_l1 && malformed_l1;
  assign late_release_l1 = late_hit_l1 && status_l1.state == TRK_QUARANTINE && completer_last_l1 &&
      !owned_l1;

  // whether the read's queued data has reached a completion boundary of its requester
  logic [BC_W:0] block_reach_l1;
  logic [BC_W-1:0] delivered_l1;

  assign delivered_l1 = last_l1 ? lookup_hdr_l1.byte_count : span_l1;
  assign block_reach_l1 = (BC_W + 1)'(delivered_l1) + (BC_W + 1)'(
      rcb_128[status_l1.source] ? lookup_hdr_l1.lower_addr :
                                    {1'b0, lookup_hdr_l1.lower_addr[LA_W-2:0]});
  assign crossed_l1 = status_l1.crossed || (rcb_128[status_l1.source] ?
      block_reach_l1 >= (BC_W + 1)'(128) : block_reach_l1 >= (BC_W + 1)'(64));

  // a held piece stays charged to the split-read pool until its descriptor is freed
  assign piece_cells_l1 = malformed_l1 ? '0 :
      trk_piece_cells(lookup_hdr_l1.tlp_type, lookup_hdr_l1.length);
  assign reserve_after_hold_l1 = (status_l1.reserve_left > piece_cells_l1) ?
      status_l1.reserve_left - piece_cells_l1 : '0;

  // events of the lookup
  always_comb begin
    l1_release_valid = 1'b0;
    l1_uncharge_valid = 1'b0;
    l1_finish_open = '0;
    l1_cancel_open = '0;
    l1_promote_valid = 1'b0;
    job_push = 1'b0;
    job_push_data = '{
        kind: JOB_SPLICE,
        entry: status_l1.successor,
        generation: successor_l1.generation
    };

    if (done_l1) begin
      l1_release_valid  = !malformed_l1;
      l1_uncharge_valid = 1'b1;
      if (status_l1.has_successor) begin
        // a successor that holds completions, has all its bytes because the ingress dropped
        // what was held for it, or was ended by a malformed completion is finished by a job
        job_push = error_l1 || splice_l1;
        job_push_data.kind = error_l1 ? JOB_END : JOB_SPLICE;
        l1_promote_valid = !error_l1;
        // an error end of the head of a read still being issued cancels it with the return of
        // the head's pool cells, before the egress can issue another sub-request with them
        l1_cancel_open[status_l1.source] = error_l1 && open_chain[status_l1.source] &&
            open_head[status_l1.source] == index_l1;
      end else if (!status_l1.chain_last) begin
        l1_finish_open[status_l1.source] = !error_l1;
        l1_cancel_open[status_l1.source] = error_l1;
      end
    end else if (late_release_l1) begin
      l1_release_valid = 1'b1;
    end
  end

  // result of the lookup
  // restored fields are zeroed on a miss, because the static read may be undefined then
  always_comb begin
    lookup_result = '0;
    lookup_result.lookup = 1'b1;
    lookup_result.action = queue_l1 ? TRK_DO_QUEUE : (hold_l1 ? TRK_DO_HOLD : TRK_DO_DROP);
    lookup_result.entry = TRK_W'(index_l1);
    lookup_result.byte_count = lookup_hdr_l1.byte_count;
    lookup_result.lower_addr = lookup_hdr_l1.lower_addr;
    lookup_result.cpl_status = malformed_l1 ? CPL_CA : lookup_hdr_l1.cpl_status;
    if (active_hit_l1) begin
      lookup_result.malformed = malformed_l1;
      lookup_result.source = status_l1.source;
      lookup_result.requester_id = ram_static.requester_id;
      lookup_result.tag = ram_static.tag;
      lookup_result.first = ram_static.first;
      lookup_result.byte_count = lookup_hdr_l1.byte_count + ram_static.bytes_after;
    end
  end


  // the tag, byte count, length, lower address, status and type are read, and of the successor
  // only its generation, held count and remaining bytes
  logic unused_fields;
  assign unused_fields = ^{lookup_hdr_l1, successor_l1, status_l1.age, ram_static};

endmodule
