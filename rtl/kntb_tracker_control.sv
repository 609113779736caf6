module kntb_tracker_control
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter  int unsigned PORT = 0,
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    parameter  int unsigned DESCS = NUM_DESCS,
    parameter  logic [TRK_AGE_W-1:0] AGE_LIMIT = TRK_AGE_LIMIT,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned JOB_W = $clog2(TRK_JOB_DEPTH),
    localparam int unsigned CREDIT_W = $clog2(TRK_OP_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMEOUT_W-1:0] regs_timeout_cycles,
    input logic [NUM_PORTS-1:0] rcb_128,

    // ports of the tracker
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic ing_trk_lookup_idle,
    input logic ing_trk_op_credit,
    input logic ing_trk_held_valid,
    input logic ing_trk_held_dropped,
    input logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells,
    input logic [TRK_W-1:0] ing_trk_held_entry,
    input kntb_desc_idx_t ing_trk_held_desc,

    // entry state and static fields
    input kntb_trk_status_t status_q[ENTRIES],
    input logic [INDEX_W-1:0] entry_first_q[ENTRIES],
    input kntb_trk_static_t ram_static,

    // lookup
    input logic lookup_fire,
    input logic [INDEX_W-1:0] lookup_index,
    input logic lookup_valid_l1,
    input logic [INDEX_W-1:0] index_l1,
    input kntb_trk_status_t status_l1,
    input logic late_hit_l1,
    input logic late_release_l1,
    input logic purged_l1,
    input logic [BC_W-1:0] remaining_next_l1,
    input kntb_trk_result_t lookup_result,
    input logic job_push,
    input kntb_trk_job_t job_push_data,

    // allocation and chains being issued
    input logic issue_fire,
    input logic [INDEX_W-1:0] issue_index,
    input logic alloc_fire,
    input logic [INDEX_W-1:0] alloc_index,
    input logic alloc_links,
    input logic [INDEX_W-1:0] link_index,
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [NUM_PORTS-1:0] open_head_next_q,
    input kntb_trk_static_t open_static_q[NUM_PORTS],
    input logic [INDEX_W-1:0] open_first_q[NUM_PORTS],

    // first-entry unit
    input logic retain_q,
    input logic [INDEX_W-1:0] push_index_q,
    input logic end_valid_q,
    input logic [INDEX_W-1:0] end_index_q,

    // split-read pool cells to give back
    input logic uncharge_valid,
    input logic [TRK_RESERVE_W-1:0] return_cancelled,
    output logic trk_cbuf_split_return_valid,
    output logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells,

    // engine, sweep and their entry
    output kntb_trk_engine_e engine_q,
    output logic [INDEX_W-1:0] engine_entry_q,
    output logic [INDEX_W-1:0] sweep_index_q,
    output kntb_trk_status_t engine_status,
    output kntb_trk_status_t sweep_status,
    output logic engine_status_write,
    output kntb_trk_status_t engine_write_status,
    output logic age_write,
    output logic [TRK_AGE_W-1:0] age_next,
    output logic sweep_release,
    output logic engine_ram_read,
    output logic engine_emit,
    output logic [CREDIT_W-1:0] op_credits_q,
    output logic [JOB_W:0] job_count,
    input logic [NUM_PORTS-1:0] room_q,
    input logic [NUM_PORTS-1:0] slow_q,
    input logic [NUM_PORTS-1:0] stuck_q,
    output logic engine_unanswered,
    output logic engine_synth,
    output kntb_port_t engine_synth_source,
    output logic lookup_ready_q,

    // events of the engine
    output logic entry_release_valid,
    output logic [INDEX_W-1:0] engine_release_index,
    output logic [TRK_GEN_W-1:0] engine_release_generation,
    output logic engine_uncharge_valid,
    output kntb_port_t engine_uncharge_source,
    output logic [NUM_PORTS-1:0] engine_finish_open,
    output logic [NUM_PORTS-1:0] engine_cancel_open,
    output logic engine_promote_valid,
    output logic [INDEX_W-1:0] engine_promote_index,

    // held completions that the ingress dropped
    output logic dropped_valid,
    output logic [INDEX_W-1:0] dropped_index,
    output logic dropped_at_l1,
    output logic [TRK_HELD_W-1:0] dropped_held_base,

    // purges
    output logic [NUM_PORTS-1:0] trk_ctn_purge_done,
    output logic [NUM_PORTS-1:0] purge_frozen,
    output logic purge_block_hold,
    output logic own_fence_wait,
    output logic block_walk,
    output logic [INDEX_W-1:0] block_walk_start,
    output logic [INDEX_W-1:0] block_walk_index,

    output logic trk_ing_result_valid,
    output kntb_trk_result_t trk_ing_result,
    output kntb_err_event_t trk_regs_err
);

  typedef logic [INDEX_W-1:0] index_t;

  // engine
  logic sweep_blocked;
  kntb_trk_status_t engine_entry_raw;
  kntb_trk_status_t engine_entry_status;
  logic engine_entry_touched;
  logic engine_entry_late;
  logic park_valid;
  kntb_desc_idx_t park_desc;
  logic park_pop;
  logic engine_wants_slot;
  kntb_trk_result_t engine_op;
  kntb_trk_status_t engine_status_next;
  logic job_pop;
  logic engine_release_valid;

  // jobs
  kntb_trk_job_t job_fifo_q[TRK_JOB_DEPTH];
  logic [JOB_W:0] job_rd_ptr_q;
  logic [JOB_W:0] job_wr_ptr_q;
  logic [JOB_W:0] job_count_next;
  kntb_trk_job_t job_head;

  assign job_count = job_wr_ptr_q - job_rd_ptr_q;
  assign job_head = job_fifo_q[job_rd_ptr_q[JOB_W-1:0]];
  assign job_count_next = job_count + (JOB_W + 1)'(job_push) - (JOB_W + 1)'(job_pop);

  // The sweep leaves an entry alone in a cycle that accepts a lookup of it, so the lookup's copy
  // of the entry needs none of the sweep's writes.
  assign sweep_blocked = lookup_fire && lookup_index == sweep_index_q;
  assign engine_entry_raw = status_q[engine_entry_q];
  assign sweep_status = status_q[sweep_index_q];

  // held reports are registered on entry, which the held count allows for
  logic held_valid_q;
  logic held_dropped_q;
  index_t held_entry_q;
  kntb_desc_idx_t held_desc_q;
  logic [TLP_CELL_CNT_W-1:0] held_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_dropped_q <= 1'b0;
      held_entry_q <= '0;
      held_desc_q <= '0;
      held_cells_q <= '0;
    end else begin
      held_valid_q <= ing_trk_held_valid;
      if (ing_trk_held_valid) begin
        held_dropped_q <= ing_trk_held_dropped;
        held_entry_q <= ing_trk_held_entry[INDEX_W-1:0];
        held_desc_q <= ing_trk_held_desc;
        held_cells_q <= ing_trk_held_cells;
      end
    end
  end

  kntb_tracker_park #(
      .ENTRIES(ENTRIES),
      .DESCS  (DESCS)
  ) u_park (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(held_valid_q && !held_dropped_q),
      .append_entry(held_entry_q),
      .append_desc (held_desc_q),
      .head_entry  (engine_entry_q),
      .head_valid  (park_valid),
      .head_desc   (park_desc),
      .pop         (park_pop)
  );

  // a held completion that the ingress dropped is taken off its entry's count on top of the
  // other updates of the cycle
  // When the lookup holds a completion for the same entry, the two cancel and the lookup's
  // write keeps the count, so the lookup's decision only gates the drop's write.

  assign dropped_index = held_entry_q;
  assign dropped_valid = held_valid_q && held_dropped_q;
  assign dropped_at_l1 = dropped_valid && index_l1 == dropped_index;

  always_comb begin
    dropped_held_base = status_q[dropped_index].held;
    if (engine_status_write && engine_entry_q == dropped_index) begin
      dropped_held_base = engine_write_status.held;
    end
  end

  // answer of a stall block
  // Completions of the head that a block holds are counted as late bytes, but the block's CA
  // still covers them, because they were dropped. The engine is therefore shown the head's
  // remaining bytes as they stood before the first of them. A head whose bytes have all arrived
  // by the time the engine puts it in quarantine is released instead.
  logic block_head;
  logic block_late_hit;
  logic block_taken_q;
  logic block_spent_q;
  logic [BC_W-1:0] block_remaining_q;
  logic block_release;

  assign block_head = purge_block_hold &&
      engine_q inside {ENG_PURGE_LINK, ENG_PURGE_READ, ENG_PURGE_SYNTH};
  assign block_late_hit = block_head && late_hit_l1 && index_l1 == engine_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_taken_q <= 1'b0;
      block_spent_q <= 1'b0;
    end else if (!block_head) begin
      block_taken_q <= 1'b0;
      block_spent_q <= 1'b0;
    end else if (block_late_hit) begin
      block_taken_q <= 1'b1;
      block_spent_q <= remaining_next_l1 == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (block_late_hit && !block_taken_q) begin
      block_remaining_q <= status_l1.remaining;
    end
  end

  always_comb begin
    engine_entry_status = engine_entry_raw;
    if (block_taken_q && block_head) begin
      engine_entry_status.remaining = block_remaining_q;
    end
  end

  assign block_release = block_spent_q && block_head && engine_status_write &&
      engine_status_next.state == TRK_QUARANTINE;
  assign entry_release_valid = engine_release_valid || block_release;

  always_comb begin
    engine_write_status = engine_status_next;
    if (block_release) begin
      engine_write_status.state = TRK_FREE;
    end
  end

  // containment requests, registered on entry
  // The fence pulse of the own port is held until the ingress has passed on every completion
  // it received before the fence, because those are forwarded, and the purge drops every
  // completion from its pulse on. The ingress takes nothing new while fenced.
  logic [NUM_PORTS-1:0] purge_q;
  logic [NUM_PORTS-1:0] purge_fence_q;
  logic lookup_idle_q;
  logic fence_wait_q;
  logic fence_go;

  logic [NUM_PORTS-1:0] purge_next;
  logic [NUM_PORTS-1:0] purge_fence_next;

  assign fence_go = fence_wait_q && lookup_idle_q;
  assign own_fence_wait = fence_wait_q;

  always_comb begin
    purge_next = ctn_purge;
    purge_fence_next = ctn_purge_fence;
    purge_next[PORT] = (ctn_purge[PORT] && !ctn_purge_fence[PORT]) || fence_go;
    purge_fence_next[PORT] = fence_go;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
      purge_fence_q <= '0;
      lookup_idle_q <= 1'b0;
      fence_wait_q <= 1'b0;
    end else begin
      purge_q <= purge_next;
      purge_fence_q <= purge_fence_next;
      lookup_idle_q <= ing_trk_lookup_idle;
      if (ctn_purge[PORT] && ctn_purge_fence[PORT]) begin
        fence_wait_q <= 1'b1;
      end else if (fence_go) begin
        fence_wait_q <= 1'b0;
      end
    end
  end

  index_t engine_entry_first;

  assign engine_entry_first = entry_first_q[engine_entry_q];

  kntb_tracker_engine #(
      .PORT     (PORT),
      .ENTRIES  (ENTRIES),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_timeout_cycles(regs_timeout_cycles),
      .engine_q           (engine_q),
      .engine_entry_q     (engine_entry_q),
      .sweep_index_q      (sweep_index_q),
      .entry_status       (engine_entry_status),
      .entry_touched      (engine_entry_touched),
      .late_valid         (engine_entry_late),
      .late_remaining     (remaining_next_l1),
      .sweep_blocked      (sweep_blocked),
      .engine_status      (engine_status),
      .sweep_status       (sweep_status),
      .engine_status_write(engine_status_write),
      .engine_status_next (engine_status_next),
      .age_write          (age_write),
      .age_next           (age_next),
      .sweep_release      (sweep_release),
      .release_valid      (engine_release_valid),
      .release_index      (engine_release_index),
      .release_generation (engine_release_generation),
      .uncharge_valid     (engine_uncharge_valid),
      .uncharge_source    (engine_uncharge_source),
      .finish_open        (engine_finish_open),
      .cancel_open        (engine_cancel_open),
      .promote_valid      (engine_promote_valid),
      .promote_index      (engine_promote_index),
      .job_valid          (job_count != '0),
      .job_head           (job_head),
      .job_pop            (job_pop),
      .park_valid         (park_valid),
      .park_desc          (park_desc),
      .park_pop           (park_pop),
      .lookup_fire        (lookup_fire),
      .lookup_valid_l1    (lookup_valid_l1),
      .engine_ram_read    (engine_ram_read),
      .ram_static         (ram_static),
      .engine_wants_slot  (engine_wants_slot),
      .engine_emit        (engine_emit),
      .engine_op          (engine_op),
      .ing_trk_op_credit  (ing_trk_op_credit),
      .op_credits_q       (op_credits_q),
      .room_q             (room_q),
      .slow_q             (slow_q),
      .stuck_q            (stuck_q),
      .unanswered         (engine_unanswered),
      .rcb_128            (rcb_128),
      .purge_request      (purge_q),
      .purge_fence        (purge_fence_q),
      .open_chain         (open_chain),
      .open_head_next     (open_head_next_q),
      .open_static        (open_static_q),
      .open_first         (open_first_q),
      .entry_first        (engine_entry_first),
      .purge_done         (trk_ctn_purge_done),
      .purge_frozen       (purge_frozen),
      .purge_block_hold   (purge_block_hold),
      .block_walk         (block_walk),
      .block_walk_start   (block_walk_start),
      .block_walk_index   (block_walk_index),
      .trk_regs_err       (trk_regs_err)
  );

  // Every other cycle is left free of lookups while a walk is open or the engine waits for one,
  // so that a stream of completions cannot hold a purge past its limit. While the own fence
  // waits, lookups pass the job limit, because no lookup makes a job then and the jobs queued
  // cannot run while a block walk is open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ready_q <= 1'b0;
    end else begin
      lookup_ready_q <= (job_count_next < (JOB_W + 1)'(TRK_JOB_DEPTH - 2) || fence_wait_q) &&
          !((engine_wants_slot || purge_frozen != '0 || block_walk) && lookup_ready_q);
    end
  end

  // jobs from the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rd_ptr_q <= '0;
      job_wr_ptr_q <= '0;
    end else begin
      job_rd_ptr_q <= job_rd_ptr_q + (JOB_W + 1)'(job_pop);
      job_wr_ptr_q <= job_wr_ptr_q + (JOB_W + 1)'(job_push);
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_fifo_q[job_wr_ptr_q[JOB_W-1:0]] <= job_push_data;
    end
  end

  // the head that a stall block holds is read again instead
  assign engine_entry_late = late_hit_l1 && index_l1 == engine_entry_q && !purge_block_hold;

  // writes to the engine's entry other than its own
  // The successor of a lookup counts whether or not the lookup promotes it, to keep the
  // lookup's decision off this path. The engine's own promotion moves it to that entry.
  // An entry taken from the free FIFO counts from that cycle on, a cycle before it is written.
  // A block walk taken from idle can start on the entry that the last grant of the egress takes,
  // and would otherwise pass it as free in the cycle of the write.
  // A lookup of a purged source changes at most the remaining bytes of a matched entry, which
  // the engine takes into its copy, or releases it from quarantine, so the walk keeps its copy
  // through a stream of completions for the entry it holds.
  assign engine_entry_touched =
      (lookup_valid_l1 && !purged_l1 && (index_l1 == engine_entry_q ||
                           status_l1.successor[INDEX_W-1:0] == engine_entry_q)) ||
      (late_hit_l1 && index_l1 == engine_entry_q && (late_release_l1 || purge_block_hold)) ||
      (issue_fire && issue_index == engine_entry_q) ||
      (alloc_fire && alloc_index == engine_entry_q) ||
      (alloc_links && link_index == engine_entry_q) ||
      ((sweep_release || age_write) && sweep_index_q == engine_entry_q) ||
      (held_valid_q && held_dropped_q && dropped_index == engine_entry_q) ||
      (retain_q && push_index_q == engine_entry_q) || block_release ||
      (end_valid_q && end_index_q == engine_entry_q);

  // result
  logic result_valid_q;
  kntb_trk_result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= lookup_valid_l1 || engine_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_l1) begin
      result_q <= lookup_result;
    end else if (engine_emit) begin
      result_q <= engine_op;
    end
  end

  assign engine_synth = engine_emit && engine_op.action == TRK_DO_SYNTH;
  assign engine_synth_source = engine_op.source;

  assign trk_ing_result_valid = result_valid_q;
  assign trk_ing_result = result_q;

  // split-read pool: a sub-request gives back what its held pieces did not use when it stops
  // being active, one quarantined at allocation gives back all of it, and the cells of a held
  // piece that the ingress dropped go back at once
  // The three parts are registered before they are added, because the uncharge is selected late
  // in the cycle, so the buffer sees a return one cycle later.
  logic [TRK_RESERVE_W-1:0] return_uncharged;
  logic [TLP_CELL_CNT_W-1:0] return_dropped;
  logic return_valid_q;
  logic [TRK_RESERVE_W-1:0] return_uncharged_q;
  logic [TRK_RESERVE_W-1:0] return_cancelled_q;
  logic [TLP_CELL_CNT_W-1:0] return_dropped_q;
  logic split_return_valid_q;
  logic [CELL_CNT_W-1:0] split_return_cells_q;

  assign return_uncharged = !uncharge_valid ? '0 :
      (engine_uncharge_valid ? engine_status.reserve_left : status_l1.reserve_left);
  assign return_dropped = dropped_valid ? held_cells_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
      return_uncharged_q <= '0;
      return_cancelled_q <= '0;
      return_dropped_q <= '0;
      split_return_valid_q <= 1'b0;
      split_return_cells_q <= '0;
    end else begin
      return_valid_q <= (return_uncharged | return_cancelled | TRK_RESERVE_W'(return_dropped)) != '0;
      return_uncharged_q <= return_uncharged;
      return_cancelled_q <= return_cancelled;
      return_dropped_q <= return_dropped;
      split_return_valid_q <= return_valid_q;
      split_return_cells_q <= CELL_CNT_W'(return_uncharged_q) + CELL_CNT_W'(return_cancelled_q) +
          CELL_CNT_W'(return_dropped_q);
    end
  end

  assign trk_cbuf_split_return_valid = split_return_valid_q;
  assign trk_cbuf_split_return_cells = split_return_cells_q;

  // the lookup's entry is read for its bytes and successor only
  logic unused_fields;
  assign unused_fields = ^status_l1;

endmodule
