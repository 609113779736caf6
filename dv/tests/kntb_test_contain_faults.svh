// read R1 of host r is split in two at host x's max read request size. Its first half reaches r as data, and x
// answers the second half behind posted writes of x toward r while r withholds its posted and completion credits,
// so R1's last completion waits in the bridge. Reads of a third host then move the free fifo on until the entry of
// R1's first sub-request could be taken again, and x answers r's read R3, which has relaxed ordering, behind R1's
// completion. x is reset: R1 must end in its data and one CA, and R3, which no purged write holds, in its data
class kntb_test_contain_mark_shared_first extends kntb_test_contain_mark_base;
  localparam int FILLER = 1;
  localparam int unsigned READ_BYTES = 1024;
  localparam int unsigned SUB_BYTES = 512;
  localparam int unsigned LATER_BYTES = 64;
  localparam int unsigned FILLER_BYTES = 64;
  localparam int unsigned FILLER_DEPTH = 16;
  localparam int unsigned FILLER_BULK = 200;
  localparam int unsigned FILLER_LIMIT = 320;
  localparam int unsigned INDEX_BITS = 8;
  localparam longint unsigned FIRST_OFFSET = 'h4000;
  localparam longint unsigned LATER_OFFSET = 'h6000;
  localparam longint unsigned FILLER_OFFSET = 'h8000;
  localparam int unsigned ARRIVAL_LIMIT = 5000;
  localparam int unsigned ANSWER_CYCLES = 400;

  function new();
    super.new();
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    allow_4k_reads(REQUESTER);
    cfg = env.controller[TARGET].cfg;
    cfg.max_read_request = 3'd2;
    env.set_port_cfg(TARGET, cfg);
    env.host[TARGET].record_reads = 1'b1;
    env.host[TARGET].ignore_addr[kntb_env::bar2_target(REQUESTER, TARGET) + FIRST_OFFSET + SUB_BYTES] = 1'b1;
  endfunction

  // entry index of the read of host x that reached it with the given address, -1 if none did
  function int index_at(longint unsigned addr);
    for (int i = env.host[TARGET].read_log.size() - 1; i >= 0; i--) begin
      if ((longint'(env.host[TARGET].read_log[i].hdr.addr) & ~longint'(3)) == addr) begin
        return int'(env.host[TARGET].read_log[i].hdr.tag[INDEX_BITS-1:0]);
      end
    end
    foreach (env.host[TARGET].ignored_reads[i]) begin
      if ((longint'(env.host[TARGET].ignored_reads[i].hdr.addr) & ~longint'(3)) == addr) begin
        return int'(env.host[TARGET].ignored_reads[i].hdr.tag[INDEX_BITS-1:0]);
      end
    end
    return -1;
  endfunction

  task automatic wait_host_idle();
    while (env.host[TARGET].jobs.size() != 0 || env.controller[TARGET].pending_count() != 0) begin
      wait_cycles(1);
    end
  endtask

  task automatic wait_arrival(longint unsigned addr, string what);
    int unsigned waited;
    waited = 0;
    while (index_at(addr) < 0 && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (index_at(addr) < 0) begin
      kntb_error($sformatf("%s: no read reached host %0d at %h", what, TARGET, addr));
    end
  endtask

  // a read of the filler host, answered at once
  task automatic filler_read(int n, output kntb_read entry, output longint unsigned addr);
    byte unsigned expected[$];
    int destination;
    longint unsigned offset;
    offset = env.bar2_offset(TARGET, FILLER_OFFSET + FILLER_BYTES * (n % 256));
    translate(FILLER, BAR_2, offset, destination, addr);
    read(FILLER, BAR_2, offset, FILLER_BYTES, entry);
    fill_bytes(TARGET, addr, FILLER_BYTES, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  virtual task body();
    kntb_read first;
    kntb_read later;
    kntb_read entries[$];
    kntb_read entry;
    kntb_tlp request;
    byte unsigned data[$];
    byte unsigned expected[$];
    logic [31:0] count;
    logic [1:0] resp;
    longint unsigned base;
    longint unsigned addr;
    longint event_cycle;
    int first_index;
    int second_index;
    int filler_index;
    int fillers;
    int unsigned first_pieces;
    string what;

    what = "first entry of a read whose last completion waits";
    base = kntb_env::bar2_target(REQUESTER, TARGET);
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();

    // R1's first half reaches r
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, FIRST_OFFSET), READ_BYTES, first);
    first.partial_ok = 1'b1;
    wait_arrival(base + FIRST_OFFSET + SUB_BYTES, what);
    for (int waited = 0; waited < ARRIVAL_LIMIT && first.data.size() < SUB_BYTES; waited++) begin
      wait_cycles(1);
    end
    if (first.data.size() != SUB_BYTES) begin
      kntb_error($sformatf("%s: the first half of R1 delivered %0d bytes", what, first.data.size()));
    end
    first_pieces = first.completions;
    first_index = index_at(base + FIRST_OFFSET);
    second_index = index_at(base + FIRST_OFFSET + SUB_BYTES);

    // posted writes of x toward r, which r's credits hold, and R1's second half answered behind them
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    env.controller[REQUESTER].withhold[CLS_CPL] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    wait_cycles(200);
    env.host[TARGET].ignore_addr.delete();
    env.host[TARGET].accept_read(env.host[TARGET].ignored_reads.pop_front());
    wait_host_idle();
    wait_cycles(ANSWER_CYCLES);
    expect_held(first, what);
    $display("%s: R1 took entries %0d and %0d, and its last completion waits toward host %0d", what, first_index,
             second_index, REQUESTER);

    // the free fifo goes round until the entry released just before R1's first entry has been taken
    fillers = 0;
    filler_index = -1;
    while (fillers < FILLER_BULK) begin
      while (entries.size() >= FILLER_DEPTH) begin
        wait_read(entries[0]);
        expect_read(entries[0], CPL_SC, {what, ", read that moves the free fifo on"});
        void'(entries.pop_front());
      end
      filler_read(fillers, entry, addr);
      entries.push_back(entry);
      fillers++;
    end
    foreach (entries[i]) begin
      wait_read(entries[i]);
      expect_read(entries[i], CPL_SC, {what, ", read that moves the free fifo on"});
    end
    while (filler_index != second_index && fillers < FILLER_LIMIT) begin
      filler_read(fillers, entry, addr);
      wait_read(entry);
      expect_read(entry, CPL_SC, {what, ", read that moves the free fifo on"});
      filler_index = index_at(addr);
      fillers++;
    end
    if (filler_index != second_index) begin
      kntb_error($sformatf("%s: %0d reads of host %0d never took entry %0d of R1's second sub-request", what,
                           fillers, FILLER, second_index));
    end

    // R3 with relaxed ordering, answered behind the same writes but free to pass them
    request = new();
    request.hdr = kntb_host::request_header(TLP_MRD, bar_base(BAR_2) + env.bar2_offset(TARGET, LATER_OFFSET),
                                            LATER_BYTES, env.host[REQUESTER].requester_id);
    request.hdr.attr.ro = 1'b1;
    request.bar_hit = bar_hit_of(BAR_2);
    later = env.host[REQUESTER].issue(request);
    toward[TARGET].push_back(later);
    fill_bytes(TARGET, base + LATER_OFFSET, LATER_BYTES, expected);
    later.check_data = 1'b1;
    later.expect_data = expected;
    wait_arrival(base + LATER_OFFSET, what);
    wait_host_idle();
    wait_cycles(ANSWER_CYCLES);
    if (later.done) begin
      kntb_error($sformatf("%s: R3 ended while R1's completion ahead of it waited", what));
    end
    env.mgmt.trk_count(TARGET, count, resp);
    $display("%s: after %0d reads of host %0d, R3 took entry %0d, R1's first entry was %0d, TRK_COUNT reads %h", what,
             fillers, FILLER, index_at(base + LATER_OFFSET), first_index, count);

    // x is reset, and r takes its traffic again
    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    first.status_free = 1'b0;
    later.status_free = 1'b0;
    later.expect_status = CPL_SC;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].withhold[CLS_CPL] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    expect_read(first, CPL_CA, {what, ", R1"});
    expect_read(later, CPL_SC, {what, ", R3"});
    wait_cycles(ANSWER_CYCLES);
    $display("%s: R1 ended with %0d completions and %0d bytes, R3 with %0d completions and %0d bytes", what,
             first.completions, first.data.size(), later.completions, later.data.size());
    if (first.completions != first_pieces + 1 || first.data.size() != SUB_BYTES) begin
      kntb_error($sformatf("%s: R1 got %0d completions and %0d bytes, its first half in %0d and one CA expected", what,
                           first.completions, first.data.size(), first_pieces));
    end
    if (later.data.size() != LATER_BYTES) begin
      kntb_error($sformatf("%s: R3 got %0d completions and %0d bytes, its %0d bytes expected", what, later.completions,
                           later.data.size(), LATER_BYTES));
    end
  endtask
endclass

// buffer q holds a long purge walk of port w: completions toward w, which withholds its completion credits, and
// held completions of w's split reads, which the purge frees behind the walk. Host q meanwhile sends tlps of its own,
// so that one of them can wait at the enqueue port of buffer q while other ports are contained and released
class kntb_test_late_link_base extends kntb_test_containment;
  localparam int Q = 0;
  localparam int W = 1;
  localparam int unsigned SPLIT_READS = 8;
  localparam int unsigned SPLIT_BYTES = 1024;
  localparam int unsigned SUB_BYTES = 512;
  localparam int unsigned FILL_READS = 44;
  localparam int unsigned FILL_BYTES = 512;
  localparam int unsigned LATE_BYTES = 64;
  localparam longint unsigned SPLIT_OFFSET = 'h10000;
  localparam longint unsigned FILL_OFFSET = 'h40000;
  localparam longint unsigned LATE_OFFSET = 'h80000;
  localparam int unsigned POOL_CELLS = 64;
  localparam int unsigned WALK_CAP = 511;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned QUIET_CYCLES = 200;
  localparam int unsigned SETUP_LIMIT = 20000;
  localparam int unsigned DEFAULT_ROUNDS = 8;

  int unsigned rounds;
  int late_target;
  bit late_sending;
  bit late_reads;
  longint walk_event;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 400000;
    rounds = DEFAULT_ROUNDS;
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  virtual function void configure();
    allow_4k_reads(W);
    env.host[Q].set_latency(10, 30);
    for (int n = 0; n < SPLIT_READS; n++) begin
      env.host[Q].ignore_addr[kntb_env::bar2_target(W, Q) + SPLIT_OFFSET + 'h1000 * n] = 1'b1;
    end
  endfunction

  task automatic setup();
    env.program_default();
    env.mgmt.stall_threshold(W, STALL_NEVER);
    env.mgmt.split_pool(Q, POOL_CELLS);
    env.mgmt.dest_cap(Q, W, WALK_CAP);
    wait_credits();
  endtask

  task automatic wait_quiet(int port);
    longint start;
    start = env.cycle;
    while ((env.host[port].jobs.size() != 0 || env.controller[port].pending_count() != 0) &&
           env.cycle - start < SETUP_LIMIT) begin
      wait_cycles(1);
    end
    wait_cycles(QUIET_CYCLES);
  endtask

  // completions of w's reads fill buffer q, the second halves of its split reads held behind first halves that
  // q never sends
  task automatic fill_walk();
    kntb_read entry;
    env.controller[W].withhold[CLS_CPL] = 1'b1;
    for (int n = 0; n < SPLIT_READS; n++) begin
      read(W, BAR_2, env.bar2_offset(Q, SPLIT_OFFSET + 'h1000 * n), SPLIT_BYTES, entry);
    end
    wait_quiet(Q);
    for (int n = 0; n < FILL_READS; n++) begin
      throttle(W, 8);
      read(W, BAR_2, env.bar2_offset(Q, FILL_OFFSET + FILL_BYTES * n), FILL_BYTES, entry);
    end
    wait_quiet(Q);
  endtask

  // tlps of host q toward the late target, one at a time behind whatever holds its ingress
  task automatic keep_late();
    byte unsigned data[$];
    kntb_read entry;
    int n;
    n = 0;
    while (late_sending) begin
      throttle(Q, 4);
      if (!late_sending) begin
        break;
      end
      if (late_reads) begin
        entry = env.host[Q].read(BAR_2, env.bar2_offset(late_target, LATE_OFFSET + LATE_BYTES * (n % 256)),
                                 LATE_BYTES);
        if (entry == null) begin
          wait_cycles(1);
          continue;
        end
        toward[late_target].push_back(entry);
        entry.status_free = 1'b1;
      end else begin
        random_bytes(LATE_BYTES, data);
        void'(env.host[Q].write(BAR_2, env.bar2_offset(late_target, LATE_OFFSET + LATE_BYTES * (n % 256)), data));
      end
      n++;
    end
  endtask

  function void start_late(int target, bit reads);
    late_target = target;
    late_reads = reads;
    late_sending = 1'b1;
    fork
      keep_late();
    join_none
  endfunction

  // the walk of w starts; q's held first halves are answered once it is over, so that tracker q frees their entries
  task automatic start_walk();
    walk_event = env.cycle;
    fork
      contain(W, EVENT_FLR);
    join_none
    wait_cycles(1);
  endtask

  task automatic end_walk(string what, bit answer_held = 1'b1);
    bit held_addr[longint unsigned];
    longint seen;
    env.wait_purge_done(W, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, W));
    end else begin
      $display("%s: purge of port %0d done %0d cycles after its event", what, W, seen - walk_event);
    end
    held_addr = env.host[Q].ignore_addr;
    env.host[Q].ignore_addr.delete();
    while (answer_held && env.host[Q].ignored_reads.size() != 0) begin
      env.host[Q].accept_read(env.host[Q].ignored_reads.pop_front());
    end
    env.host[Q].ignored_reads.delete();
    env.host[Q].ignore_addr = held_addr;
    wait_quiet(Q);
    env.controller[W].withhold[CLS_CPL] = 1'b0;
    readmit(W);
  endtask

  task automatic fence_and_release(int port, string what, output longint released);
    longint seen;
    env.wait_purge_done(port, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, port));
    end
    readmit(port);
    released = env.cycle;
  endtask
endclass

// a posted write of host q toward host x waits at the enqueue port of buffer q behind the walk of port w, while x is
// reset, purged and released. The write arrived before the containment of x, so it must never reach x
class kntb_test_contain_late_link_release extends kntb_test_late_link_base;
  localparam int X = 3;
  localparam int unsigned FIRST_DELAY = 30;
  localparam int unsigned DELAY_STEP = 15;

  virtual task body();
    longint released;
    longint event_cycle;
    string what;

    setup();
    for (int round = 0; round < rounds; round++) begin
      what = $sformatf("late link toward a released port, round %0d", round);
      fill_walk();
      start_late(X, 1'b0);
      wait_cycles(20);
      start_walk();
      wait_cycles(FIRST_DELAY + DELAY_STEP * round);
      event_cycle = env.cycle;
      contain(X, kntb_port_event_e'(round % 3));
      fence_and_release(X, what, released);
      $display("%s: port %0d contained %0d cycles after port %0d and released %0d cycles after its event", what, X,
               event_cycle - walk_event, W, released - event_cycle);
      wait_cycles(100);
      late_sending = 1'b0;
      end_walk(what);
      wait_hosts_idle();
    end
  endtask
endclass

// a read of host x toward host y waits at the enqueue port of buffer x behind the walk of port w, y is purged, and x
// is reset. x's buffer has reported its purge done when the walk of y answers the read, and host x, once released,
// must receive no completion for a tag from before its reset
class kntb_test_contain_late_answer_fenced extends kntb_test_late_link_base;
  localparam int Y = 2;
  localparam int unsigned FIRST_DELAY = 30;
  localparam int unsigned DELAY_STEP = 10;
  localparam int unsigned FENCE_AFTER = 20;
  localparam int unsigned HOST_QUIET = 1000;

  virtual task body();
    longint released;
    longint y_event;
    longint x_event;
    longint seen;
    longint unsigned received;
    string what;

    setup();
    for (int round = 0; round < rounds; round++) begin
      what = $sformatf("late answer toward a fenced port, round %0d", round);
      fill_walk();
      start_late(Y, 1'b1);
      wait_cycles(20);
      start_walk();
      wait_cycles(FIRST_DELAY + DELAY_STEP * round);
      y_event = env.cycle;
      fork
        contain(Y, EVENT_LINK_DOWN);
      join_none
      wait_cycles(FENCE_AFTER);
      late_sending = 1'b0;
      x_event = env.cycle;
      contain(Q, kntb_port_event_e'(round % 3));
      fence_and_release(Q, what, released);
      received = env.host[Q].completions_received;
      $display("%s: port %0d contained %0d cycles after port %0d and %0d after port %0d, released %0d cycles later",
               what, Q, x_event - walk_event, W, x_event - y_event, Y, released - x_event);

      // the released host issues nothing, so any completion it receives answers a read from before its reset
      wait_cycles(HOST_QUIET);
      env.wait_purge_done(Y, MEASURE_LIMIT, seen);
      readmit(Y);
      end_walk(what, 1'b0);
      wait_hosts_idle();
      if (env.host[Q].completions_received != received) begin
        kntb_error($sformatf("%s: host %0d received %0d completions after its release without a read of its own",
                             what, Q, env.host[Q].completions_received - received));
      end
    end
  endtask
endclass

// the case of contain_release_held, with requester r withholding its credits for good at a STALL_THRESHOLD of
// 0xFFFF. The second release of x must stay held for 65,536 cycles, then the two completions from before the first
// release are dropped and counted in FENCE_DROPS of x, and the release follows within 16 cycles of the drops. The
// reads of r get nothing more and end by r's own timeout, which the test stands in for
class kntb_test_contain_release_hold_bound extends kntb_test_contain_mark_two_releases;
  localparam int unsigned FENCE_DROPS = 'h78;
  localparam int unsigned HOLD_CYCLES = 65536;
  localparam int unsigned HOLD_EARLY_CHECK = 1024;
  localparam int unsigned DROP_WAIT = CONTAINMENT_CYCLES;
  localparam int unsigned OLD_COMPLETIONS = 2;

  function new();
    super.new();
    watchdog_cycles = 120000;
  endfunction

  task automatic fence_drops(output logic [31:0] value);
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(TARGET) + FENCE_DROPS), value);
  endtask

  // the read ends at the requester without a completion, so neither the host nor the model waits for one
  function void abandon(kntb_read entry);
    env.host[entry.port].finish_read(entry, CPL_CA);
    for (int index = 0; index < env.model.requests[entry.port].size(); index++) begin
      if (env.model.requests[entry.port][index].tlp.hdr.tag == entry.request.hdr.tag) begin
        env.model.requests[entry.port][index].optional = 1'b1;
      end
    end
  endfunction

  virtual task body();
    kntb_read clean;
    kntb_read marked;
    kntb_read fresh;
    byte unsigned data[$];
    logic [31:0] status;
    logic [31:0] drops_before;
    logic [31:0] drops;
    longint unsigned answered_before;
    longint release_cycle;
    longint drops_seen;
    string what;

    what = "held release of a requester that withholds its credits for good";
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();

    // answered before x's posted writes, then one answered behind them
    answered_before = env.host[TARGET].reads_answered;
    fill_read('h4000, clean);
    wait_answered(answered_before, what);
    wait_cycles(50);
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    wait_cycles(200);
    answered_before = env.host[TARGET].reads_answered;
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h5000), READ_BYTES, marked);
    wait_answered(answered_before, what);
    wait_cycles(ANSWER_CYCLES);

    // the first release, then a second fence whose release the old completions hold
    fence_and_release(EVENT_FLR, what);
    clean.status_free = 1'b0;
    marked.status_free = 1'b0;
    fence(EVENT_LINK_DOWN, what);
    clean.status_free = 1'b0;
    marked.status_free = 1'b0;
    fence_drops(drops_before);
    write_release();
    release_cycle = env.cycle;
    wait_cycles(HOLD_AFTER_RELEASE);
    env.mgmt.contain_status(TARGET, status);
    if (status[FENCED_BIT] !== 1'b1 || status[RELEASE_HELD_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS reads %h, the release must be held", what, status));
    end

    // still held shortly before the bound
    while (env.cycle < release_cycle + HOLD_CYCLES - HOLD_EARLY_CHECK) begin
      wait_cycles(64);
    end
    env.mgmt.contain_status(TARGET, status);
    $display("%s: CONTAIN_STATUS of port %0d reads %h %0d cycles after the release write", what, TARGET, status,
             env.cycle - release_cycle);
    if (status[FENCED_BIT] !== 1'b1 || status[RELEASE_HELD_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: the release was taken %0d cycles after its write, before the hold of %0d cycles ended",
                           what, env.cycle - release_cycle, HOLD_CYCLES));
    end

    // the old completions are dropped at the bound, and the release follows them within 16 cycles
    drops_seen = -1;
    while (env.cycle < release_cycle + HOLD_CYCLES + DROP_WAIT) begin
      fence_drops(drops);
      if (drops[15:0] - drops_before[15:0] >= OLD_COMPLETIONS) begin
        drops_seen = env.cycle;
        break;
      end
    end
    if (drops_seen < 0) begin
      kntb_error($sformatf("%s: FENCE_DROPS of port %0d rose by %0d within %0d cycles after the release write, %0d expected",
                           what, TARGET, drops[15:0] - drops_before[15:0], HOLD_CYCLES + DROP_WAIT, OLD_COMPLETIONS));
      return;
    end
    if (drops_seen < release_cycle + HOLD_CYCLES) begin
      kntb_error($sformatf("%s: the old completions were dropped %0d cycles after the release write", what,
                           drops_seen - release_cycle));
    end
    while (env.cycle < drops_seen + HELD_RELEASE_CYCLES) begin
      wait_cycles(1);
    end
    env.mgmt.contain_status(TARGET, status);
    $display("%s: FENCE_DROPS rose by %0d %0d cycles after the release write, CONTAIN_STATUS reads %h %0d cycles later",
             what, drops[15:0] - drops_before[15:0], drops_seen - release_cycle, status, env.cycle - drops_seen);
    if (status[FENCED_BIT] !== 1'b0 || status[RELEASE_HELD_BIT] !== 1'b0) begin
      kntb_error($sformatf("%s: the release had not been taken %0d cycles after the old completions were dropped",
                           what, HELD_RELEASE_CYCLES));
    end
    if (drops[15:0] - drops_before[15:0] != OLD_COMPLETIONS) begin
      kntb_error($sformatf("%s: FENCE_DROPS of port %0d rose by %0d, %0d expected", what, TARGET,
                           drops[15:0] - drops_before[15:0], OLD_COMPLETIONS));
    end
    env.model.port_release(TARGET);
    env.host[TARGET].contained = 1'b0;
    unavailable[TARGET] = 1'b0;

    // r takes its traffic again and receives nothing for the two reads
    abandon(clean);
    abandon(marked);
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].return_hdr[CLS_CPL] += 64;
    env.controller[REQUESTER].return_data[CLS_CPL] += 1024;
    toward[TARGET].delete();
    answered_before = env.host[TARGET].reads_answered;
    fill_read('h6000, fresh);
    wait_answered(answered_before, what);
    wait_read(fresh, CONTAINMENT_CYCLES);
    expect_read(fresh, CPL_SC, {what, ", read answered after the release"});
    if (clean.completions != 0 || marked.completions != 0) begin
      kntb_error($sformatf("%s: the reads whose completions were dropped got %0d and %0d completions", what,
                           clean.completions, marked.completions));
    end
  endtask
endclass

// requester s with a 128-byte boundary reads from completer d, which cuts its completions at 64-byte boundaries,
// so the egress of s holds tails and frees the cells ahead of them. s is reset at a different moment in every round,
// which flushes its held tails, while d writes to a third host so that freed descriptors and cells are taken again
// at once. The model checks the data of every write, and the leak checks every cell and tag
class kntb_test_contain_tail_partial_free extends kntb_test_containment;
  localparam int S = 0;
  localparam int D = 1;
  localparam int SINK = 2;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned READ_DEPTH = 16;
  localparam int unsigned PIECE_BYTES = 192;
  localparam int unsigned DEFAULT_ROUNDS = 16;
  // entries of s that a purge leaves in quarantine wait one timeout period, the shortest here
  localparam int unsigned SHORT_TIMEOUT = 28750;
  localparam int unsigned QUARANTINE_LIMIT = 3 * SHORT_TIMEOUT;

  int unsigned rounds;
  bit reading;
  bit writing;

  function new();
    super.new();
    watchdog_cycles = 400000;
    rounds = DEFAULT_ROUNDS;
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[S].cfg;
    cfg.rcb_128 = 1'b1;
    env.set_port_cfg(S, cfg);
    env.host[D].cpl_piece_max = PIECE_BYTES;
    env.host[D].split_percent = 100;
    env.host[D].set_latency(20, 120);
    skip_memory[S] = 1'b1;
    skip_memory[D] = 1'b1;
    skip_memory[3] = 1'b1;
  endfunction

  task automatic keep_reading();
    kntb_read entry;
    int n;
    n = 0;
    while (reading) begin
      while (env.host[S].outstanding_reads() >= READ_DEPTH && reading) begin
        wait_cycles(1);
      end
      if (!reading) begin
        break;
      end
      tracked_read(S, BAR_2, env.bar2_offset(D, READ_BYTES * (n % 512) + 64 * (n % 3)), READ_BYTES - 64 * (n % 3),
                   entry);
      entry.status_free = 1'b1;
      n++;
    end
  endtask

  task automatic keep_writing();
    byte unsigned data[$];
    int n;
    n = 0;
    while (writing) begin
      throttle(D, 4);
      random_bytes($urandom_range(256, 4), data);
      void'(write_tracked(D, BAR_2, env.bar2_offset(SINK, 256 * (n % 1024)), data));
      n++;
    end
  endtask

  function void start_reading();
    reading = 1'b1;
    fork
      keep_reading();
    join_none
  endfunction

  virtual task body();
    kntb_port_event_e kind;
    logic [31:0] count;
    logic [1:0] resp;
    longint seen;
    string what;

    env.program_default();
    env.mgmt.timeout_cycles(D, SHORT_TIMEOUT);
    wait_credits();
    writing = 1'b1;
    fork
      keep_writing();
    join_none
    start_reading();
    for (int round = 0; round < rounds; round++) begin
      what = $sformatf("tails flushed by a purge of their requester, round %0d", round);
      wait_cycles($urandom_range(600, 150));
      reading = 1'b0;
      kind = kntb_port_event_e'(round % 3);
      $display("%s: %s of port %0d at cycle %0d", what, kind.name(), S, env.cycle);
      contain(S, kind);
      env.wait_purge_done(S, MEASURE_LIMIT, seen);
      if (seen < 0) begin
        kntb_error($sformatf("%s: port %0d did not report contained", what, S));
        break;
      end
      readmit(S);
      start_reading();
    end
    reading = 1'b0;
    writing = 1'b0;
    wait_hosts_idle();
    env.mgmt.trk_count(D, count, resp);
    $display("tails flushed by a purge of their requester: TRK_COUNT of port %0d reads %h after the rounds", D, count);

    // the quarantine left by the purges ends before the last reads need entries
    seen = env.cycle;
    while (count[TRK_QUARANTINE_LSB+:9] != 0 && env.cycle - seen < QUARANTINE_LIMIT) begin
      wait_cycles(256);
      env.mgmt.trk_count(D, count, resp);
    end
    pair_check("after the flushed tails");
  endtask
endclass
