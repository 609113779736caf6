module kntb_tracker_engine
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter logic [TRK_AGE_W-1:0] AGE_LIMIT = TRK_AGE_LIMIT,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned CREDIT_W = $clog2(TRK_OP_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMEOUT_W-1:0] regs_timeout_cycles,

    // entry state
    output kntb_trk_engine_e engine_q,
    output logic [INDEX_W-1:0] engine_entry_q,
    output logic [INDEX_W-1:0] sweep_index_q,
    input kntb_trk_status_t entry_status,
    input logic entry_touched,
    input logic late_valid,
    input logic [BC_W-1:0] late_remaining,
    input logic sweep_blocked,
    output kntb_trk_status_t engine_status,
    input kntb_trk_status_t sweep_status,
    output logic engine_status_write,
    output kntb_trk_status_t engine_status_next,
    output logic age_write,
    output logic [TRK_AGE_W-1:0] age_next,
    output logic sweep_release,

    // events of the cycle
    output logic release_valid,
    output logic [INDEX_W-1:0] release_index,
    output logic [TRK_GEN_W-1:0] release_generation,
    output logic uncharge_valid,
    output kntb_port_t uncharge_source,
    output logic [NUM_PORTS-1:0] finish_open,
    output logic [NUM_PORTS-1:0] cancel_open,
    output logic promote_valid,
    output logic [INDEX_W-1:0] promote_index,

    // jobs and held lists
    input logic job_valid,
    input kntb_trk_job_t job_head,
    output logic job_pop,
    input logic park_valid,
    input kntb_desc_idx_t park_desc,
    output logic park_pop,

    // lookup pipeline and static fields
    input logic lookup_fire,
    input logic lookup_valid_l1,
    output logic engine_ram_read,
    input kntb_trk_static_t ram_static,
    output logic engine_wants_slot,

    // operations toward the ingress
    output logic engine_emit,
    output kntb_trk_result_t engine_op,
    input logic ing_trk_op_credit,
    output logic [CREDIT_W-1:0] op_credits_q,

    // room for one more built completion toward each requester, or none for the hold time
    input logic [NUM_PORTS-1:0] room_q,
    input logic [NUM_PORTS-1:0] slow_q,
    input logic [NUM_PORTS-1:0] stuck_q,
    output logic unanswered,

    input logic [NUM_PORTS-1:0] rcb_128,

    // containment purges, any number at once
    input logic [NUM_PORTS-1:0] purge_request,
    input logic [NUM_PORTS-1:0] purge_fence,
    input logic [NUM_PORTS-1:0] open_chain,
    input logic [NUM_PORTS-1:0] open_head_next,
    input kntb_trk_static_t open_static[NUM_PORTS],
    input logic [INDEX_W-1:0] open_first[NUM_PORTS],
    input logic [INDEX_W-1:0] entry_first,
    output logic [NUM_PORTS-1:0] purge_done,
    output logic [NUM_PORTS-1:0] purge_frozen,
    output logic purge_block_hold,
    output logic block_walk,
    output logic [INDEX_W-1:0] block_walk_start,
    output logic [INDEX_W-1:0] block_walk_index,

    output kntb_err_event_t trk_regs_err
);

  typedef logic [INDEX_W-1:0] index_t;

  logic sweep_active_q;
  logic sweep_again_q;
  logic [TRK_GEN_W-1:0] timeout_generation_q;
  logic engine_slot;
  logic status_fresh_q;
  logic job_fresh_q;
  logic [TRK_GEN_W-1:0] job_generation_q;
  logic job_stale;
  logic [NUM_PORTS-1:0] purge_pending_q;
  logic [NUM_PORTS-1:0] walk_scope_q;
  logic [NUM_PORTS-1:0] open_scope_q;
  logic [NUM_PORTS-1:0] purged_source;
  logic [NUM_PORTS-1:0] walk_last;
  logic walk_fence;
  logic walk_block;
  logic walk_chain_q;
  logic walk_chain_start;
  logic open_own;
  logic purge_take;
  logic walk_chain_check_q;
  index_t purge_index_q;
  kntb_port_t purge_source_q;
  logic purge_exit;
  logic purge_done_next;
  logic purge_source_advance;
  logic [BC_W-1:0] open_bytes;
  logic [LA_W-1:0] open_lower_addr;
  kntb_trk_static_t open_fields;
  logic credit_ok;
  kntb_trk_engine_e engine_next;
  index_t engine_entry_next;
  logic sweep_advance;
  logic timeout_event;
  logic [BC_W-1:0] timeout_bytes;
  logic [LA_W-1:0] timeout_lower_addr;
  logic park_step;
  kntb_trk_action_e park_action;
  logic abort_emit;
  logic abort_open;
  kntb_trk_static_t abort_fields;
  logic quarantine_entry;
  logic release_entry;
  logic [NUM_PORTS-1:0] read_open_q;
  logic read_open;
  logic fence_splice;
  logic head_leave;
  logic head_ended;
  logic [NUM_PORTS-1:0] left_q;
  logic [NUM_PORTS-1:0] leave_source;
  logic own_join;
  logic room_given_up;
  logic timeout_room;
  logic timeout_head;
  logic [NUM_PORTS-1:0] timeout_leave;
  logic [NUM_PORTS-1:0] timeout_left_q;
  logic timeout_again;
  logic sweep_kick;
  logic [NUM_PORTS-1:0] list_ready;
  logic list_take;
  kntb_port_t list_pick;
  logic list_append;
  logic list_keep;
  logic list_pop;
  logic list_service_q;
  kntb_port_t list_port_q;
  logic own_walk;
  logic fence_walk;
  logic step_exit;
  logic job_listed;
  logic own_listed;

  assign engine_slot = !lookup_valid_l1;
  assign job_stale = job_fresh_q && status_fresh_q && !(engine_status.state == TRK_ACTIVE &&
      engine_status.generation == job_generation_q);
  assign credit_ok = op_credits_q != '0;

  // reads still being issued
  // Every walk and job that ends a read being issued cancels it before any of its cells go back
  // to the split-read pool, or the egress issues the next sub-request with them and the job
  // follows it to the end of the read. The entry is matched with the source's open chain by the
  // first entry of its read, from flops, because an end job walks entries that are not the head
  // of that chain and may find the read not yet cancelled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        read_open_q[port] <= open_chain[port] && open_first[port] == entry_first;
      end
    end
  end

  assign read_open = read_open_q[engine_status.source] && open_chain[engine_status.source];
  assign fence_splice = !walk_chain_q && engine_status.remaining == '0 &&
      !engine_status.errored && engine_status.has_successor;

  // purge scopes and walk position
  // Every purge joins the walk where it stands and leaves it after one full pass, so a purge
  // never waits for another to finish. A block of the own port freezes no lookup, because a
  // completion that arrives before the walk reaches its read is still delivered.

  kntb_tracker_scope #(
      .PORT   (PORT),
      .ENTRIES(ENTRIES)
  ) u_scope (
      .clk                 (clk),
      .rst_n               (rst_n),
      .purge_request       (purge_request),
      .purge_fence         (purge_fence),
      .purge_take          (purge_take),
      .walk_exit           (step_exit),
      .purge_source_advance(purge_source_advance),
      .purge_done_next     (purge_done_next),
      .own_left            ((left_q | leave_source) != '0),
      .own_again           ((left_q & (room_q | stuck_q)) != '0),
      .own_listed          (own_listed),
      .purge_pending_q     (purge_pending_q),
      .walk_scope_q        (walk_scope_q),
      .open_scope_q        (open_scope_q),
      .purged_source       (purged_source),
      .walk_fence          (walk_fence),
      .walk_block          (walk_block),
      .open_own            (open_own),
      .own_join            (own_join),
      .walk_last           (walk_last),
      .purge_index_q       (purge_index_q),
      .purge_source_q      (purge_source_q),
      .block_walk_start    (block_walk_start),
      .purge_done          (purge_done),
      .purge_frozen        (purge_frozen)
  );

  // lists of fenced reads waiting for room
  // Only the fence walk of the own port puts reads on the lists, because the fenced ingress
  // looks nothing up, so a listed head is changed by nothing but the engine. A block walk still
  // waits for room, as do the pass over reads being issued and the timeout sweep.
  index_t list_head_q[NUM_PORTS];
  index_t list_tail_q[NUM_PORTS];
  logic [INDEX_W:0] list_count_q[NUM_PORTS];
  index_t list_next_q[ENTRIES];
  logic [ENTRIES-1:0] listed_q;

  always_comb begin
    list_pick = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      list_ready[port] = list_count_q[port] != '0 &&
          (room_q[port] || stuck_q[port] || purged_source[port]);
      if (list_ready[port]) begin
        list_pick = kntb_port_t'(port);
      end
    end
  end

  assign list_pop = list_service_q && purge_exit && !list_keep;
  assign step_exit = purge_exit && !list_service_q;
  assign own_listed = listed_q != '0 || list_service_q;
  assign own_walk = walk_scope_q[PORT] || list_service_q;
  assign fence_walk = walk_fence || list_service_q;
  assign job_listed = listed_q[job_head.entry[INDEX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        list_head_q[port]  <= '0;
        list_tail_q[port]  <= '0;
        list_count_q[port] <= '0;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        list_next_q[entry] <= '0;
      end
      listed_q <= '0;
      list_service_q <= 1'b0;
      list_port_q <= '0;
    end else begin
      if (list_take) begin
        list_service_q <= 1'b1;
        list_port_q <= list_pick;
      end else if (list_service_q && purge_exit) begin
        list_service_q <= 1'b0;
      end

      if (list_append) begin
        listed_q[engine_entry_q] <= 1'b1;
        list_tail_q[engine_status.source] <= engine_entry_q;
        list_count_q[engine_status.source] <= list_count_q[engine_status.source] + 1'b1;
        if (list_count_q[engine_status.source] == '0) begin
          list_head_q[engine_status.source] <= engine_entry_q;
        end else begin
          list_next_q[list_tail_q[engine_status.source]] <= engine_entry_q;
        end
      end

      if (list_pop) begin
        listed_q[list_head_q[list_port_q]] <= 1'b0;
        list_head_q[list_port_q] <= list_next_q[list_head_q[list_port_q]];
        list_count_q[list_port_q] <= list_count_q[list_port_q] - 1'b1;
      end
    end
  end

  // timeout tick and error event
  logic tick;

  kntb_tracker_timeout u_timeout (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_timeout_cycles(regs_timeout_cycles),
      .tick               (tick),
      .timeout_event      (timeout_event),
      .timeout_bytes      (timeout_bytes),
      .timeout_lower_addr (timeout_lower_addr),
      .ram_static         (ram_static),
      .crossed            (engine_status.crossed),
      .rcb_128            (rcb_128[engine_status.source]),
      .trk_regs_err       (trk_regs_err)
  );

  // a sweep also starts once a requester passed over for want of room has room again
  assign timeout_again = (timeout_left_q & (room_q | stuck_q)) != '0;
  assign sweep_kick = tick || timeout_again;

  always_comb begin
    engine_next = engine_q;
    engine_entry_next = engine_entry_q;
    engine_wants_slot = 1'b0;
    engine_emit = 1'b0;
    engine_op = '0;
    engine_op.source = engine_status.source;
    engine_op.entry = TRK_W'(engine_entry_q);
    engine_op.desc_idx = park_desc;
    engine_status_write = 1'b0;
    engine_status_next = engine_status;
    engine_ram_read = 1'b0;
    park_pop = 1'b0;
    age_write = 1'b0;
    age_next = sweep_status.age + 1'b1;
    sweep_advance = 1'b0;
    sweep_release = 1'b0;
    job_pop = 1'b0;
    timeout_event = 1'b0;
    // an errored entry counts only the bytes a malformed completion left, which are not answered
    timeout_bytes = (engine_status.errored ? '0 : engine_status.remaining) +
        ram_static.bytes_after;
    timeout_lower_addr = ram_static.end_lower_addr - timeout_bytes[LA_W-1:0];
    open_fields = open_static[purge_source_q];
    open_bytes = open_fields.bytes_after;
    open_lower_addr = open_fields.end_lower_addr - open_bytes[LA_W-1:0];
    park_step = 1'b0;
    park_action = TRK_DO_LINK;
    abort_emit = 1'b0;
    abort_open = 1'b0;
    quarantine_entry = 1'b0;
    release_entry = 1'b0;
    purge_take = 1'b0;
    purge_exit = 1'b0;
    purge_done_next = 1'b0;
    purge_source_advance = 1'b0;
    walk_chain_start = 1'b0;
    head_leave = 1'b0;
    head_ended = 1'b0;
    leave_source = '0;
    unanswered = 1'b0;
    room_given_up = !room_q[engine_status.source] && stuck_q[engine_status.source];
    timeout_room = room_q[sweep_status.source] || stuck_q[sweep_status.source];
    timeout_head = sweep_status.state == TRK_ACTIVE && sweep_status.head && !sweep_status.errored &&
        sweep_status.remaining != '0 && sweep_status.held == '0 && sweep_status.age == AGE_LIMIT &&
        !listed_q[sweep_index_q];
    timeout_leave = '0;
    list_take = 1'b0;
    list_append = 1'b0;
    list_keep = 1'b0;

    release_valid = 1'b0;
    release_index = engine_entry_q;
    release_generation = engine_status.generation;
    uncharge_valid = 1'b0;
    uncharge_source = engine_status.source;
    finish_open = '0;
    cancel_open = '0;
    promote_valid = 1'b0;
    promote_index = engine_status.successor[INDEX_W-1:0];

    // engine side, only in cycles without a lookup result
    // A job is checked on the first good copy of its entry, because the lookup may have
    // finished or released the entry in the cycle it was taken, before the engine owned it.
    if (job_stale) begin
      engine_next = ENG_IDLE;
    end else if (!status_fresh_q && engine_q inside {ENG_SPLICE, ENG_END, ENG_TIMEOUT, ENG_PURGE,
                                                    ENG_PURGE_LINK, ENG_PURGE_SYNTH}) begin
      // The copy of the entry is a cycle old, so the engine waits for a clean one. The static
      // fields read for a timeout or a purge answer are not kept, so they are read again.
      if (engine_q == ENG_TIMEOUT) begin
        engine_next = ENG_TIMEOUT_READ;
      end else if (engine_q == ENG_PURGE_SYNTH) begin
        engine_next = ENG_PURGE_READ;
      end
    end else begin
      case (engine_q)
        ENG_IDLE: begin
          if (purge_pending_q != '0 || walk_scope_q != '0) begin
            purge_take = 1'b1;
            engine_entry_next = purge_index_q;
            engine_next = ENG_PURGE;
          end else if (list_ready != '0) begin
            list_take = 1'b1;
            engine_entry_next = list_head_q[list_pick];
            engine_next = ENG_PURGE;
          end else if (job_valid) begin
            // the list answers a listed read as the walk would, held completions included
            job_pop = 1'b1;
            if (!job_listed) begin
              engine_entry_next = job_head.entry[INDEX_W-1:0];
              engine_next = (job_head.kind == JOB_END) ? ENG_END : ENG_SPLICE;
            end
          end else if (sweep_active_q) begin
            engine_next = ENG_SWEEP;
          end
        end

        // Link the held completions of a head in arrival order. A splice then ends the head
        // when its bytes are in or an error completion was linked, and a purge builds the answer
        // of the head's read.
        ENG_SPLICE, ENG_PURGE_LINK: begin
          if (engine_q == ENG_PURGE_LINK && walk_chain_check_q) begin
            // A read that an error completion has ended already waits for its own end job, so
            // the block leaves it alone. Otherwise it is cancelled here, before its answer.
            if (engine_status.state == TRK_ACTIVE && engine_status.head && !engine_status.errored) begin
              cancel_open[engine_status.source] = read_open;
            end else begin
              purge_exit = 1'b1;
            end
          end else if (engine_status.held != '0) begin
            park_step = 1'b1;
          end else if (engine_q == ENG_PURGE_LINK) begin
            engine_next = ENG_PURGE_READ;
          end else begin
            engine_wants_slot = 1'b1;
            if (engine_slot) begin
              engine_next = ENG_IDLE;
              head_leave = engine_status.errored || engine_status.remaining == '0;
              head_ended = engine_status.errored;
            end
          end
        end

        // quarantine the rest of an ended read and free its held completions
        ENG_END: begin
          if (engine_status.state == TRK_ACTIVE) begin
            engine_wants_slot = 1'b1;
            if (engine_slot) begin
              quarantine_entry = 1'b1;
              uncharge_valid = 1'b1;
              cancel_open[engine_status.source] = read_open;
            end
          end else if (engine_status.held != '0) begin
            park_step = 1'b1;
            park_action = TRK_DO_FREE;
          end else begin
            engine_wants_slot = 1'b1;
            if (engine_slot) begin
              engine_next = ENG_IDLE;
              // the fence of the own port releases every entry, since nothing more is looked up
              release_entry = engine_status.remaining == '0 || fence_walk;
              if (engine_status.has_successor) begin
                engine_entry_next = engine_status.successor[INDEX_W-1:0];
                engine_next = ENG_END;
              end else if (walk_scope_q != '0 || list_service_q) begin
                purge_exit = 1'b1;
              end
            end
          end
        end

        // one entry per cycle: age it, time out a head, or return a quarantined entry
        ENG_SWEEP: begin
          if (job_valid || purge_pending_q != '0 || list_ready != '0) begin
            engine_next = ENG_IDLE;
          end else if (timeout_head && timeout_room) begin
            engine_entry_next = sweep_index_q;
            engine_next = ENG_TIMEOUT_READ;
            sweep_advance = 1'b1;
          end else if (timeout_head && !slow_q[sweep_status.source]) begin
            // A requester that takes its CAs has room again within a round trip, so the sweep
            // waits for it. One that has gone TRK_ROOM_WAIT cycles without room is passed over,
            // and a new sweep starts once it has room again.
          end else if (sweep_status.state == TRK_QUARANTINE && sweep_status.age == AGE_LIMIT) begin
            engine_wants_slot = 1'b1;
            if (engine_slot && !sweep_blocked) begin
              release_valid = 1'b1;
              release_index = sweep_index_q;
              release_generation = sweep_status.generation;
              sweep_release = 1'b1;
              sweep_advance = 1'b1;
            end
          end else if (!sweep_blocked) begin
            age_write = sweep_status.state != TRK_FREE && sweep_status.age != AGE_LIMIT;
            timeout_leave[sweep_status.source] = timeout_head;
            sweep_advance = 1'b1;
          end
        end

        // the static fields are read in a cycle that accepts no lookup
        ENG_TIMEOUT_READ: begin
          engine_wants_slot = credit_ok;
          if (credit_ok && !lookup_fire) begin
            engine_ram_read = 1'b1;
            engine_next = ENG_TIMEOUT;
          end
        end

        // no lookup was accepted in the cycle before, so this cycle has no lookup result
        ENG_TIMEOUT: begin
          engine_next = ENG_IDLE;
          if (engine_status.state == TRK_ACTIVE && engine_status.head && !engine_status.errored &&
            engine_status.remaining != '0 && engine_status.held == '0 &&
            engine_status.generation == timeout_generation_q) begin
            abort_emit = room_q[engine_status.source];
            unanswered = !room_q[engine_status.source];
            timeout_event = 1'b1;
            head_leave = 1'b1;
            head_ended = 1'b1;
          end
        end

        // Reads are taken from their heads and walked to their last sub-request, so that no
        // chain is left with an active entry behind a released one. The lookup does not touch
        // the entries in a fence's or a requester's scope while it runs. A read whose source is
        // purged too gets no answer, even from the own port, because its queues are detached.
        ENG_PURGE: begin
          if (!list_service_q && list_ready != '0) begin
            // a list with room is answered between two steps of the walk
            list_take = 1'b1;
            engine_entry_next = list_head_q[list_pick];
          end else if (!list_service_q && listed_q[engine_entry_q]) begin
            purge_exit = 1'b1;
          end else if (walk_fence && engine_status.state == TRK_QUARANTINE) begin
            engine_wants_slot = 1'b1;
            if (engine_slot) begin
              release_entry = 1'b1;
              purge_exit = 1'b1;
            end
          end else if (engine_status.state == TRK_ACTIVE && engine_status.head &&
                       (own_walk || walk_scope_q[engine_status.source])) begin
            if (purged_source[engine_status.source] || !own_walk) begin
              engine_next = ENG_END;
            end else if (room_given_up) begin
              unanswered = 1'b1;
              engine_next = ENG_END;
            end else if (!room_q[engine_status.source]) begin
              // A fence lists the read of a requester without room and goes on at once. A block
              // waits for room, because a requester that takes its CAs gets room again within a
              // round trip, but only until it has gone without room for TRK_ROOM_WAIT cycles.
              // From then on in this pass its reads are left at once.
              if (list_service_q) begin
                list_keep = 1'b1;
                purge_exit = 1'b1;
              end else if (walk_fence) begin
                list_append = 1'b1;
                purge_exit = 1'b1;
              end else if (slow_q[engine_status.source] || left_q[engine_status.source]) begin
                leave_source[engine_status.source] = 1'b1;
                purge_exit = 1'b1;
              end
            end else if (fence_walk) begin
              engine_next = ENG_PURGE_LINK;
            end else begin
              // A block still looks the head up, so it is taken in a cycle without a lookup
              // result and held from the next cycle on, as the chain of a read being issued is.
              engine_wants_slot = 1'b1;
              if (engine_slot) begin
                walk_chain_start = 1'b1;
                engine_next = ENG_PURGE_LINK;
              end
            end
          end else begin
            purge_exit = 1'b1;
          end
        end

        ENG_PURGE_READ: begin
          engine_wants_slot = credit_ok;
          if (credit_ok && !lookup_fire) begin
            engine_ram_read = 1'b1;
            engine_next = ENG_PURGE_SYNTH;
          end
        end

        // A fence goes on linking down the chain while the held data finishes each entry, because
        // the host sent those completions before the fence and a splice job may still be waiting
        // behind the walk. A linked error completion already answers the rest of the read.
        ENG_PURGE_SYNTH: begin
          if (engine_status.held != '0) begin
            engine_next = ENG_PURGE_LINK;
          end else begin
            abort_emit = timeout_bytes != '0 && !engine_status.errored && !fence_splice;
            // a blocked host may still answer the head, so its tag waits in quarantine
            release_entry = !walk_chain_q || engine_status.remaining == '0;
            quarantine_entry = !release_entry;
            uncharge_valid = 1'b1;
            if (engine_status.has_successor) begin
              engine_entry_next = engine_status.successor[INDEX_W-1:0];
              engine_next = fence_splice ? ENG_PURGE_LINK : ENG_END;
            end else begin
              purge_exit = 1'b1;
            end
          end
        end

        // a read of the own port with no sub-request left in flight is answered from the
        // fields of its last sub-request, and every read still being issued is stopped
        ENG_PURGE_OPEN: begin
          if (open_own && left_q[purge_source_q] && !purged_source[purge_source_q]) begin
            purge_source_advance = 1'b1;
          end else if (open_own && !purged_source[purge_source_q] &&
                       open_head_next[purge_source_q] && open_chain[purge_source_q] &&
                       open_bytes != '0 && !room_q[purge_source_q]) begin
            leave_source[purge_source_q] = !stuck_q[purge_source_q];
            unanswered = stuck_q[purge_source_q];
            cancel_open[purge_source_q] = stuck_q[purge_source_q];
            purge_source_advance = 1'b1;
          end else if (open_own && !purged_source[purge_source_q] &&
                       open_head_next[purge_source_q] && open_chain[purge_source_q]) begin
            engine_wants_slot = credit_ok;
            if (engine_slot && credit_ok) begin
              abort_emit = open_bytes != '0;
              abort_open = 1'b1;
              cancel_open[purge_source_q] = 1'b1;
              purge_source_advance = 1'b1;
            end
          end else begin
            cancel_open[purge_source_q] = open_chain[purge_source_q] &&
                (open_own || open_scope_q[purge_source_q]);
            purge_source_advance = 1'b1;
          end
          purge_done_next = purge_source_advance && purge_source_q == kntb_port_t'(NUM_PORTS - 1);
          if (purge_done_next) begin
            engine_next = ENG_IDLE;
          end
        end

        default: engine_next = ENG_IDLE;
      endcase
    end

    // A head leaves its read, released when its bytes are in and quarantined otherwise. An
    // ended read is walked by an end job, and the successor of a finished head is spliced.
    if (head_leave) begin
      release_entry = engine_status.remaining == '0;
      quarantine_entry = !release_entry;
      uncharge_valid = 1'b1;
      if (engine_status.has_successor) begin
        engine_entry_next = engine_status.successor[INDEX_W-1:0];
        engine_next = head_ended ? ENG_END : ENG_SPLICE;
        promote_valid = !head_ended;
        cancel_open[engine_status.source] = head_ended && read_open;
      end else if (!engine_status.chain_last) begin
        finish_open[engine_status.source] = !head_ended;
        cancel_open[engine_status.source] = head_ended;
      end
    end

    // link or free the oldest held completion of the entry
    if (park_step) begin
      engine_wants_slot = park_valid && credit_ok;
      if (engine_slot && park_valid && credit_ok) begin
        engine_emit = 1'b1;
        engine_op.action = park_action;
        park_pop = 1'b1;
        engine_status_write = 1'b1;
        engine_status_next.held = engine_status.held - 1'b1;
      end
    end

    // one CA completion for the bytes of the read not yet queued
    abort_fields = abort_open ? open_fields : ram_static;
    if (abort_emit) begin
      engine_emit = 1'b1;
      engine_op.action = TRK_DO_SYNTH;
      engine_op.requester_id = abort_fields.requester_id;
      engine_op.tag = abort_fields.tag;
      engine_op.first = abort_fields.first;
      engine_op.byte_count = abort_open ? open_bytes : timeout_bytes;
      engine_op.lower_addr = abort_open ? open_lower_addr : timeout_lower_addr;
      engine_op.cpl_status = CPL_CA;
      engine_op.attr = abort_fields.attr;
      engine_op.tc = abort_fields.tc;
      if (abort_open) begin
        engine_op.source = purge_source_q;
      end
    end

    // entry leaves the read
    if (quarantine_entry) begin
      engine_status_write = 1'b1;
      engine_status_next.state = TRK_QUARANTINE;
      engine_status_next.head = 1'b0;
      engine_status_next.age = '0;
    end
    if (release_entry) begin
      engine_status_write = 1'b1;
      engine_status_next.state = TRK_FREE;
      release_valid = 1'b1;
    end

    if (purge_exit) begin
      engine_entry_next = purge_index_q + 1'b1;
      engine_next = (walk_last != '0) ? ENG_PURGE_OPEN : ENG_PURGE;
    end

    // a listed read returns the engine to the walk, or to idle
    if (list_service_q && purge_exit) begin
      engine_entry_next = purge_index_q;
      engine_next = (walk_scope_q != '0) ? ENG_PURGE : ENG_IDLE;
    end
  end

  // state of the selected entry, registered
  // The copy is good when the entry did not change and nothing but the engine wrote it in the
  // cycle before. The engine's own write is folded in, so a splice still links one per cycle.
  // Late bytes that the lookup takes from the entry are folded in as well, so a completer that
  // answers the walked entry in small pieces does not hold the walk on it.
  kntb_trk_status_t status_load;

  always_comb begin
    status_load = engine_status_write ? engine_status_next : entry_status;
    if (late_valid) begin
      status_load.remaining = late_remaining;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_status <= '0;
      status_fresh_q <= 1'b0;
    end else begin
      engine_status <= status_load;
      status_fresh_q <= engine_entry_next == engine_entry_q && !entry_touched;
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENG_IDLE;
      engine_entry_q <= '0;
      timeout_generation_q <= '0;
      sweep_index_q <= '0;
      sweep_active_q <= 1'b0;
      sweep_again_q <= 1'b0;
      timeout_left_q <= '0;
      job_fresh_q <= 1'b0;
      job_generation_q <= '0;
      walk_chain_check_q <= 1'b0;
      walk_chain_q <= 1'b0;
      op_credits_q <= CREDIT_W'(TRK_OP_CREDITS);
      left_q <= '0;
    end else begin
      left_q <= own_join ? '0 : left_q | leave_source;
      engine_q <= engine_next;
      engine_entry_q <= engine_entry_next;
      if (walk_chain_start) begin
        walk_chain_check_q <= 1'b1;
      end else if (engine_q == ENG_PURGE_LINK && status_fresh_q && !job_stale) begin
        walk_chain_check_q <= 1'b0;
      end
      if (walk_chain_start) begin
        walk_chain_q <= 1'b1;
      end else if (purge_exit) begin
        walk_chain_q <= 1'b0;
      end
      job_fresh_q  <= (job_pop && !job_listed) || (job_fresh_q && !status_fresh_q);
      if (job_pop) begin
        job_generation_q <= job_head.generation;
      end
      if (engine_q == ENG_SWEEP) begin
        timeout_generation_q <= sweep_status.generation;
      end
      // a tick during a sweep starts the next sweep right after it
      timeout_left_q <= timeout_again ? '0 : timeout_left_q | timeout_leave;
      if (sweep_advance) begin
        sweep_index_q  <= sweep_index_q + 1'b1;
        sweep_active_q <= sweep_index_q != index_t'(ENTRIES - 1) || sweep_again_q || sweep_kick;
        sweep_again_q  <= sweep_index_q != index_t'(ENTRIES - 1) && (sweep_again_q || sweep_kick);
        if (engine_next == ENG_SWEEP && sweep_index_q == index_t'(ENTRIES - 1)) begin
          engine_q <= ENG_IDLE;
        end
      end else if (sweep_kick) begin
        sweep_active_q <= 1'b1;
        sweep_again_q  <= sweep_active_q;
      end
      op_credits_q <= op_credits_q - CREDIT_W'(engine_emit) + CREDIT_W'(ing_trk_op_credit);
    end
  end

  // While a stall block ends a read, the lookup drops the completions of the entry the engine
  // holds, so that no error completion is held behind the CA that the block builds.
  assign purge_block_hold = walk_chain_q;

  assign block_walk = walk_block;
  assign block_walk_index = purge_index_q;

  // whole status words are read where only some fields matter
  logic unused_fields;
  assign unused_fields = ^{sweep_status, engine_status_next, abort_fields};

endmodule
