class kntb_test_containment extends kntb_test;
  localparam int unsigned FENCE_MARGIN = 16;
  localparam int unsigned MEASURE_LIMIT = 4 * CONTAINMENT_CYCLES;

  kntb_read toward[NUM_PORTS][$];
  longint unsigned credits_at_fence[NUM_PORTS];
  int unsigned transmitted_at_fence[NUM_PORTS];
  longint event_at[NUM_PORTS];
  longint purge_at[NUM_PORTS];
  // cycles from the event to the purge done or the last answer, whichever came later
  longint figure[NUM_PORTS];

  // background traffic
  bit sending[NUM_PORTS];
  logic [NUM_PORTS-1:0] reachable;
  bit unavailable[NUM_PORTS];

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 200000;
    reachable = '1;
  endfunction

  // a read whose destination the test remembers
  task automatic tracked_read(int source, kntb_bar_e bar, longint unsigned offset, int unsigned size,
                              output kntb_read entry);
    int destination;
    longint unsigned addr;
    translate(source, bar, offset, destination, addr);
    read(source, bar, offset, size, entry);
    toward[destination].push_back(entry);
    if (unavailable[destination]) begin
      entry.status_free = 1'b1;
    end
  endtask

  task automatic traffic_toward(int source, int destination, int count);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    for (int n = 0; n < count; n++) begin
      bar = (n % 2 == 0) ? BAR_2 : BAR_4;
      size = random_size(256);
      offset = random_offset(source, destination, bar, size);
      if (n % 3 == 0) begin
        random_bytes(size, data);
        void'(write_tracked(source, bar, offset, data));
      end else begin
        tracked_read(source, bar, offset, size, entry);
      end
    end
  endtask

  // writes and reads to random reachable peers until told to stop; the model checks every tlp, and a read
  // toward a port that is contained may end in a completer abort
  task automatic keep_sending(int source);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    int destination;
    while (sending[source]) begin
      throttle(source, 6);
      if (!sending[source] || (reachable & ~(NUM_PORTS'(1) << source)) == '0) begin
        wait_cycles(1);
        continue;
      end
      destination = random_destination(source, reachable);
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      if (kntb_controller::percent(50)) begin
        size = random_size(256);
        offset = random_offset(source, destination, bar, size);
        random_bytes(fit_dws(offset, size, 256), data);
        void'(env.host[source].write(bar, offset, data));
      end else begin
        size = random_size(512);
        offset = random_offset(source, destination, bar, size);
        entry = env.host[source].read(bar, offset, fit_dws(offset, size, 512));
        if (entry == null) begin
          wait_cycles(1);
          continue;
        end
        toward[destination].push_back(entry);
        if (unavailable[destination]) begin
          entry.status_free = 1'b1;
        end
      end
    end
  endtask

  function void start_sending(logic [NUM_PORTS-1:0] sources);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sources[p] && !sending[p]) begin
        sending[p] = 1'b1;
        fork
          automatic int source = p;
          keep_sending(source);
        join_none
      end
    end
  endfunction

  // reads toward the contained port may still finish with data that was queued before the event, and the
  // host of the port forgets its own reads
  function void release_expectations(int port);
    for (int d = 0; d < NUM_PORTS; d++) begin
      for (int i = toward[d].size() - 1; i >= 0; i--) begin
        if (toward[d][i].port == port) begin
          toward[d].delete(i);
        end
      end
    end
    for (int i = 0; i < toward[port].size(); i++) begin
      toward[port][i].status_free = 1'b1;
    end
    skip_memory[port] = 1'b1;
    unavailable[port] = 1'b1;
  endfunction

  // the pins change after the cycle loop has sampled this cycle, so the controller model never drives half a beat
  task automatic raise_event(int port, kntb_port_event_e kind);
    #(0.5ns);
    env.port_event(port, kind);
  endtask

  // the model checks that no tlp starts toward the port later than its grace after the event; the count here is
  // taken once a tlp started inside the grace has ended
  task automatic contain(int port, kntb_port_event_e kind);
    sending[port] = 1'b0;
    release_expectations(port);
    event_at[port] = env.cycle;
    purge_at[port] = -1;
    raise_event(port, kind);
    while (env.cycle < event_at[port] + FENCE_MARGIN) begin
      wait_cycles(1);
    end
    credits_at_fence[port] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credits_at_fence[port] += env.controller[port].rx_hdr_total[c] + env.controller[port].rx_data_total[c];
    end
    while (env.cycle < event_at[port] + env.model.contain_grace_cycles + MAX_TLP_CELLS + 2) begin
      wait_cycles(1);
    end
    transmitted_at_fence[port] = env.controller[port].tx_monitor.tlp_count;
  endtask

  // readmits the port; requests toward it are no longer expected to end in a completer abort
  task automatic readmit(int port);
    env.release_port(port);
    unavailable[port] = 1'b0;
  endtask

  // every read toward the port answered, exactly once, within the containment time
  task automatic expect_answered(int port, longint event_cycle, string what);
    longint unsigned deadline;
    deadline = event_cycle + CONTAINMENT_CYCLES;
    for (int i = 0; i < toward[port].size(); i++) begin
      while (!toward[port][i].done && env.cycle < deadline) begin
        wait_cycles(1);
      end
      if (!toward[port][i].done) begin
        kntb_error($sformatf("%s: read of host %0d toward host %0d (%0d bytes, tag %0d) not answered within %0d cycles",
                             what, toward[port][i].port, port, toward[port][i].size, toward[port][i].tag,
                             CONTAINMENT_CYCLES));
      end else if (!(toward[port][i].status inside {CPL_SC, CPL_CA})) begin
        kntb_error($sformatf("%s: read toward host %0d ended with %s", what, port, toward[port][i].status.name()));
      end
    end
  endtask

  // polls CONTAIN_STATUS of every listed port until each shows its purge done, and keeps the cycle of the first
  // read that showed it
  task automatic wait_purges(logic [NUM_PORTS-1:0] ports, longint limit);
    logic [31:0] status;
    logic [NUM_PORTS-1:0] waiting;
    longint start;
    start = env.cycle;
    waiting = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      waiting[p] = ports[p] && purge_at[p] < 0;
    end
    while (waiting != '0 && env.cycle - start < limit) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (waiting[p]) begin
          env.mgmt.contain_status(p, status);
          if (status[kntb_mgmt::CONTAIN_PURGE_DONE_BIT] === 1'b1) begin
            purge_at[p] = env.cycle;
            waiting[p] = 1'b0;
          end
        end
      end
    end
  endtask

  // a read counts toward the target once it has reached the bridge, from the event or from its arrival
  function bit measured(kntb_read entry, longint event_cycle);
    longint arrival;
    arrival = entry.request.start_cycle;
    if (arrival <= 0 || arrival > event_cycle + CONTAINMENT_CYCLES) begin
      return 1'b0;
    end
    return !(entry.done && entry.done_cycle <= event_cycle);
  endfunction

  function int unanswered_at(int port, longint event_cycle);
    int count;
    count = 0;
    for (int i = 0; i < toward[port].size(); i++) begin
      if (measured(toward[port][i], event_cycle) && !toward[port][i].done) begin
        count++;
      end
    end
    return count;
  endfunction

  // the reset-containment target: every read that reached the bridge toward the port before or during its
  // containment is answered within CONTAINMENT_CYCLES of the event or of its arrival, whichever is later, and the
  // port reports its purge done (CONTAIN_STATUS.PURGE_DONE, after which its cells and tags are free) within
  // CONTAINMENT_CYCLES of the event
  task automatic measure_containment(int port, kntb_port_event_e kind, int unsigned flr_before, string what,
                                     longint limit = CONTAINMENT_CYCLES);
    longint event_cycle;
    longint purge_cycle;
    longint last_answer;
    longint from;
    int outstanding;
    int arrived_later;
    int unanswered;

    event_cycle = event_at[port];
    wait_purges(NUM_PORTS'(1) << port, MEASURE_LIMIT - (env.cycle - event_cycle));
    purge_cycle = purge_at[port];
    while (env.cycle < event_cycle + limit + 16) begin
      wait_cycles(1);
    end
    while (unanswered_at(port, event_cycle) != 0 && env.cycle < event_cycle + MEASURE_LIMIT) begin
      wait_cycles(1);
    end

    outstanding = 0;
    arrived_later = 0;
    unanswered = 0;
    last_answer = 0;
    for (int i = 0; i < toward[port].size(); i++) begin
      if (!measured(toward[port][i], event_cycle)) begin
        continue;
      end
      from = toward[port][i].request.start_cycle;
      if (from <= event_cycle) begin
        outstanding++;
        from = event_cycle;
      end else begin
        arrived_later++;
      end
      if (!toward[port][i].done) begin
        unanswered++;
        if (unanswered <= 4) begin
          kntb_error($sformatf("%s: read of host %0d toward host %0d (%0d bytes at %h, tag %0d, arrived at cycle %0d) not answered",
                               what, toward[port][i].port, port, toward[port][i].size, toward[port][i].addr,
                               toward[port][i].tag, toward[port][i].request.start_cycle));
        end
      end else begin
        if (toward[port][i].done_cycle - from > last_answer) begin
          last_answer = toward[port][i].done_cycle - from;
        end
        if (!(toward[port][i].status inside {CPL_SC, CPL_CA})) begin
          kntb_error($sformatf("%s: read toward host %0d ended with %s", what, port, toward[port][i].status.name()));
        end
      end
    end
    $display("%s", {$sformatf("reset containment, %s at cycle %0d: %0d reads outstanding toward the port at the ", what,
                              event_cycle, outstanding),
                    $sformatf("event and %0d arriving later, last answer %0d cycles after the event or its arrival, ",
                              arrived_later, last_answer),
                    (purge_cycle < 0) ? "purge done not seen" :
                    $sformatf("purge done %0d cycles after the event (limit %0d)", purge_cycle - event_cycle,
                              limit)});
    figure[port] = (purge_cycle < 0) ? MEASURE_LIMIT : purge_cycle - event_cycle;
    if (last_answer > figure[port]) begin
      figure[port] = last_answer;
    end
    if (purge_cycle < 0) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS.PURGE_DONE not set within %0d cycles", what, MEASURE_LIMIT));
    end else if (purge_cycle - event_cycle > limit) begin
      kntb_error($sformatf("%s: purge done %0d cycles after the event, above %0d", what, purge_cycle - event_cycle,
                           limit));
    end
    if (unanswered != 0 || last_answer > limit) begin
      kntb_error($sformatf("%s: %0d of %0d reads toward the port unanswered, last answer after %0d cycles (limit %0d)",
                           what, unanswered, outstanding + arrived_later, last_answer, limit));
    end

    // the done pulse comes with the purge done, which has been seen by now
    if (env.controller[port].flr_done_count - flr_before != ((kind == EVENT_FLR) ? 1 : 0)) begin
      kntb_error($sformatf("%s: %0d function-level reset done pulses", what,
                           env.controller[port].flr_done_count - flr_before));
    end
  endtask

  function void expect_fenced(int port, string what);
    longint unsigned credits;
    credits = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credits += env.controller[port].rx_hdr_total[c] + env.controller[port].rx_data_total[c];
    end
    if (credits != credits_at_fence[port]) begin
      kntb_error($sformatf("%s: port %0d returned receive credits after it was contained", what, port));
    end
    if (env.controller[port].tx_monitor.tlp_count > transmitted_at_fence[port]) begin
      kntb_error($sformatf("%s: port %0d sent %0d tlps to its host after it was contained", what, port,
                           env.controller[port].tx_monitor.tlp_count - transmitted_at_fence[port]));
    end
  endfunction
endclass

// a link down, a hot reset and a function-level reset, each on its own port, while every host that is still
// available keeps sending to every other; each event is measured against the reset-containment target
class kntb_test_reset_containment extends kntb_test_containment;
  localparam int unsigned TRAFFIC_CYCLES = 1500;

  function new();
    super.new();
    track_memory = 1'b0;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(600, 1600);
      env.host[p].cpl_interleave_window = 16;
    end
  endfunction

  virtual task body();
    int ports[3] = '{3, 2, 1};
    kntb_port_event_e kinds[3] = '{EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN};
    int unsigned flr_before;
    string what;
    int x;

    env.program_default();
    wait_credits();
    reachable = '1;
    start_sending('1);
    for (int n = 0; n < 3; n++) begin
      x = ports[n];
      what = $sformatf("%s of port %0d", kinds[n].name(), x);
      wait_cycles(TRAFFIC_CYCLES);

      // reads toward x and from x are outstanding when it resets, and the others keep sending to it
      flr_before = env.controller[x].flr_done_count;
      contain(x, kinds[n]);
      measure_containment(x, kinds[n], flr_before, what);
      expect_fenced(x, what);
      reachable[x] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
    end
    wait_hosts_idle();
    pair_check("after three containments", reachable);
  endtask
endclass

// the target of a split read resets after answering its first sub-request
class kntb_test_containment_split_read extends kntb_test_containment;
  localparam int SOURCE = 0;
  localparam int TARGET = 3;
  localparam int unsigned READ_BYTES = 2048;

  virtual function void configure();
    allow_4k_reads(SOURCE);
    env.host[TARGET].set_latency(50, 50);
    env.host[TARGET].ignore_from = kntb_env::bar2_target(SOURCE, TARGET) + 512;
  endfunction

  virtual task body();
    kntb_read entry;
    longint event_cycle;
    env.program_default();
    env.mgmt.split_pool(TARGET, 64);
    wait_credits();
    tracked_read(SOURCE, BAR_2, env.bar2_offset(TARGET, 0), READ_BYTES, entry);
    for (int waited = 0; waited < 5000 && entry.data.size() < 512; waited++) begin
      wait_cycles(1);
    end
    if (entry.data.size() != 512) begin
      kntb_error($sformatf("the first sub-request delivered %0d bytes", entry.data.size()));
    end
    entry.expect_status = CPL_CA;
    entry.partial_ok = 1'b1;
    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    entry.status_free = 1'b0;
    expect_answered(TARGET, event_cycle, "split read toward a reset port");
    expect_read(entry, CPL_CA, "split read toward a reset port");
    expect_fenced(TARGET, "split read toward a reset port");
  endtask
endclass

// a completion held behind posted writes of the reset port must not be delivered as a success
class kntb_test_containment_stale_completion extends kntb_test_containment;
  localparam int REQUESTER = 0;
  localparam int TARGET = 3;

  virtual function void configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_P] = 4;
    env.host[TARGET].set_latency(20, 20);
  endfunction

  virtual task body();
    byte unsigned data[$];
    kntb_read entry;
    longint event_cycle;
    env.program_default();
    wait_credits();
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < 8; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    wait_cycles(200);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), 64, entry);
    wait_cycles(400);
    if (entry.done) begin
      kntb_error("the read completed ahead of the posted writes it was queued behind");
    end
    entry.expect_status = CPL_CA;
    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    entry.status_free = 1'b0;
    skip_memory[REQUESTER] = 1'b1;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, "completion behind purged writes");
    expect_read(entry, CPL_CA, "completion behind purged writes");
  endtask
endclass

// a register-read completion of the bridge toward a host, held behind posted writes of a peer that is then reset,
// must not be delivered as a success
class kntb_test_contain_stale_register extends kntb_test_containment;
  localparam int REQUESTER = 0;
  localparam int TARGET = 3;

  virtual function void configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_P] = 4;
  endfunction

  virtual task body();
    byte unsigned data[$];
    kntb_read entry;
    env.program_default();
    wait_credits();
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < 8; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    wait_cycles(200);
    read(REQUESTER, BAR_0, 'h0000, 4, entry);
    wait_cycles(400);
    if (entry.done) begin
      kntb_error("the register read completed ahead of the posted writes it was queued behind");
    end
    entry.expect_status = CPL_CA;
    contain(TARGET, EVENT_FLR);
    skip_memory[REQUESTER] = 1'b1;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    wait_read(entry, CONTAINMENT_CYCLES);
    expect_read(entry, CPL_CA, "register read behind purged writes");
    expect_fenced(TARGET, "register read behind purged writes");
  endtask
endclass

// the writing host resets while its long writes toward a slow destination are being sent in pieces, so the
// purge meets a write whose last piece is granted and not yet sent; the completions that host returns after
// its release must still pass the pair's ordering check
class kntb_test_contain_write_in_flight extends kntb_test_containment;
  localparam int WRITER = 3;
  localparam int READER = 0;
  localparam int unsigned WRITE_BYTES = 512;
  localparam int unsigned STREAM_CYCLES = 800;

  function new();
    super.new();
    track_memory = 1'b0;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[READER].cfg;
    cfg.max_payload = 3'd0;
    env.set_port_cfg(READER, cfg);
    cfg = env.controller[WRITER].cfg;
    cfg.max_payload = 3'd2;
    env.set_port_cfg(WRITER, cfg);
    env.controller[READER].consume_percent[CLS_P] = 30;
    env.host[WRITER].set_latency(20, 60);
  endfunction

  task automatic stream_writes();
    byte unsigned data[$];
    int n;
    n = 0;
    while (sending[WRITER]) begin
      throttle(WRITER, 4);
      if (!sending[WRITER]) begin
        break;
      end
      random_bytes(WRITE_BYTES, data);
      void'(env.host[WRITER].write(BAR_2, env.bar2_offset(READER, WRITE_BYTES * (n % 64)), data));
      n++;
    end
  endtask

  // reads whose completions are stamped behind the writes
  task automatic stream_reads();
    kntb_read entry;
    int n;
    n = 0;
    while (sending[READER]) begin
      throttle(READER, 4);
      tracked_read(READER, BAR_2, env.bar2_offset(WRITER, 'h8000 + 'h40 * (n % 64)), 64, entry);
      wait_cycles(30);
      n++;
    end
  endtask

  virtual task body();
    int unsigned flr_before;
    string what;

    what = "FLR of a host sending long writes in pieces";
    env.program_default();
    wait_credits();
    sending[WRITER] = 1'b1;
    sending[READER] = 1'b1;
    fork
      stream_writes();
      stream_reads();
    join_none
    wait_cycles(STREAM_CYCLES);

    flr_before = env.controller[WRITER].flr_done_count;
    contain(WRITER, EVENT_FLR);
    measure_containment(WRITER, EVENT_FLR, flr_before, what);
    sending[READER] = 1'b0;
    wait_hosts_idle();
    expect_fenced(WRITER, what);

    // writes and reads in both directions after the release
    readmit(WRITER);
    pair_check({"after ", what}, (NUM_PORTS'(1) << WRITER) | (NUM_PORTS'(1) << READER));
    wait_hosts_idle();
  endtask
endclass

// a host resets with its own reads outstanding at slow peers and is released before they answer; the late
// completions of its old reads must be discarded and never reach its new reads, which reuse the same tags
class kntb_test_contain_late_completion extends kntb_test_containment;
  localparam int HOST = 1;
  localparam int unsigned READS_PER_PEER = 8;
  localparam int unsigned SLOW_MIN = 3000;
  localparam int unsigned SLOW_MAX = 3500;

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != HOST) begin
        env.host[p].set_latency(SLOW_MIN, SLOW_MAX);
      end
    end
  endfunction

  virtual task body();
    kntb_read entry;
    int unsigned flr_before;
    string what;

    what = "link down of a host with its own reads outstanding";
    env.program_default();
    wait_credits();
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d == HOST) begin
        continue;
      end
      for (int n = 0; n < READS_PER_PEER; n++) begin
        read(HOST, BAR_2, env.bar2_offset(d, 'h100 * n), 64 + 32 * n, entry);
      end
    end
    wait_cycles(300);

    flr_before = env.controller[HOST].flr_done_count;
    contain(HOST, EVENT_LINK_DOWN);
    measure_containment(HOST, EVENT_LINK_DOWN, flr_before, what);
    expect_fenced(HOST, what);
    if (env.cycle - event_at[HOST] >= SLOW_MIN) begin
      kntb_error($sformatf("%s: the release comes %0d cycles after the event, after the old reads are answered", what,
                           env.cycle - event_at[HOST]));
    end

    // released before the peers answer the old reads; the new reads take the same tags from 0 up
    readmit(HOST);
    track_memory = 1'b1;
    pair_check({"after ", what});
    wait_hosts_idle();
  endtask
endclass
