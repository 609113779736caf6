// a read split at the target's 128-byte max read request size into two sub-requests, each answered in two 64-byte
// completions, all stamped behind posted writes of the target that its reset purges: the read must end in one CA
class kntb_test_contain_mark_split extends kntb_test_contain_mark_base;
  localparam int unsigned READ_BYTES = 256;
  localparam int unsigned SUB_REQUESTS = 2;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned POOL_CELLS = 16;
  localparam int unsigned LATE_CYCLES = 1000;

  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    cfg = env.controller[TARGET].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(TARGET, cfg);
    env.host[TARGET].cpl_piece_max = PIECE_BYTES;
    env.host[TARGET].split_percent = 100;
    env.host[TARGET].record_reads = 1'b1;
  endfunction

  virtual task body();
    kntb_read entry;
    longint event_cycle;
    int unsigned answered_before;
    int unsigned completions_before;
    string what;

    what = "split read with marked completions from both sub-requests";
    env.mgmt.split_pool(TARGET, POOL_CELLS);
    hold_target_writes();
    answered_before = env.host[TARGET].reads_answered;
    completions_before = env.host[REQUESTER].completions_received;
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), READ_BYTES, entry);
    wait_cycles(400);
    if (env.host[TARGET].reads_answered - answered_before != SUB_REQUESTS) begin
      kntb_error($sformatf("%s: the target answered %0d sub-requests, %0d expected", what,
                           env.host[TARGET].reads_answered - answered_before, SUB_REQUESTS));
    end
    expect_held(entry, what);

    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    entry.status_free = 1'b0;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    expect_read(entry, CPL_CA, what);

    // a second abort would come from the completions of the later sub-request
    wait_cycles(LATE_CYCLES);
    $display("%s: %0d completions reached the requester, %0d bytes of data", what,
             env.host[REQUESTER].completions_received - completions_before, entry.data.size());
    if (env.host[REQUESTER].completions_received - completions_before != 1) begin
      kntb_error($sformatf("%s: %0d completions reached the requester, one CA expected", what,
                           env.host[REQUESTER].completions_received - completions_before));
    end
    if (entry.data.size() != 0) begin
      kntb_error($sformatf("%s: %0d bytes of data delivered", what, entry.data.size()));
    end
  endtask
endclass

// the target is released while a completion stamped before its fence still waits for the requester's completion
// credits. It then sends 1,024 posted writes toward the requester, which bring the 10-bit sequence of the pair back
// to the enqueue count latched at the fence, and answers a new read: that completion must leave as data
class kntb_test_contain_mark_wrap extends kntb_test_contain_mark_base;
  localparam int unsigned SEQUENCE_RANGE = 1024;
  localparam int unsigned WRITE_DEPTH = 16;
  localparam longint unsigned WRITE_REGION = 'h10000;
  localparam int unsigned ARRIVAL_LIMIT = 20000;
  localparam int unsigned STAMP_CYCLES = 200;

  function new();
    super.new();
    watchdog_cycles = 100000;
  endfunction

  virtual function void configure();
    super.configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_CPL] = 0;
    env.controller[REQUESTER].tx_data_capacity[CLS_CPL] = 0;
  endfunction

  virtual task body();
    kntb_read stale;
    kntb_read fresh;
    byte unsigned expected[$];
    longint unsigned writes_before;
    longint unsigned answered_before;
    longint seen;
    longint unsigned addr;
    int destination;
    int unsigned waited;
    string what;

    what = "completion stamped at the latched count after the sequence wrapped";
    hold_target_writes();
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), 64, stale);
    wait_cycles(400);
    expect_held(stale, what);

    contain(TARGET, EVENT_FLR);
    stale.status_free = 1'b0;
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    readmit(TARGET);

    // posted writes flow again, completions toward the requester stay withheld
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].return_hdr[CLS_P] += 60;
    writes_before = env.host[REQUESTER].writes_received;
    for (int n = 0; n < SEQUENCE_RANGE; n++) begin
      throttle(TARGET, WRITE_DEPTH);
      void'(env.host[TARGET].write_dw(BAR_2, env.bar2_offset(REQUESTER, WRITE_REGION + 4 * n), $urandom));
    end
    waited = 0;
    while (env.host[REQUESTER].writes_received - writes_before < SEQUENCE_RANGE && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    $display("%s: %0d writes of the target reached the requester after the release", what,
             env.host[REQUESTER].writes_received - writes_before);
    if (env.host[REQUESTER].writes_received - writes_before != SEQUENCE_RANGE) begin
      kntb_error($sformatf("%s: %0d of %0d writes reached the requester", what,
                           env.host[REQUESTER].writes_received - writes_before, SEQUENCE_RANGE));
    end
    if (stale.done) begin
      kntb_error($sformatf("%s: the stale read ended while its completion credits were withheld", what));
    end

    // a new read, answered before the next posted write of the target
    answered_before = env.host[TARGET].reads_answered;
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h6000), destination, addr);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h6000), 64, fresh);
    fill_bytes(TARGET, addr, 64, expected);
    fresh.check_data = 1'b1;
    fresh.expect_data = expected;
    waited = 0;
    while (env.host[TARGET].reads_answered == answered_before && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    while (env.controller[TARGET].pending_count() != 0 && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(STAMP_CYCLES);

    env.controller[REQUESTER].return_hdr[CLS_CPL] += 64;
    env.controller[REQUESTER].return_data[CLS_CPL] += 1024;
    wait_read(stale, CONTAINMENT_CYCLES);
    expect_read(stale, CPL_CA, {what, ", read from before the fence"});
    wait_read(fresh, CONTAINMENT_CYCLES);
    expect_read(fresh, CPL_SC, {what, ", read from after the release"});
    if (fresh.done && fresh.data.size() != 64) begin
      kntb_error($sformatf("%s: %0d bytes delivered for the read from after the release", what, fresh.data.size()));
    end
  endtask
endclass

// the target is fenced, released and fenced again while completions stamped before the first fence still wait for
// the requester's completion credits. Both reads must still end in one completer abort each and deliver no data
class kntb_test_contain_mark_refence extends kntb_test_contain_mark_base;
  localparam int unsigned SPLIT_BYTES = 128;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned ANSWER_CYCLES = 200;
  localparam int unsigned HOLD_AFTER_RELEASE = 200;

  virtual function void configure();
    super.configure();
    env.host[TARGET].cpl_piece_max = PIECE_BYTES;
    env.controller[REQUESTER].tx_hdr_capacity[CLS_CPL] = 0;
    env.controller[REQUESTER].tx_data_capacity[CLS_CPL] = 0;
  endfunction

  task automatic fence_target(string what);
    longint seen;
    contain(TARGET, EVENT_LINK_DOWN);
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    readmit(TARGET);
    wait_cycles(HOLD_AFTER_RELEASE);
  endtask

  virtual task body();
    kntb_read split;
    kntb_read other;
    string what;

    what = "second fence with marked completions still queued";
    hold_target_writes();
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), SPLIT_BYTES, split);
    wait_cycles(ANSWER_CYCLES);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h5000), PIECE_BYTES, other);
    wait_cycles(400);
    expect_held(split, what);
    expect_held(other, what);

    fence_target(what);
    split.status_free = 1'b0;
    other.status_free = 1'b0;
    fence_target(what);
    if (split.done || other.done) begin
      kntb_error($sformatf("%s: a read ended while its completion credits were withheld", what));
    end

    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].return_hdr[CLS_CPL] += 64;
    env.controller[REQUESTER].return_data[CLS_CPL] += 1024;
    wait_read(split, CONTAINMENT_CYCLES);
    expect_read(split, CPL_CA, {what, ", split read"});
    wait_read(other, CONTAINMENT_CYCLES);
    expect_read(other, CPL_CA, {what, ", second read"});
    wait_cycles(ANSWER_CYCLES);
    if (split.completions != 1 || split.data.size() != 0 || other.completions != 1 || other.data.size() != 0) begin
      kntb_error($sformatf("%s: %0d and %0d completions, %0d and %0d bytes delivered after the second fence", what,
                           split.completions, other.completions, split.data.size(), other.data.size()));
    end
  endtask
endclass
