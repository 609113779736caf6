// reads split at every max read request size of the completer, with the completions re-split at every max
// payload size and read completion boundary of the requester
class kntb_test_split_sizes extends kntb_test;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int unsigned LARGEST_SPLIT_CODE = 4;

  function new();
    super.new();
    watchdog_cycles = 300000;
  endfunction

  virtual function void configure();
    allow_4k_reads(REQUESTER);
    env.host[COMPLETER].split_percent = 50;
    env.host[COMPLETER].cpl_interleave_window = 16;
    env.host[COMPLETER].set_latency(20, 200);
  endfunction

  function void set_sizes(int unsigned mrrs, int unsigned mps, bit rcb_128);
    kntb_port_cfg_t cfg;
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'(mrrs);
    env.set_port_cfg(COMPLETER, cfg);
    cfg = env.controller[REQUESTER].cfg;
    cfg.max_payload = 3'(mps);
    cfg.rcb_128 = rcb_128;
    env.set_port_cfg(REQUESTER, cfg);
  endfunction

  virtual task body();
    kntb_read entry;
    byte unsigned expected[$];
    longint unsigned offset;
    longint unsigned addr;
    int destination;
    int unsigned size;
    int unsigned start;
    int page;
    string what;

    env.program_default();
    wait_credits();
    page = 0;
    for (int unsigned mrrs = 0; mrrs <= LARGEST_SPLIT_CODE; mrrs++) begin
      for (int unsigned mps = 0; mps < 3; mps++) begin
        for (int rcb = 0; rcb < 2; rcb++) begin
          // sizes change only while nothing is in flight
          wait_hosts_idle();
          set_sizes(mrrs, mps, 1'(rcb));
          wait_cycles(8);

          size = 2 * (128 << mrrs) + 72;
          size = (size > 4000) ? 4000 : size;
          start = $urandom_range(PAGE_BYTES - size - 1);
          offset = env.bar2_offset(COMPLETER, longint'(page) * PAGE_BYTES + start);
          page++;
          translate(REQUESTER, BAR_2, offset, destination, addr);
          fill_bytes(COMPLETER, addr, size, expected);
          read(REQUESTER, BAR_2, offset, size, entry);
          entry.check_data = 1'b1;
          entry.expect_data = expected;
          what = $sformatf("read of %0d bytes split at %0d, re-split at %0d with a boundary of %0d", size,
                           128 << mrrs, 128 << mps, rcb ? 128 : 64);
          wait_read(entry, 20000);
          expect_read(entry, CPL_SC, what);
        end
      end
    end
  endtask
endclass

// link down, hot reset and function-level reset of one port in each phase: in mid-TLP with split reads of its
// own and reads of its peers outstanding, a second event while contained, an event as the release completes and
// an event on an idle port, each followed by the release and a request toward the port in the cycle after it
class kntb_test_contain_phases extends kntb_test_containment;
  localparam int unsigned TRAFFIC_CYCLES = 1200;
  localparam int unsigned LONG_WRITE_BYTES = 512;
  localparam int unsigned SPLIT_READ_BYTES = 1024;
  localparam int unsigned SPLIT_READS = 4;
  localparam int unsigned MID_TLP_LIMIT = 3000;
  localparam int unsigned IDLE_CYCLES = 100;

  int target;

  function new(int target);
    super.new();
    this.target = target;
    track_memory = 1'b0;
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    // reads of the target larger than a peer's max read request size are split
    cfg = env.controller[target].cfg;
    cfg.max_read_request = 3'd3;
    env.controller[target].cfg = cfg;
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(300, 1500);
      env.host[p].cpl_interleave_window = 16;
    end
  endfunction

  function int peer(int offset);
    return (target + offset) % NUM_PORTS;
  endfunction

  // a long write of the target, and the event raised in the cycle its first beat is taken
  task automatic event_mid_tlp(kntb_port_event_e kind);
    byte unsigned data[$];
    kntb_tlp_hdr_t hdr;
    int unsigned waited;
    bit started;
    random_bytes(LONG_WRITE_BYTES, data);
    void'(env.host[target].write(BAR_2, env.bar2_offset(peer(1), 'h2000), data));
    waited = 0;
    started = 1'b0;
    while (!started && waited < MID_TLP_LIMIT) begin
      wait_cycles(1);
      env.settle();
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hdr = env.port_vif[target].rx_hdr[slot];
        if (env.port_vif[target].rx_valid === 1'b1 && env.port_vif[target].rx_sop[slot] === 1'b1 &&
            hdr.tlp_type == TLP_MWR && int'(hdr.length) * 4 >= LONG_WRITE_BYTES) begin
          started = 1'b1;
        end
      end
      waited++;
    end
    if (!started) begin
      kntb_error($sformatf("port %0d: the long write did not start within %0d cycles", target, MID_TLP_LIMIT));
    end
    contain(target, kind);
  endtask

  // the same event again, with the link brought up first so that it can fall again
  task automatic event_again(kntb_port_event_e kind);
    if (kind == EVENT_LINK_DOWN) begin
      env.controller[target].link_up = 1'b1;
      wait_cycles(4);
    end
    raise_event(target, kind);
  endtask

  task automatic expect_purged(string what);
    wait_purges(NUM_PORTS'(1) << target, MEASURE_LIMIT);
    if (purge_at[target] < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained within %0d cycles", what, target, MEASURE_LIMIT));
    end
  endtask

  task automatic stop_sending();
    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
    end
    wait_hosts_idle();
  endtask

  virtual task body();
    kntb_port_event_e kinds[3] = '{EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR};
    kntb_read entry;
    byte unsigned data[$];
    int unsigned flr_before;
    logic [31:0] count_before;
    logic [31:0] count_after;
    string what;

    env.program_default();
    wait_credits();
    foreach (kinds[k]) begin
      what = $sformatf("%s of port %0d", kinds[k].name(), target);

      // in mid-TLP with reads outstanding both ways, then a second event
      start_sending('1);
      wait_cycles(TRAFFIC_CYCLES);
      for (int n = 0; n < SPLIT_READS; n++) begin
        tracked_read(target, BAR_2, env.bar2_offset(peer(1 + n % 3), 'h4000 + n * SPLIT_READ_BYTES),
                     SPLIT_READ_BYTES, entry);
      end
      wait_cycles(50);
      flr_before = env.controller[target].flr_done_count;
      event_mid_tlp(kinds[k]);
      wait_cycles(100);
      event_again(kinds[k]);
      measure_containment(target, kinds[k], flr_before, {what, " in mid-TLP"});
      expect_fenced(target, what);

      // a read toward the contained port ends in a completer abort and counts as unavailable
      env.mgmt.error_count(peer(1), ERR_UNAVAILABLE, count_before);
      read(peer(1), BAR_2, env.bar2_offset(target, 'h800), 64, entry);
      entry.expect_status = CPL_CA;
      wait_read(entry, 4000);
      expect_read(entry, CPL_CA, {what, ", read toward the contained port"});
      env.mgmt.error_count(peer(1), ERR_UNAVAILABLE, count_after);
      if (count_after[15:0] <= count_before[15:0] && count_before[15:0] != 16'hFFFF) begin
        kntb_error($sformatf("%s: ERR_COUNT(%0d, %0d) stayed at %0d after a read toward the contained port", what,
                             peer(1), ERR_UNAVAILABLE, count_after[15:0]));
      end

      // an event as the release completes
      readmit(target);
      contain(target, kinds[k]);
      expect_purged({what, " as its release completes"});

      // an event on an idle port, well after the release
      stop_sending();
      readmit(target);
      wait_cycles(IDLE_CYCLES);
      contain(target, kinds[k]);
      expect_purged({what, " on an idle port"});

      // a write of a peer toward the port in the cycle after the release, read back
      readmit(target);
      random_bytes(64, data);
      void'(env.host[peer(1)].write(BAR_2, env.bar2_offset(target, 'h40 + 'h100 * k), data));
      entry = env.host[peer(1)].read(BAR_2, env.bar2_offset(target, 'h40 + 'h100 * k), 64);
      entry.check_data = 1'b1;
      entry.expect_data = data;
      wait_read(entry, 6000);
      expect_read(entry, CPL_SC, {what, ", read toward the port right after its release"});
    end
    wait_hosts_idle();
    pair_check("after the events");
  endtask
endclass

// as many reads as the tail cap lets one requester hold toward one completer, each read with a tail held:
// reads of 128 bytes toward a requester with a 128-byte boundary, each answered first with its lower 64 bytes
class kntb_test_tail_store_limit extends kntb_test_tail_store_base;
  // the tail cap of the completer at the reset values, min(floor((360 - 32) / 3), 200 - 1)
  localparam int unsigned STORE_LIMIT = 109;
  localparam int unsigned READ_BYTES = 128;
  localparam int unsigned SETTLE_CYCLES = 400;

  function new();
    super.new();
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    kntb_tail_job jobs[$];

    env.program_default();
    wait_credits();
    for (int n = 0; n < STORE_LIMIT; n++) begin
      fill_read('h1000 + n * READ_BYTES, READ_BYTES, entry);
      entries.push_back(entry);
    end
    collect_reads(STORE_LIMIT, jobs);

    // the lower half of every read, each a tail as a whole
    foreach (jobs[i]) begin
      pace();
      send_piece(jobs[i], next_boundary(jobs[i]));
    end
    while (env.controller[COMPLETER].pending_count() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(SETTLE_CYCLES);
    foreach (entries[i]) begin
      if (entries[i].completions != 0) begin
        kntb_error($sformatf("read at %h: %0d completions delivered while its only data ends off the boundary",
                             entries[i].addr, entries[i].completions));
      end
    end
    if (held_tails(jobs) != STORE_LIMIT) begin
      kntb_error($sformatf("%0d tails held at once, %0d intended", held_tails(jobs), STORE_LIMIT));
    end

    // the upper halves in reverse order, each joining its tail
    for (int i = jobs.size() - 1; i >= 0; i--) begin
      pace();
      send_piece(jobs[i], jobs[i].byte_end());
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 20000);
      expect_read(entries[i], CPL_SC, "read whose tail waited in a full store");
    end
    wait_hosts_idle();
  endtask
endclass

// a host that withholds its posted credits is blocked while a peer writes to it, and its own reads are then
// dropped without a completion and counted in BLOCK_DROPS
class kntb_test_block_drops extends kntb_test_containment;
  localparam int WRITER = 0;
  localparam int STALLED = 3;
  localparam int BLOCKED_BIT = 1;
  localparam int unsigned BLOCK_DROPS = 'h7C;
  localparam int unsigned STALL_THRESHOLD = 512;
  localparam int unsigned BLOCK_LIMIT = 20000;
  localparam int unsigned DROPPED_READS = 6;
  localparam int unsigned SETTLE_CYCLES = 400;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 100000;
  endfunction

  task automatic expect_count(int unsigned offset, int unsigned expected, string what);
    logic [31:0] value;
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(STALLED) + offset), value);
    if (value[15:0] != 16'(expected)) begin
      kntb_error($sformatf("%s of port %0d is %0d, expected %0d", what, STALLED, value[15:0], expected));
    end
  endtask

  virtual task body();
    kntb_read reads[$];
    kntb_read entry;
    byte unsigned data[$];
    logic [31:0] status;
    int unsigned waited;

    env.program_default();
    env.mgmt.stall_threshold(STALLED, STALL_THRESHOLD);
    wait_credits();
    env.mgmt.write(AXIL_ADDR_W'(kntb_mgmt::port_block(STALLED) + BLOCK_DROPS), 32'h0);

    // posted writes toward a host that takes none
    env.model.port_may_block(STALLED);
    env.controller[STALLED].withhold[CLS_P] = 1'b1;
    random_bytes(64, data);
    waited = 0;
    status = '0;
    while (status[BLOCKED_BIT] !== 1'b1 && waited < BLOCK_LIMIT) begin
      void'(env.host[WRITER].write(BAR_2, env.bar2_offset(STALLED, 'h40 * (waited % 64)), data));
      wait_cycles(100);
      waited += 100;
      env.mgmt.contain_status(STALLED, status);
    end
    if (status[BLOCKED_BIT] !== 1'b1) begin
      kntb_error($sformatf("host %0d was not blocked within %0d cycles", STALLED, BLOCK_LIMIT));
      return;
    end
    skip_memory[STALLED] = 1'b1;
    wait_cycles(SETTLE_CYCLES);
    expect_count(BLOCK_DROPS, 0, "BLOCK_DROPS before any request of the blocked host");

    // reads of the blocked host get no answer and are counted
    for (int n = 0; n < DROPPED_READS; n++) begin
      entry = env.host[STALLED].read(BAR_2, env.bar2_offset(WRITER, 'h100 * n), 64);
      entry.status_free = 1'b1;
      reads.push_back(entry);
    end
    while (env.controller[STALLED].pending_count() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(SETTLE_CYCLES);
    foreach (reads[i]) begin
      if (reads[i].completions != 0) begin
        kntb_error($sformatf("read %0d of the blocked host got %0d completions", i, reads[i].completions));
      end
    end
    expect_count(BLOCK_DROPS, DROPPED_READS, "BLOCK_DROPS");

    env.host[STALLED].reset_state();
    env.host[STALLED].contained = 1'b1;
  endtask
endclass
