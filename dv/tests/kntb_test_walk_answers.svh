// host r fills tracker c with 512-byte reads that c holds, then takes a function-level reset. From the event on, c
// answers every held read in 64-byte completions in the order it received them, so the pieces reach tracker c while
// its walk releases the entries of r into quarantine
class kntb_test_contain_walk_pieces extends kntb_test_containment;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned PIECE_BYTES = 64;
  // the 32 reserved and 160 shared tags a source can hold at one tracker
  localparam int unsigned READS = 192;
  localparam int unsigned ISSUE_LIMIT = 20000;
  localparam int unsigned ANSWER_LIMIT = 20000;
  localparam int unsigned SETTLE_CYCLES = 64;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 100000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg = env.controller[p].cfg;
      cfg.rcb_128 = 1'b0;
      cfg.max_read_request = 3'd2;
      env.set_port_cfg(p, cfg);
    end
    env.host[COMPLETER].ignore_percent = 100;
  endfunction

  function int unsigned allocated(logic [31:0] count);
    return int'(count[TRK_ALLOCATED_LSB+:9]);
  endfunction

  function int unsigned quarantined(logic [31:0] count);
    return int'(count[TRK_QUARANTINE_LSB+:9]);
  endfunction

  virtual task body();
    kntb_read entry;
    kntb_tlp held[$];
    logic [31:0] count;
    logic [1:0] resp;
    longint answers_done;
    int unsigned flr_before;
    int unsigned waited;
    int unsigned in_index_order;
    string what;

    what = "tracker walk under 64-byte answers in walk order";
    env.program_default();
    wait_credits();

    // every read of r held at c
    for (int n = 0; n < READS; n++) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_BYTES * n), READ_BYTES, entry);
    end
    waited = 0;
    while (env.host[COMPLETER].ignored_reads.size() < READS && waited < ISSUE_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[COMPLETER].ignored_reads.size() != READS) begin
      kntb_error($sformatf("%s: %0d of %0d reads reached host %0d, so the case was not reached", what,
                           env.host[COMPLETER].ignored_reads.size(), READS, COMPLETER));
      return;
    end
    wait_cycles(SETTLE_CYCLES);
    env.mgmt.trk_count(COMPLETER, count, resp);
    if (allocated(count) != READS) begin
      kntb_error($sformatf("%s: tracker %0d shows %0d entries allocated before the event, expected %0d", what,
                           COMPLETER, allocated(count), READS));
    end
    held = env.host[COMPLETER].ignored_reads;
    env.host[COMPLETER].ignored_reads.delete();
    in_index_order = 0;
    for (int i = 1; i < held.size(); i++) begin
      if (held[i].hdr.tag[7:0] > held[i-1].hdr.tag[7:0]) begin
        in_index_order++;
      end
    end
    $display("%s: %0d reads held at host %0d by cycle %0d, %0d of %0d steps in rising entry index", what, READS,
             COMPLETER, env.cycle, in_index_order, READS - 1);

    // c answers from the fence of r on, one piece a cycle while the bridge gives completion credits
    env.host[COMPLETER].ignore_percent = 0;
    env.host[COMPLETER].set_latency(0, 0);
    env.host[COMPLETER].cpl_piece_max = PIECE_BYTES;
    env.host[COMPLETER].split_percent = 0;
    env.host[COMPLETER].cpl_interleave_window = 1;
    env.host[COMPLETER].cpl_queue_limit = 16;
    flr_before = env.controller[REQUESTER].flr_done_count;
    fork
      begin
        wait_cycles(4);
        foreach (held[i]) begin
          env.host[COMPLETER].accept_read(held[i]);
        end
      end
    join_none
    contain(REQUESTER, EVENT_FLR);
    measure_containment(REQUESTER, EVENT_FLR, flr_before, what);

    // the requester's entries leave its account within the limit
    env.mgmt.trk_count(COMPLETER, count, resp);
    $display("%s: tracker %0d at purge done plus %0d cycles, %0d allocated, %0d in quarantine", what, COMPLETER,
             env.cycle - purge_at[REQUESTER], allocated(count), quarantined(count));
    if (purge_at[REQUESTER] >= 0 && purge_at[REQUESTER] - event_at[REQUESTER] <= CONTAINMENT_CYCLES &&
        allocated(count) != 0) begin
      kntb_error($sformatf("%s: %0d entries of tracker %0d still allocated after the purge of port %0d", what,
                           allocated(count), COMPLETER, REQUESTER));
    end

    // every byte answered, so quarantine empties
    waited = 0;
    while ((env.host[COMPLETER].jobs.size() != 0 || env.controller[COMPLETER].pending_count() != 0) &&
           waited < ANSWER_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    answers_done = env.cycle;
    wait_cycles(SETTLE_CYCLES);
    env.mgmt.trk_count(COMPLETER, count, resp);
    $display("%s", $sformatf({"%s: containment figure %0d cycles (limit %0d), last answer of host %0d sent %0d ",
                              "cycles after the event, tracker %0d then %0d allocated, %0d in quarantine"}, what,
                             figure[REQUESTER], CONTAINMENT_CYCLES, COMPLETER, answers_done - event_at[REQUESTER],
                             COMPLETER, allocated(count), quarantined(count)));
    if (env.host[COMPLETER].jobs.size() != 0) begin
      kntb_error($sformatf("%s: host %0d still has %0d reads to answer after %0d cycles", what, COMPLETER,
                           env.host[COMPLETER].jobs.size(), ANSWER_LIMIT));
    end
    if (resp != 2'b00 || allocated(count) != 0 || quarantined(count) != 0) begin
      kntb_error($sformatf({"%s: tracker %0d holds %0d allocated and %0d quarantined entries once every read is ",
                            "answered"}, what, COMPLETER, allocated(count), quarantined(count)));
    end
    wait_hosts_idle();
    expect_fenced(REQUESTER, what);
  endtask
endclass

// host x reads from host c and then stops taking completions with no completion credit left in the bridge. c holds
// every read (variant 0), answers the first 64 bytes of each (variant 1), or, splitting at 128 bytes, answers only
// the first sub-request (variant 2). A link down of c makes its tracker walk answer what is left of every read with a
// CA, which waits toward x behind any data. c holds every read and is released before the block in variant 3. x is
// then blocked by its stall score while host w writes to it, and released. In variant 4 c holds every read and its
// link goes down a set number of cycles (plusarg LEAD) before the block is due. x must receive nothing more of the
// reads it sent before the block. In variant 5 x reads its own BAR0_ID instead, and the block drops that
// completion and counts it once in PURGE_DROPS.READ_CPL of x
class kntb_test_block_walk_abort_release extends kntb_test_block_base;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int WRITER = 2;
  localparam int SPENDER = 3;
  localparam int unsigned READS = 4;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned SUB_REQUEST_BYTES = 128;
  localparam int unsigned SPLIT_POOL_CELLS = 128;
  localparam int unsigned ISSUE_LIMIT = 5000;
  localparam int unsigned RELEASE_WAIT = 4 * CONTAINMENT_CYCLES;
  localparam int HELD = 0;
  localparam int FIRST_PIECE = 1;
  localparam int FIRST_SUB_REQUEST = 2;
  localparam int COMPLETER_RELEASED = 3;
  localparam int FENCE_AT_BLOCK = 4;
  localparam int REGISTER_READ = 5;
  localparam int unsigned READ_BYTES[6] = '{64, 128, 512, 64, 64, 4};
  localparam int unsigned REGISTER_WAIT = 200;
  localparam int unsigned STALL_THRESHOLD = 1024;
  localparam int unsigned DEFAULT_LEAD = 40;
  localparam int unsigned PURGE_DROPS_ADDR = 'h3004;
  localparam int unsigned STATUS_STRIDE = 'h40;

  int variant;
  int unsigned lead;

  function new();
    super.new();
    watchdog_cycles = 100000;
    variant = HELD;
    lead = DEFAULT_LEAD;
    void'($value$plusargs("VARIANT=%d", variant));
    void'($value$plusargs("LEAD=%d", lead));
  endfunction

  // one completion header credit, which the read of the spender uses up once x stops returning credits
  virtual function void configure();
    kntb_port_cfg_t cfg;
    env.controller[REQUESTER].tx_hdr_capacity[CLS_CPL] = 1;
    env.host[SPENDER].set_latency(20, 40);
    env.host[COMPLETER].set_latency(20, 40);
    env.host[COMPLETER].cpl_piece_max = PIECE_BYTES;
    env.host[COMPLETER].split_percent = 0;
    if (variant inside {HELD, COMPLETER_RELEASED, FENCE_AT_BLOCK}) begin
      env.host[COMPLETER].ignore_percent = 100;
    end
    if (variant == FIRST_SUB_REQUEST) begin
      cfg = env.controller[COMPLETER].cfg;
      cfg.max_read_request = 3'd0;
      env.set_port_cfg(COMPLETER, cfg);
    end
  endfunction

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    kntb_read spent;
    logic [31:0] status;
    longint unsigned offset;
    longint unsigned addr;
    bit blocked;
    longint fenced;
    longint stalled;
    longint purged;
    longint released;
    int destination;
    int unsigned held_reads;
    int unsigned answered_reads;
    int unsigned waited;
    int unsigned delivered;
    logic [31:0] purge_drops;
    string what;

    what = (variant == REGISTER_READ) ? "register read of a host blocked before its completion was sent" :
        "CA of a fence walk toward a host blocked before it was sent";
    what = $sformatf("%s, variant %0d", what, variant);
    env.program_default();
    if (variant == FIRST_SUB_REQUEST) begin
      env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    end
    if (variant == FENCE_AT_BLOCK) begin
      env.mgmt.stall_threshold(REQUESTER, STALL_THRESHOLD);
    end
    wait_credits();
    env.model.port_may_block(REQUESTER);
    skip_memory[REQUESTER] = 1'b1;

    // x spends its only completion credit and returns none
    env.controller[REQUESTER].withhold[CLS_CPL] = 1'b1;
    read(REQUESTER, BAR_2, env.bar2_offset(SPENDER, 0), 4, spent);
    spent.status_free = 1'b1;
    wait_read(spent, ISSUE_LIMIT);
    if (!spent.done || env.controller[REQUESTER].bridge_hdr_avail[CLS_CPL] != 0) begin
      kntb_error($sformatf("%s: the read of host %0d toward host %0d %s, %0d completion credits left", what,
                           REQUESTER, SPENDER, spent.done ? "ended" : "did not end",
                           env.controller[REQUESTER].bridge_hdr_avail[CLS_CPL]));
      return;
    end

    // a register read of x, whose completion waits for the credits of x
    if (variant == REGISTER_READ) begin
      read(REQUESTER, BAR_0, 0, READ_BYTES[variant], entry);
      entries.push_back(entry);
      wait_cycles(REGISTER_WAIT);
      if (entry.completions != 0) begin
        kntb_error($sformatf("%s: the register read reached host %0d with no completion credit", what, REQUESTER));
      end
    end

    // reads of x at c, answered in part or not at all
    held_reads = 0;
    answered_reads = 0;
    for (int n = 0; n < READS && variant != REGISTER_READ; n++) begin
      offset = env.bar2_offset(COMPLETER, 'h1000 * n);
      translate(REQUESTER, BAR_2, offset, destination, addr);
      case (variant)
        FIRST_PIECE: begin
          env.host[COMPLETER].stop_after_first[addr] = 1'b1;
          answered_reads++;
        end
        FIRST_SUB_REQUEST: begin
          for (int unsigned sub = SUB_REQUEST_BYTES; sub < READ_BYTES[variant]; sub += SUB_REQUEST_BYTES) begin
            env.host[COMPLETER].ignore_addr[addr+sub] = 1'b1;
            held_reads++;
          end
          answered_reads++;
        end
        default: held_reads++;
      endcase
      tracked_read(REQUESTER, BAR_2, offset, READ_BYTES[variant], entry);
      entry.status_free = 1'b1;
      entries.push_back(entry);
    end
    waited = 0;
    while ((env.host[COMPLETER].ignored_reads.size() < held_reads ||
            env.host[COMPLETER].reads_answered < answered_reads) && waited < ISSUE_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[COMPLETER].ignored_reads.size() != held_reads ||
        env.host[COMPLETER].reads_answered != answered_reads) begin
      kntb_error($sformatf({"%s: host %0d holds %0d reads and answered %0d, expected %0d and %0d, so the case was ",
                            "not reached"}, what, COMPLETER, env.host[COMPLETER].ignored_reads.size(),
                           env.host[COMPLETER].reads_answered, held_reads, answered_reads));
      return;
    end
    wait_cycles(100);

    // the fence walk of c answers what is left with CA, which waits for the credits of x
    if (!(variant inside {FENCE_AT_BLOCK, REGISTER_READ})) begin
      contain(COMPLETER, EVENT_LINK_DOWN);
      env.wait_purge_done(COMPLETER, MEASURE_LIMIT, fenced);
      if (fenced < 0) begin
        kntb_error($sformatf("%s: port %0d did not report contained after its link down", what, COMPLETER));
        return;
      end
      env.mgmt.contain_status(REQUESTER, status);
      if (status[BLOCKED_BIT] !== 1'b0) begin
        kntb_error($sformatf("%s: host %0d was blocked before the purge of port %0d ended, so the case was not reached",
                             what, REQUESTER, COMPLETER));
      end
      foreach (entries[i]) begin
        if (entries[i].completions != 0) begin
          kntb_error($sformatf("%s: read at %h reached host %0d with no completion credit", what, entries[i].addr,
                               REQUESTER));
        end
      end
      $display("%s: port %0d contained at cycle %0d with %0d reads of host %0d in its tracker", what, COMPLETER,
               fenced, READS, REQUESTER);
      if (variant == COMPLETER_RELEASED) begin
        readmit(COMPLETER);
      end
    end

    // x withholds every credit while w writes to it
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[REQUESTER].withhold[c] = 1'b1;
    end
    start_writing(WRITER, REQUESTER);

    // the stall score of x rises from the cycle its posted credits run out, so the link down of c can be placed
    // a set number of cycles ahead of the block
    if (variant == FENCE_AT_BLOCK) begin
      waited = 0;
      while (env.controller[REQUESTER].bridge_hdr_avail[CLS_P] != 0 &&
             env.controller[REQUESTER].bridge_data_avail[CLS_P] >= WRITE_BYTES / 16 && waited < ISSUE_LIMIT) begin
        wait_cycles(1);
        waited++;
      end
      stalled = env.cycle;
      while (env.cycle < stalled + STALL_THRESHOLD - lead) begin
        wait_cycles(1);
      end
      contain(COMPLETER, EVENT_LINK_DOWN);
    end
    wait_blocked(REQUESTER, blocked);
    writing = 1'b0;
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, REQUESTER, BLOCK_LIMIT));
      return;
    end
    $display("%s: host %0d blocked between cycles %0d and %0d", what, REQUESTER, clear_issue, blocked_return);
    if (variant == FENCE_AT_BLOCK) begin
      env.wait_purge_done(COMPLETER, MEASURE_LIMIT, fenced);
      if (fenced < 0) begin
        kntb_error($sformatf("%s: port %0d did not report contained after its link down", what, COMPLETER));
      end
      $display("%s", $sformatf({"%s: posted credits of host %0d ran out at cycle %0d, link down of port %0d at ",
                                "cycle %0d, contained at cycle %0d"}, what, REQUESTER, stalled, COMPLETER,
                               event_at[COMPLETER], fenced));
    end

    // x keeps withholding until the block purge has ended, so that no CA can leave before the purge reaches it
    env.wait_purge_done(REQUESTER, MEASURE_LIMIT, purged);
    foreach (entries[i]) begin
      if (entries[i].completions != 0) begin
        kntb_error($sformatf("%s: read at %h reached host %0d while it withheld its credits", what, entries[i].addr,
                             REQUESTER));
      end
    end

    // x takes its credits again and is released
    release_block(REQUESTER, what);
    released = env.cycle;
    wait_cycles(RELEASE_WAIT);
    delivered = 0;
    foreach (entries[i]) begin
      if (entries[i].completions != 0) begin
        delivered++;
      end
    end
    if (variant == REGISTER_READ) begin
      entry = entries[0];
      env.mgmt.read(AXIL_ADDR_W'(PURGE_DROPS_ADDR + STATUS_STRIDE * REQUESTER), purge_drops);
      $display("%s: PURGE_DROPS.READ_CPL of port %0d is %0d", what, REQUESTER, purge_drops[31:16]);
      if (entry.done || entry.completions != 0 || purge_drops[31:16] != 1) begin
        kntb_error($sformatf({"%s: the register read of host %0d %s with %0d completions, status %s, at cycle ",
                              "%0d, release at cycle %0d, PURGE_DROPS.READ_CPL %0d, expected no completion ",
                              "and one drop"},
                             what, REQUESTER, entry.done ? "ended" : "did not end", entry.completions,
                             entry.status.name(), entry.done_cycle, released, purge_drops[31:16]));
      end
    end else begin
      foreach (entries[i]) begin
        if (entries[i].completions != 0) begin
          kntb_error($sformatf({"%s: read of %0d bytes at %h (tag %0d) sent before the block got %0d completions, ",
                                "status %s, at cycle %0d, release at cycle %0d"}, what, entries[i].size,
                               entries[i].addr, entries[i].tag, entries[i].completions, entries[i].status.name(),
                               entries[i].done_cycle, released));
        end
      end
    end
    $display("%s: block purge done at cycle %0d, %0d of %0d reads of host %0d answered after its release at cycle %0d",
             what, purged, delivered, entries.size(), REQUESTER, released);

    // reads that got nothing end by the host's own timeout, which the host model does not run
    foreach (entries[i]) begin
      if (!entries[i].done) begin
        env.host[REQUESTER].outstanding.delete(entries[i].tag);
        env.host[REQUESTER].free_tags.push_back(entries[i].tag);
      end
    end
    if (variant == REGISTER_READ) begin
      env.model.abandon_requests(REQUESTER);
    end
    wait_hosts_idle();
  endtask
endclass
