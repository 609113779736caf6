module kntb_tracker
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned RESERVED = TRK_RESERVED_PER_SOURCE,
    parameter int unsigned DESCS = NUM_DESCS,
    parameter logic [TRK_AGE_W-1:0] AGE_LIMIT = TRK_AGE_LIMIT,
    parameter int unsigned ROOM_HOLD = TRK_ROOM_HOLD
) (
    input logic clk,
    input logic rst_n,
    input kntb_cfg_t regs_trk_cfg,
    input logic [NUM_PORTS-1:0] ctl_trk_rcb_128,

    // egress allocation
    output logic [NUM_PORTS-1:0] trk_egr_avail,
    output logic [NUM_PORTS-1:0] trk_egr_avail_second,
    output logic [NUM_PORTS-1:0] trk_egr_avail_third,
    output kntb_trk_tag_t trk_egr_free_tag,
    output kntb_trk_tag_t trk_egr_second_tag,
    output kntb_trk_tag_t trk_egr_third_tag,
    output logic [NUM_PORTS-1:0] trk_egr_head_next,
    input logic egr_trk_alloc_valid,
    input kntb_trk_entry_t egr_trk_alloc_entry,
    output logic trk_egr_cancel_valid,
    output kntb_port_t trk_egr_cancel_source,
    output logic [TRK_W-1:0] trk_egr_cancel_index,

    // ingress completion lookup and operations
    input logic ing_trk_lookup_valid,
    output logic trk_ing_lookup_ready,
    input kntb_tlp_hdr_t ing_trk_lookup_hdr,
    output logic trk_ing_result_valid,
    output kntb_trk_result_t trk_ing_result,
    input logic ing_trk_op_credit,
    input logic ing_trk_held_valid,
    input logic ing_trk_held_dropped,
    input logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells,
    input logic [TRK_W-1:0] ing_trk_held_entry,
    input kntb_desc_idx_t ing_trk_held_desc,
    input logic ing_trk_lookup_idle,
    input logic [NUM_PORTS-1:0] ing_trk_synth_skip,

    // built-completion descriptors given back by the buffer
    input logic [NUM_PORTS:0] cbuf_trk_synth_release,
    input kntb_port_t [NUM_PORTS:0] cbuf_trk_synth_dest,
    input logic [NUM_PORTS-1:0] cbuf_trk_synth_discard,

    // containment
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    output logic [NUM_PORTS-1:0] trk_ctn_purge_done,

    // split-read pool of the buffer
    output logic trk_cbuf_split_return_valid,
    output logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells,

    output kntb_err_event_t trk_regs_err,
    output logic trk_regs_unanswered,
    output logic [TRK_W:0] trk_regs_allocated,
    output logic [TRK_W:0] trk_regs_quarantined
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned SOURCES = NUM_PORTS - 1;
  localparam int unsigned STATIC_W = $bits(kntb_trk_static_t);
  localparam int unsigned JOB_W = $clog2(TRK_JOB_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(TRK_OP_CREDITS + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PTR_W-1:0] pointer_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_tracker: PORT %0d out of range", PORT);
  end
  if (ENTRIES != (1 << INDEX_W) || ENTRIES > (1 << TRK_W)) begin : g_entries_check
    $error("kntb_tracker: ENTRIES %0d must be a power of two up to %0d", ENTRIES, 1 << TRK_W);
  end
  if (SOURCES * RESERVED >= ENTRIES) begin : g_reserved_check
    $error("kntb_tracker: RESERVED %0d leaves no shared entry", RESERVED);
  end

  kntb_trk_status_t status_q[ENTRIES];
  logic lookup_ready_q;

  // allocation, free list and counts, the latter read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  kntb_trk_tag_t free_fifo_q[ENTRIES];
  pointer_t free_rd_ptr_q;
  pointer_t free_wr_ptr_q;
  count_t source_used_q[NUM_PORTS];
  count_t shared_used_q;
  count_t tail_used_q;
  logic uncharge_valid_q;
  kntb_port_t uncharge_source_q;
  kntb_trk_tag_t alloc_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] tail_sources_q;
  count_t tail_cap_q;
  index_t issue_index;
  logic issue_fire;
  logic alloc_valid_q;
  logic alloc_fire;
  index_t alloc_index;
  kntb_trk_status_t alloc_status;
  logic alloc_links;
  index_t link_index;
  logic [TRK_RESERVE_W-1:0] return_cancelled;
  logic static_write_q;
  index_t static_index_q;
  kntb_trk_static_t static_write_data;

  // chain being issued by each source, with the static fields of its last sub-request
  logic [NUM_PORTS-1:0] open_chain;
  logic [NUM_PORTS-1:0] open_head_next_q;
  kntb_trk_static_t open_static_q[NUM_PORTS];
  index_t open_head_q[NUM_PORTS];
  index_t open_first_q[NUM_PORTS];

  // engine state
  kntb_trk_engine_e engine_q;
  index_t engine_entry_q;

  // events of the cycle, from the lookup or the engine, never both
  logic release_valid;
  index_t release_index;
  logic [TRK_GEN_W-1:0] release_generation;
  logic retain_q;
  logic push_valid_q;
  index_t push_index_q;
  logic [TRK_GEN_W-1:0] push_generation_q;
  logic end_valid_q;
  index_t end_index_q;
  logic charge_uncharge_valid;
  kntb_port_t charge_uncharge_source;
  index_t alloc_first;
  logic [TRK_GEN_W-1:0] end_generation;
  logic alloc_active;
  logic uncharge_valid;
  logic charge_release_valid;
  kntb_port_t charge_release_source;
  logic [NUM_PORTS-1:0] finish_open;
  logic [NUM_PORTS-1:0] cancel_open;
  logic promote_valid;
  index_t promote_index;
  index_t promote_from;

  kntb_tracker_alloc #(
      .PORT    (PORT),
      .ENTRIES (ENTRIES),
      .RESERVED(RESERVED)
  ) u_alloc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_egr_avail        (trk_egr_avail),
      .trk_egr_avail_second (trk_egr_avail_second),
      .trk_egr_avail_third  (trk_egr_avail_third),
      .trk_egr_free_tag     (trk_egr_free_tag),
      .trk_egr_second_tag   (trk_egr_second_tag),
      .trk_egr_third_tag    (trk_egr_third_tag),
      .trk_egr_head_next    (trk_egr_head_next),
      .egr_trk_alloc_valid  (egr_trk_alloc_valid),
      .egr_trk_alloc_entry  (egr_trk_alloc_entry),
      .trk_egr_cancel_valid (trk_egr_cancel_valid),
      .trk_egr_cancel_source(trk_egr_cancel_source),
      .trk_egr_cancel_index (trk_egr_cancel_index),
      .release_valid        (push_valid_q),
      .release_index        (push_index_q),
      .release_generation   (push_generation_q),
      .uncharge_valid       (charge_uncharge_valid),
      .uncharge_source      (charge_uncharge_source),
      .finish_open          (finish_open),
      .cancel_open          (cancel_open),
      .promote_valid        (promote_valid),
      .promote_index        (promote_index),
      .promote_from         (promote_from),
      .end_valid            (end_valid_q),
      .end_index            (end_index_q),
      .end_generation       (end_generation),
      .issue_index          (issue_index),
      .alloc_valid_q        (alloc_valid_q),
      .alloc_tag_q          (alloc_tag_q),
      .alloc_index          (alloc_index),
      .alloc_first          (alloc_first),
      .alloc_status         (alloc_status),
      .alloc_links          (alloc_links),
      .link_index           (link_index),
      .cancelled_cells      (return_cancelled),
      .static_write_q       (static_write_q),
      .static_index_q       (static_index_q),
      .static_write_data    (static_write_data),
      .open_chain           (open_chain),
      .open_head_next_q     (open_head_next_q),
      .open_static_q        (open_static_q),
      .open_head_q          (open_head_q),
      .open_first_q         (open_first_q),
      .uncharge_valid_q     (uncharge_valid_q),
      .uncharge_source_q    (uncharge_source_q),
      .free_fifo_q          (free_fifo_q),
      .free_rd_ptr_q        (free_rd_ptr_q),
      .free_wr_ptr_q        (free_wr_ptr_q),
      .source_used_q        (source_used_q),
      .shared_used_q        (shared_used_q),
      .tail_sources         (tail_sources_q),
      .tail_cap             (tail_cap_q),
      .tail_used_q          (tail_used_q)
  );

  assign issue_fire = egr_trk_alloc_valid;
  assign alloc_fire = alloc_valid_q;

  // read completion boundary of each requester
  logic [NUM_PORTS-1:0] rcb_128_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcb_128_q <= '0;
    end else begin
      rcb_128_q <= ctl_trk_rcb_128;
    end
  end

  // cap on the reads that can leave a completion tail
  kntb_tracker_tail_cap #(
      .PORT   (PORT),
      .ENTRIES(ENTRIES),
      .DESCS  (DESCS)
  ) u_tail_cap (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_trk_cfg  (regs_trk_cfg),
      .rcb_128       (rcb_128_q),
      .tail_sources_q(tail_sources_q),
      .tail_cap_q    (tail_cap_q)
  );

  // lookup accept
  logic   lookup_fire;
  index_t lookup_index;
  logic   lookup_in_range;

  assign trk_ing_lookup_ready = lookup_ready_q;
  assign lookup_fire = ing_trk_lookup_valid && lookup_ready_q;
  assign lookup_index = ing_trk_lookup_hdr.tag[INDEX_W-1:0];

  if (INDEX_W < TRK_W) begin : g_index_range
    assign lookup_in_range = ing_trk_lookup_hdr.tag[TRK_W-1:INDEX_W] == '0;
  end else begin : g_index_full
    assign lookup_in_range = 1'b1;
  end

  // the engine reads the register file only in a cycle without a lookup
  logic engine_ram_read;
  index_t engine_index;
  kntb_trk_static_t ram_static;

  logic [STATIC_W-TRK_W-1:0] ram_fields;
  logic [TRK_W-1:0] ram_first;

  assign ram_static = {ram_fields, ram_first};

  // The first entry of the read is kept in flops beside the register file, because one
  // more byte in the word would take it from two macros to sixteen.
  kntb_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(STATIC_W - TRK_W)
  ) u_static_ram (
      .clk    (clk),
      .rd_en  (lookup_fire || engine_ram_read),
      .rd_addr(lookup_fire ? lookup_index : engine_index),
      .rd_data(ram_fields),
      .wr_en  (static_write_q),
      .wr_addr(static_index_q),
      .wr_data(static_write_data[STATIC_W-1:TRK_W])
  );

  kntb_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(TRK_W)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (lookup_fire || engine_ram_read),
      .rd_addr(lookup_fire ? lookup_index : engine_index),
      .rd_data(ram_first),
      .wr_en  (static_write_q),
      .wr_addr(static_index_q),
      .wr_data(static_write_data.first)
  );

  // lookup stage 1
  logic lookup_valid_l1;
  // the tag, byte count, length, lower address, status and type are read
  /* verilator lint_off UNUSEDSIGNAL */
  kntb_tlp_hdr_t lookup_hdr_l1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lookup_usable_l1;
  logic lookup_malformed_l1;

  // a read of an entry written or allocated in the same cycle is undefined, so such a lookup misses
  // The stage is reset although its valid qualifies every use, because the entry read of the
  // next lookup compares with its tag, and in the netlist an unknown there reached the entry state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_l1 <= 1'b0;
      lookup_hdr_l1 <= '0;
      lookup_malformed_l1 <= 1'b0;
      lookup_usable_l1 <= 1'b0;
    end else begin
      lookup_valid_l1 <= lookup_fire;
      if (lookup_fire) begin
        lookup_hdr_l1 <= ing_trk_lookup_hdr;
        lookup_malformed_l1 <= trk_off_boundary(
            ing_trk_lookup_hdr.tlp_type, ing_trk_lookup_hdr.cpl_status, ing_trk_lookup_hdr.length,
            ing_trk_lookup_hdr.lower_addr, ing_trk_lookup_hdr.byte_count, rcb_128_q[PORT]);
        lookup_usable_l1 <= lookup_in_range &&
            !(static_write_q && static_index_q == lookup_index) &&
            !(alloc_fire && alloc_index == lookup_index) &&
            !(issue_fire && issue_index == lookup_index);
      end
    end
  end

  // match and decision
  kntb_trk_status_t status_l1;
  kntb_trk_status_t successor_l1;
  index_t index_l1;
  logic error_l1;
  logic active_hit_l1;
  logic late_hit_l1;
  logic hold_l1;
  logic purged_l1;
  logic done_l1;
  logic late_release_l1;
  logic quarantine_l1;
  logic [BC_W-1:0] remaining_next_l1;
  logic crossed_l1;
  logic [TRK_RESERVE_W-1:0] reserve_after_hold_l1;
  kntb_trk_result_t lookup_result;
  logic [NUM_PORTS-1:0] purge_frozen;
  logic purge_block_hold;
  logic own_fence_wait;
  logic block_walk;
  logic [INDEX_W-1:0] block_walk_start;
  logic [INDEX_W-1:0] block_walk_index;
  logic l1_release_valid;
  logic l1_uncharge_valid;
  logic [NUM_PORTS-1:0] l1_finish_open;
  logic [NUM_PORTS-1:0] l1_cancel_open;
  logic l1_promote_valid;
  logic job_push;
  kntb_trk_job_t job_push_data;

  assign successor_l1 = status_q[status_l1.successor[INDEX_W-1:0]];

  kntb_tracker_lookup #(
      .PORT   (PORT),
      .ENTRIES(ENTRIES)
  ) u_lookup (
      .lookup_valid_l1      (lookup_valid_l1),
      .lookup_usable_l1     (lookup_usable_l1),
      .lookup_hdr_l1        (lookup_hdr_l1),
      .lookup_malformed_l1  (lookup_malformed_l1),
      .status_l1            (status_l1),
      .successor_l1         (successor_l1),
      .ram_static           (ram_static),
      .rcb_128              (rcb_128_q),
      .engine_q             (engine_q),
      .engine_entry_q       (engine_entry_q),
      .purge_frozen         (purge_frozen),
      .purge_block_hold     (purge_block_hold),
      .own_fence_wait       (own_fence_wait),
      .block_walk           (block_walk),
      .block_walk_start     (block_walk_start),
      .block_walk_index     (block_walk_index),
      .open_chain           (open_chain),
      .open_head            (open_head_q),
      .index_l1             (index_l1),
      .error_l1             (error_l1),
      .active_hit_l1        (active_hit_l1),
      .late_hit_l1          (late_hit_l1),
      .hold_l1              (hold_l1),
      .purged_l1            (purged_l1),
      .done_l1              (done_l1),
      .late_release_l1      (late_release_l1),
      .quarantine_l1        (quarantine_l1),
      .remaining_next_l1    (remaining_next_l1),
      .crossed_l1           (crossed_l1),
      .reserve_after_hold_l1(reserve_after_hold_l1),
      .lookup_result        (lookup_result),
      .l1_release_valid     (l1_release_valid),
      .l1_uncharge_valid    (l1_uncharge_valid),
      .l1_finish_open       (l1_finish_open),
      .l1_cancel_open       (l1_cancel_open),
      .l1_promote_valid     (l1_promote_valid),
      .job_push             (job_push),
      .job_push_data        (job_push_data)
  );

  // engine and its surroundings
  index_t sweep_index_q;
  logic [CREDIT_W-1:0] op_credits_q;
  kntb_trk_status_t engine_status;
  kntb_trk_status_t engine_write_status;
  kntb_trk_status_t sweep_status;
  logic engine_emit;
  logic engine_status_write;
  logic age_write;
  logic [TRK_AGE_W-1:0] age_next;
  logic sweep_release;
  logic [JOB_W:0] job_count;
  logic entry_release_valid;
  index_t engine_release_index;
  logic [TRK_GEN_W-1:0] engine_release_generation;
  logic engine_uncharge_valid;
  kntb_port_t engine_uncharge_source;
  logic [NUM_PORTS-1:0] engine_finish_open;
  logic [NUM_PORTS-1:0] engine_cancel_open;
  logic engine_promote_valid;
  index_t engine_promote_index;
  logic dropped_valid;
  index_t dropped_index;
  logic dropped_at_l1;
  logic [TRK_HELD_W-1:0] dropped_held_base;

  assign engine_index = engine_entry_q;

  // the engine acts only in cycles without a lookup in stage 1, so the two never collide
  assign release_valid = l1_release_valid || entry_release_valid;
  assign release_index = entry_release_valid ? engine_release_index : index_l1;
  // the generation comes with the release, so the push needs no second read of the entries
  assign release_generation = entry_release_valid ? engine_release_generation :
      status_l1.generation;
  assign uncharge_valid = l1_uncharge_valid || engine_uncharge_valid;

  // The first entry of a split read is held out of the free FIFO until the read has ended,
  // because the answered record of the egress marks names the read by that entry.
  logic leave_valid;
  logic [ENTRIES-1:0] retained;
  // read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic retain;
  index_t entry_first_q[ENTRIES];
  logic [TRK_LIVE_W-1:0] live_q[ENTRIES];
  logic [ENTRIES-1:0] live_pending;
  logic [$clog2(TRK_RETURN_DEPTH+1)-1:0] return_count_q;
  logic [ENTRIES-1:0] return_listed;
  logic [ENTRIES-1:0] ending;
  logic stage_valid_q;
  index_t stage_index_q;
  logic stage_uncharge_valid_q;
  kntb_port_t stage_uncharge_source_q;
  logic [ENTRIES-1:0] retain_charged_q;
  logic [TRK_W:0] end_uncharge_q[NUM_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */
  kntb_port_t end_source;

  assign leave_valid = done_l1 || (engine_status_write && engine_status.state == TRK_ACTIVE &&
                                   engine_write_status.state != TRK_ACTIVE);
  assign alloc_active = alloc_status.state == TRK_ACTIVE;
  assign end_generation = status_q[end_index_q].generation;
  assign end_source = status_q[end_index_q].source;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      retained[entry] = status_q[entry].state == TRK_RETAIN;
    end
  end

  kntb_tracker_first #(
      .ENTRIES(ENTRIES)
  ) u_first (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .alloc_fire             (alloc_fire),
      .alloc_index            (alloc_index),
      .alloc_first            (alloc_first),
      .alloc_active           (alloc_active),
      .leave_valid            (leave_valid),
      .leave_by_lookup        (done_l1),
      .lookup_index           (index_l1),
      .engine_index           (engine_entry_q),
      .open_chain             (open_chain),
      .open_first             (open_first_q),
      .cancel_open            (cancel_open),
      .release_valid          (release_valid),
      .release_index          (release_index),
      .release_generation     (release_generation),
      .retained               (retained),
      .uncharge_valid         (charge_release_valid),
      .uncharge_source        (charge_release_source),
      .end_source             (end_source),
      .stage_valid_q          (stage_valid_q),
      .stage_index_q          (stage_index_q),
      .stage_uncharge_valid_q (stage_uncharge_valid_q),
      .stage_uncharge_source_q(stage_uncharge_source_q),
      .retain                 (retain),
      .retain_q               (retain_q),
      .push_valid_q           (push_valid_q),
      .push_index_q           (push_index_q),
      .push_generation_q      (push_generation_q),
      .end_valid_q            (end_valid_q),
      .end_index_q            (end_index_q),
      .return_count_q         (return_count_q),
      .return_listed          (return_listed),
      .ending                 (ending),
      .retain_charged_q       (retain_charged_q),
      .end_uncharge_q         (end_uncharge_q),
      .charge_uncharge_valid  (charge_uncharge_valid),
      .charge_uncharge_source (charge_uncharge_source),
      .entry_first_q          (entry_first_q),
      .live_q                 (live_q),
      .live_pending           (live_pending)
  );

  // An entry stays charged to its source while it is in quarantine, so that quarantine never
  // takes the entries another source has reserved. The charge is released when the entry
  // becomes free, together with its release, and an entry that stops being active only gives
  // back its split-read cells.
  logic engine_quarantine_release;
  logic engine_charge_release;

  assign engine_quarantine_release = entry_release_valid &&
      (sweep_release || engine_status.state == TRK_QUARANTINE);
  assign engine_charge_release = engine_uncharge_valid ?
      engine_write_status.state != TRK_QUARANTINE : engine_quarantine_release;
  assign charge_release_valid = l1_release_valid || engine_charge_release;
  assign charge_release_source = sweep_release ? sweep_status.source :
      ((engine_uncharge_valid || entry_release_valid) ? engine_uncharge_source :
                                                         status_l1.source);

  assign finish_open = l1_finish_open | engine_finish_open;
  assign cancel_open = l1_cancel_open | engine_cancel_open;
  assign promote_valid = l1_promote_valid || engine_promote_valid;
  // a promotion comes with the release of the entry before it
  assign promote_from = engine_promote_valid ? engine_entry_q : index_l1;
  assign promote_index = engine_promote_valid ? engine_promote_index :
      status_l1.successor[INDEX_W-1:0];

  // room for built completions toward each requester
  logic engine_synth;
  kntb_port_t engine_synth_source;
  logic engine_unanswered;
  logic [NUM_PORTS-1:0] room_q;
  logic [NUM_PORTS-1:0] slow_q;
  logic [NUM_PORTS-1:0] stuck_q;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRK_SYNTH_W-1:0] synth_used_q[NUM_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */

  kntb_tracker_room #(
      .HOLD_CYCLES(ROOM_HOLD)
  ) u_room (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .synth_emit            (engine_synth),
      .synth_source          (engine_synth_source),
      .cbuf_trk_synth_release(cbuf_trk_synth_release),
      .cbuf_trk_synth_dest   (cbuf_trk_synth_dest),
      .cbuf_trk_synth_discard(cbuf_trk_synth_discard),
      .ing_trk_synth_skip    (ing_trk_synth_skip),
      .used_q                (synth_used_q),
      .room_q                (room_q),
      .slow_q                (slow_q),
      .stuck_q               (stuck_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_regs_unanswered <= 1'b0;
    end else begin
      trk_regs_unanswered <= engine_unanswered;
    end
  end

  // engine, jobs, held reports and purges
  kntb_tracker_control #(
      .PORT     (PORT),
      .ENTRIES  (ENTRIES),
      .DESCS    (DESCS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_control (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_timeout_cycles        (regs_trk_cfg.port[PORT].timeout_cycles),
      .rcb_128                    (rcb_128_q),
      .ctn_purge                  (ctn_purge),
      .ctn_purge_fence            (ctn_purge_fence),
      .ing_trk_lookup_idle        (ing_trk_lookup_idle),
      .ing_trk_op_credit          (ing_trk_op_credit),
      .ing_trk_held_valid         (ing_trk_held_valid),
      .ing_trk_held_dropped       (ing_trk_held_dropped),
      .ing_trk_held_cells         (ing_trk_held_cells),
      .ing_trk_held_entry         (ing_trk_held_entry),
      .ing_trk_held_desc          (ing_trk_held_desc),
      .status_q                   (status_q),
      .entry_first_q              (entry_first_q),
      .ram_static                 (ram_static),
      .lookup_fire                (lookup_fire),
      .lookup_index               (lookup_index),
      .lookup_valid_l1            (lookup_valid_l1),
      .index_l1                   (index_l1),
      .status_l1                  (status_l1),
      .late_hit_l1                (late_hit_l1),
      .late_release_l1            (late_release_l1),
      .purged_l1                  (purged_l1),
      .remaining_next_l1          (remaining_next_l1),
      .lookup_result              (lookup_result),
      .job_push                   (job_push),
      .job_push_data              (job_push_data),
      .issue_fire                 (issue_fire),
      .issue_index                (issue_index),
      .alloc_fire                 (alloc_fire),
      .alloc_index                (alloc_index),
      .alloc_links                (alloc_links),
      .link_index                 (link_index),
      .open_chain                 (open_chain),
      .open_head_next_q           (open_head_next_q),
      .open_static_q              (open_static_q),
      .open_first_q               (open_first_q),
      .retain_q                   (retain_q),
      .push_index_q               (push_index_q),
      .end_valid_q                (end_valid_q),
      .end_index_q                (end_index_q),
      .engine_q                   (engine_q),
      .engine_entry_q             (engine_entry_q),
      .sweep_index_q              (sweep_index_q),
      .engine_status              (engine_status),
      .sweep_status               (sweep_status),
      .engine_status_write        (engine_status_write),
      .engine_write_status        (engine_write_status),
      .age_write                  (age_write),
      .age_next                   (age_next),
      .sweep_release              (sweep_release),
      .engine_ram_read            (engine_ram_read),
      .engine_emit                (engine_emit),
      .op_credits_q               (op_credits_q),
      .job_count                  (job_count),
      .room_q                     (room_q),
      .slow_q                     (slow_q),
      .stuck_q                    (stuck_q),
      .engine_unanswered          (engine_unanswered),
      .engine_synth               (engine_synth),
      .engine_synth_source        (engine_synth_source),
      .lookup_ready_q             (lookup_ready_q),
      .entry_release_valid        (entry_release_valid),
      .engine_release_index       (engine_release_index),
      .engine_release_generation  (engine_release_generation),
      .engine_uncharge_valid      (engine_uncharge_valid),
      .engine_uncharge_source     (engine_uncharge_source),
      .engine_finish_open         (engine_finish_open),
      .engine_cancel_open         (engine_cancel_open),
      .engine_promote_valid       (engine_promote_valid),
      .engine_promote_index       (engine_promote_index),
      .dropped_valid              (dropped_valid),
      .dropped_index              (dropped_index),
      .dropped_at_l1              (dropped_at_l1),
      .dropped_held_base          (dropped_held_base),
      .uncharge_valid             (uncharge_valid),
      .return_cancelled           (return_cancelled),
      .trk_cbuf_split_return_valid(trk_cbuf_split_return_valid),
      .trk_cbuf_split_return_cells(trk_cbuf_split_return_cells),
      .trk_ctn_purge_done         (trk_ctn_purge_done),
      .purge_frozen               (purge_frozen),
      .purge_block_hold           (purge_block_hold),
      .own_fence_wait             (own_fence_wait),
      .block_walk                 (block_walk),
      .block_walk_start           (block_walk_start),
      .block_walk_index           (block_walk_index),
      .trk_ing_result_valid       (trk_ing_result_valid),
      .trk_ing_result             (trk_ing_result),
      .trk_regs_err               (trk_regs_err)
  );

  // entry state
  kntb_tracker_entries #(
      .ENTRIES(ENTRIES)
  ) u_entries (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_fire           (alloc_fire),
      .alloc_index          (alloc_index),
      .alloc_status         (alloc_status),
      .alloc_links          (alloc_links),
      .link_index           (link_index),
      .lookup_fire          (lookup_fire),
      .lookup_index         (lookup_index),
      .index_l1             (index_l1),
      .active_hit_l1        (active_hit_l1),
      .late_hit_l1          (late_hit_l1),
      .hold_l1              (hold_l1),
      .done_l1              (done_l1),
      .quarantine_l1        (quarantine_l1),
      .late_release_l1      (late_release_l1),
      .remaining_next_l1    (remaining_next_l1),
      .crossed_l1           (crossed_l1),
      .reserve_after_hold_l1(reserve_after_hold_l1),
      .error_l1             (error_l1),
      .dropped_at_l1        (dropped_at_l1),
      .dropped_valid        (dropped_valid),
      .dropped_index        (dropped_index),
      .dropped_held_base    (dropped_held_base),
      .engine_status_write  (engine_status_write),
      .engine_entry_q       (engine_entry_q),
      .engine_write_status  (engine_write_status),
      .sweep_release        (sweep_release),
      .sweep_index_q        (sweep_index_q),
      .age_write            (age_write),
      .age_next             (age_next),
      .promote_valid        (promote_valid),
      .promote_index        (promote_index),
      .retain_q             (retain_q),
      .push_index_q         (push_index_q),
      .end_valid_q          (end_valid_q),
      .end_index_q          (end_index_q),
      .status_q             (status_q),
      .status_l1            (status_l1),
      .trk_regs_allocated   (trk_regs_allocated),
      .trk_regs_quarantined (trk_regs_quarantined)
  );



  // whole status words are read where only some fields matter, and the checker reads the
  // credits, the job count and the engine's operations
  logic unused_fields;
  assign unused_fields = ^{regs_trk_cfg, engine_status, engine_write_status, sweep_status,
                           op_credits_q, job_count, engine_emit};

endmodule
