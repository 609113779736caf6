// read R1 of host r ends at host x while all its completions wait toward r behind posted writes of x, then reads of
// the filler host and of r take most of tracker x, so that a read of r that is still open at the fence is likely to
// hold an entry of R1 whatever order the free list gives entries out in. x answers part of the open reads and is
// fenced, once for each event type with r's read completion boundary at 64 bytes and again at 128 bytes, and every
// read must end in its byte count or one error completion
class kntb_test_contain_mark_entry_alias extends kntb_test_contain_mark_shared_first;
  localparam int unsigned ALIAS_READ_BYTES = 1024;
  localparam int unsigned HELD_BYTES = 128;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned OWN_HELD = 160;
  // below the cap of 109 reads that a requester with a 128-byte boundary may hold at x
  localparam int unsigned OWN_HELD_CAPPED = 96;
  localparam int unsigned FILLER_HELD = 32;
  localparam int unsigned CHURN_MARGIN = 8;
  localparam longint unsigned READ_OFFSET = 'h4000;
  localparam longint unsigned HELD_OFFSET = 'h20000;
  localparam longint unsigned FILLER_HELD_OFFSET = 'h40000;
  localparam int unsigned HOLD_LIMIT = 20000;
  localparam string EVENT_NAMES[3] = '{"link down", "hot reset", "function-level reset"};

  int unsigned filler_count;

  function new();
    super.new();
    watchdog_cycles = 200000;
    filler_count = 0;
  endfunction

  virtual function void configure();
    super.configure();
    env.host[TARGET].ignore_addr.delete();
    env.host[TARGET].cpl_piece_max = PIECE_BYTES;
    env.host[TARGET].split_percent = 100;
  endfunction

  // reads of the filler host answered at once, a few in flight
  task automatic churn(int unsigned count, string what);
    kntb_read entries[$];
    kntb_read entry;
    longint unsigned addr;
    for (int n = 0; n < count; n++) begin
      while (entries.size() >= FILLER_DEPTH) begin
        wait_read(entries[0]);
        expect_read(entries[0], CPL_SC, {what, ", read that moves the free fifo on"});
        void'(entries.pop_front());
      end
      filler_read(filler_count, entry, addr);
      entries.push_back(entry);
      filler_count++;
    end
    foreach (entries[i]) begin
      wait_read(entries[i]);
      expect_read(entries[i], CPL_SC, {what, ", read that moves the free fifo on"});
    end
  endtask

  // a read that host x holds until the test answers it
  task automatic held_read(int source, longint unsigned offset, output kntb_read entry);
    int destination;
    longint unsigned addr;
    translate(source, BAR_2, env.bar2_offset(TARGET, offset), destination, addr);
    env.host[TARGET].ignore_addr[addr] = 1'b1;
    tracked_read(source, BAR_2, env.bar2_offset(TARGET, offset), HELD_BYTES, entry);
  endtask

  // host x answers the first piece of the held read and nothing more
  function void answer_first_piece(kntb_tlp request);
    longint unsigned addr;
    addr = longint'(request.hdr.addr) & ~longint'(3);
    env.host[TARGET].ignore_addr.delete(addr);
    env.host[TARGET].stop_after_first[addr] = 1'b1;
    env.host[TARGET].accept_read(request);
  endfunction

  // completions of x that the bridge took for reads of r and has not delivered
  function int unsigned completions_waiting();
    kntb_model_item request;
    int unsigned count;
    int unsigned last_serial;
    count = 0;
    for (int index = 0; index < env.model.requests[REQUESTER].size(); index++) begin
      request = env.model.requests[REQUESTER][index];
      if (!request.issued || request.dest != TARGET) begin
        continue;
      end
      last_serial = 0;
      for (int unsigned offset = request.bytes_answered; offset < request.data_valid.size(); offset++) begin
        if (request.data_valid[offset] && request.data_serial[offset] != last_serial) begin
          last_serial = request.data_serial[offset];
          count++;
        end
      end
    end
    return count;
  endfunction

  function int unsigned open_reads(int source);
    int unsigned count;
    count = 0;
    for (int i = 0; i < toward[TARGET].size(); i++) begin
      if (toward[TARGET][i].port == source && !toward[TARGET][i].done) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic alias_case(kntb_port_event_e kind, bit tails);
    kntb_read alias_read;
    kntb_read entry;
    kntb_read held[$];
    kntb_tlp answer_first[$];
    kntb_tlp answer_later[$];
    kntb_tlp request;
    byte unsigned data[$];
    longint unsigned base;
    longint event_cycle;
    longint seen;
    int first_index;
    int second_index;
    int index;
    int source;
    int taken_by_own;
    int taken_by_filler;
    int unsigned own_held;
    int unsigned waited;
    kntb_port_cfg_t cfg;
    string what;

    what = $sformatf("entry of an ended read taken again, %s of its completer, requester boundary %0d",
                     EVENT_NAMES[kind], tails ? 128 : 64);
    own_held = tails ? OWN_HELD_CAPPED : OWN_HELD;
    cfg = env.controller[REQUESTER].cfg;
    cfg.rcb_128 = tails;
    env.set_port_cfg(REQUESTER, cfg);
    base = kntb_env::bar2_target(REQUESTER, TARGET);

    // posted writes of x that r's credits hold, then R1 answered in full behind them
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    env.controller[REQUESTER].withhold[CLS_CPL] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    wait_cycles(200);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), ALIAS_READ_BYTES, alias_read);
    wait_arrival(base + READ_OFFSET + SUB_BYTES, what);
    wait_host_idle();
    wait_cycles(ANSWER_CYCLES);
    expect_held(alias_read, what);
    first_index = index_at(base + READ_OFFSET);
    second_index = index_at(base + READ_OFFSET + SUB_BYTES);

    // under a fifo the entries of R1 come out again after every other free entry, so the held reads are issued
    // once the free list has gone round that far
    churn(TRACKER_ENTRIES + CHURN_MARGIN - own_held - FILLER_HELD, what);
    for (int n = 0; n < FILLER_HELD; n++) begin
      held_read(FILLER, FILLER_HELD_OFFSET + HELD_BYTES * n, entry);
      held.push_back(entry);
    end
    for (int n = 0; n < own_held; n++) begin
      held_read(REQUESTER, HELD_OFFSET + HELD_BYTES * n, entry);
      held.push_back(entry);
    end
    waited = 0;
    while (env.host[TARGET].ignored_reads.size() < FILLER_HELD + own_held && waited < HOLD_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[TARGET].ignored_reads.size() < FILLER_HELD + own_held) begin
      kntb_error($sformatf("%s: %0d of %0d held reads reached host %0d", what, env.host[TARGET].ignored_reads.size(),
                           FILLER_HELD + own_held, TARGET));
    end

    // the reads on an entry of R1 are answered first, so that their completions follow R1's in the queue toward r,
    // and every other held read in part
    taken_by_own = 0;
    taken_by_filler = 0;
    foreach (env.host[TARGET].ignored_reads[i]) begin
      request = env.host[TARGET].ignored_reads[i];
      index = int'(request.hdr.tag[INDEX_BITS-1:0]);
      source = (request.hdr.addr >= kntb_env::bar2_target(FILLER, TARGET)) ? FILLER : REQUESTER;
      if (index == first_index || index == second_index) begin
        $display("%s: held read of host %0d at %h took entry %0d of R1", what, source, request.hdr.addr, index);
        if (source == REQUESTER) begin
          taken_by_own++;
        end else begin
          taken_by_filler++;
        end
        answer_first.push_back(request);
      end else if (i % 2 == 0) begin
        answer_later.push_back(request);
      end
    end
    env.host[TARGET].ignored_reads.delete();
    foreach (answer_first[i]) begin
      answer_first_piece(answer_first[i]);
    end
    wait_host_idle();
    foreach (answer_later[i]) begin
      answer_first_piece(answer_later[i]);
    end
    wait_host_idle();
    wait_cycles(ANSWER_CYCLES);
    $display("%s: R1 took entries %0d and %0d, %0d reads of host %0d and %0d of host %0d hold them at the fence", what,
             first_index, second_index, taken_by_own, REQUESTER, taken_by_filler, FILLER);
    $display("%s: %0d reads of host %0d and %0d of host %0d outstanding at the fence, %0d completions of host %0d wait toward host %0d",
             what, open_reads(REQUESTER), REQUESTER, open_reads(FILLER), FILLER, completions_waiting(), TARGET,
             REQUESTER);
    if (taken_by_own == 0) begin
      kntb_error($sformatf("%s: no open read of host %0d took entry %0d or %0d of R1, so the case was not reached",
                           what, REQUESTER, first_index, second_index));
    end

    // x is fenced, and r takes its traffic again
    event_cycle = env.cycle;
    contain(TARGET, kind);
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].withhold[CLS_CPL] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    wait_cycles(ANSWER_CYCLES);
    $display("%s: R1 ended with %s after %0d completions and %0d bytes", what, alias_read.status.name(),
             alias_read.completions, alias_read.data.size());
    env.host[TARGET].stop_after_first.delete();
    env.host[TARGET].ignore_addr.delete();
    readmit(TARGET);
    toward[TARGET].delete();
    wait_hosts_idle();
    check_leaks();
  endtask

  virtual task body();
    kntb_port_event_e kinds[3] = '{EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR};
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();
    // with a 128-byte boundary at r the bridge also holds the tails of x's 64-byte completions
    for (int tails = 0; tails < 2; tails++) begin
      foreach (kinds[i]) begin
        alias_case(kinds[i], 1'(tails));
      end
    end
  endtask
endclass

// the scenario of contain_late_link_release, with the event of x moved on by one cycle from one round to the next,
// from the cycle of w's event until w's walk is well under way
class kntb_test_contain_late_link_sweep extends kntb_test_late_link_base;
  localparam int X = 3;
  localparam int unsigned DEFAULT_OFFSETS = 64;

  int unsigned first_offset;
  int unsigned offsets;

  function new();
    super.new();
    watchdog_cycles = 600000;
    first_offset = 0;
    offsets = DEFAULT_OFFSETS;
    void'($value$plusargs("FIRST_OFFSET=%d", first_offset));
    void'($value$plusargs("OFFSETS=%d", offsets));
  endfunction

  virtual task body();
    longint released;
    longint event_cycle;
    longint start;
    string what;

    setup();
    for (int step = 0; step < offsets; step++) begin
      what = $sformatf("late link toward a released port, offset %0d", first_offset + step);
      start = env.cycle;
      begin_step(what, ROUND_LIMIT);
      fill_walk();
      start_late(X, 1'b0);
      wait_cycles(20);
      start_walk();
      wait_cycles(first_offset + step);
      event_cycle = env.cycle;
      contain(X, kntb_port_event_e'(step % 3));
      fence_and_release(X, what, released);
      $display("%s: port %0d contained %0d cycles after port %0d and released %0d cycles after its event", what, X,
               event_cycle - walk_event, W, released - event_cycle);
      wait_cycles(100);
      late_sending = 1'b0;
      end_walk(what);
      wait_hosts_idle();
      check_leaks(1'b0);
      $display("%s: round took %0d cycles", what, env.cycle - start);
    end
    end_step();
  endtask
endclass

// the scenario of contain_late_answer_fenced, with the event of y, and the fence of x that follows it, moved on by
// one cycle from one round to the next
class kntb_test_contain_late_answer_sweep extends kntb_test_late_link_base;
  localparam int Y = 2;
  localparam int unsigned FENCE_AFTER = 20;
  localparam int unsigned HOST_QUIET = 1000;
  localparam int unsigned DEFAULT_OFFSETS = 64;

  int unsigned first_offset;
  int unsigned offsets;

  function new();
    super.new();
    watchdog_cycles = 600000;
    first_offset = 0;
    offsets = DEFAULT_OFFSETS;
    void'($value$plusargs("FIRST_OFFSET=%d", first_offset));
    void'($value$plusargs("OFFSETS=%d", offsets));
  endfunction

  virtual task body();
    longint released;
    longint y_event;
    longint x_event;
    longint seen;
    longint start;
    longint unsigned received;
    string what;

    setup();
    for (int step = 0; step < offsets; step++) begin
      what = $sformatf("late answer toward a fenced port, offset %0d", first_offset + step);
      start = env.cycle;
      begin_step(what, ROUND_LIMIT);
      fill_walk();
      start_late(Y, 1'b1);
      wait_cycles(20);
      start_walk();
      wait_cycles(first_offset + step);
      y_event = env.cycle;
      fork
        contain(Y, EVENT_LINK_DOWN);
      join_none
      wait_cycles(FENCE_AFTER);
      late_sending = 1'b0;
      x_event = env.cycle;
      contain(Q, kntb_port_event_e'(step % 3));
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
      check_leaks(1'b0);
      $display("%s: round took %0d cycles", what, env.cycle - start);
    end
    end_step();
  endtask
endclass

// the scenario of contain_tail_partial_free, with the reset of s moved on by one cycle from one round to the next and
// every round started from idle, so that the model and the leak checks see each round on its own
class kntb_test_contain_tail_partial_sweep extends kntb_test_contain_tail_partial_free;
  localparam int unsigned DEFAULT_OFFSETS = 64;
  localparam int unsigned DEFAULT_FIRST = 300;
  // no longer than one read of the pair check may wait on its own
  localparam longint unsigned PAIR_CHECK_LIMIT = 50000;

  int unsigned first_offset;
  int unsigned offsets;

  function new();
    super.new();
    watchdog_cycles = 600000;
    first_offset = DEFAULT_FIRST;
    offsets = DEFAULT_OFFSETS;
    void'($value$plusargs("FIRST_OFFSET=%d", first_offset));
    void'($value$plusargs("OFFSETS=%d", offsets));
  endfunction

  // one round: reads of s toward d and writes of d toward the sink, then the given port is reset at the offset and
  // released
  task automatic contain_at(int port, kntb_port_event_e kind, int unsigned offset, string what);
    longint seen;
    writing = 1'b1;
    fork
      keep_writing();
    join_none
    start_reading();
    wait_cycles(offset);
    reading = 1'b0;
    if (port == D) begin
      writing = 1'b0;
    end
    $display("%s: %s of port %0d at cycle %0d with %0d reads of host %0d outstanding", what, kind.name(), port,
             env.cycle, env.host[S].outstanding_reads(), S);
    contain(port, kind);
    env.wait_purge_done(port, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, port));
    end
    readmit(port);
    writing = 1'b0;
  endtask

  virtual task body();
    longint start;
    string what;

    env.program_default();
    env.mgmt.timeout_cycles(D, SHORT_TIMEOUT);
    wait_credits();
    for (int step = 0; step < offsets; step++) begin
      what = $sformatf("tails flushed by a purge of their requester, offset %0d", first_offset + step);
      start = env.cycle;
      begin_step(what, ROUND_LIMIT);
      contain_at(S, kntb_port_event_e'(step % 3), first_offset + step, what);
      wait_hosts_idle();
      check_leaks(1'b0);
      $display("%s: round took %0d cycles", what, env.cycle - start);
    end
    begin_step("pair check after the flushed tails", PAIR_CHECK_LIMIT);
    pair_check("after the flushed tails");
    end_step();
  endtask
endclass

// host s with a 128-byte boundary reads from host d, which answers in 64-byte pieces, so the bridge holds the tails
// of its completions. s and then d are reset at offsets that move on by one cycle from one round to the next, with
// reads still outstanding. After each release the pair must still carry reads in full
class kntb_test_contain_tail_discard extends kntb_test_contain_tail_partial_sweep;
  localparam int unsigned TAIL_PIECE_BYTES = 64;
  localparam int unsigned DISCARD_OFFSETS = 32;
  localparam int unsigned CHECK_READS = 6;
  localparam longint unsigned CHECK_OFFSET = 'h80000;

  function new();
    super.new();
    offsets = DISCARD_OFFSETS;
    void'($value$plusargs("OFFSETS=%d", offsets));
  endfunction

  // writes of d toward the sink that its reset purges are checked by the model alone
  virtual function void configure();
    super.configure();
    env.host[D].cpl_piece_max = TAIL_PIECE_BYTES;
    skip_memory[SINK] = 1'b1;
  endfunction

  // reads of s toward d that leave tails, each expected in full
  task automatic full_reads(string what);
    kntb_read entries[$];
    kntb_read entry;
    byte unsigned expected[$];
    int destination;
    longint unsigned addr;
    longint unsigned offset;
    int unsigned size;
    for (int n = 0; n < CHECK_READS; n++) begin
      size = READ_BYTES - 64 * (n % 3);
      offset = env.bar2_offset(D, CHECK_OFFSET + READ_BYTES * n + 64 * (n % 3));
      translate(S, BAR_2, offset, destination, addr);
      tracked_read(S, BAR_2, offset, size, entry);
      fill_bytes(D, addr, size, expected);
      entry.check_data = 1'b1;
      entry.expect_data = expected;
      entries.push_back(entry);
    end
    foreach (entries[i]) begin
      wait_read(entries[i]);
      expect_read(entries[i], CPL_SC, {what, ", read after the release"});
      if (entries[i].data.size() != entries[i].size) begin
        kntb_error($sformatf("%s: read after the release delivered %0d of %0d bytes", what, entries[i].data.size(),
                             entries[i].size));
      end
    end
  endtask

  virtual task body();
    int ports[2] = '{S, D};
    longint start;
    string what;

    env.program_default();
    env.mgmt.timeout_cycles(D, SHORT_TIMEOUT);
    wait_credits();
    for (int step = 0; step < offsets; step++) begin
      foreach (ports[i]) begin
        what = $sformatf("held tails of a %s at port %0d, offset %0d", (ports[i] == S) ? "requester" : "completer",
                         ports[i], first_offset + step);
        start = env.cycle;
        begin_step(what, ROUND_LIMIT);
        contain_at(ports[i], kntb_port_event_e'((2 * step + i) % 3), first_offset + step, what);
        wait_hosts_idle();
        full_reads(what);
        wait_hosts_idle();
        check_leaks(1'b0);
        $display("%s: round took %0d cycles", what, env.cycle - start);
      end
    end
    end_step();
  endtask
endclass
