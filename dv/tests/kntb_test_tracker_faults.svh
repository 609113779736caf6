// host A reads 1 KB from host x 128 times at x's max read request size of 512, and x answers every first
// sub-request and holds every second one. Host B holds none of its 32 reserved entries of tracker x, so its reads
// must be allocated and answered while A's reads wait
class kntb_test_tracker_retained_reservation extends kntb_test;
  localparam int HOLDER = 0;
  localparam int OTHER = 1;
  localparam int TARGET = 3;
  localparam int unsigned HELD_READS = 128;
  localparam int unsigned READ_BYTES = 1024;
  localparam int unsigned SUB_BYTES = 512;
  localparam int unsigned OTHER_READS = 8;
  localparam int unsigned OTHER_BYTES = 64;
  localparam longint unsigned HELD_STRIDE = 'h1000;
  localparam longint unsigned OTHER_OFFSET = 'hC0000;
  localparam int unsigned QUIET_CYCLES = 1000;
  localparam int unsigned FILL_LIMIT = 60000;
  // a read of B waits for no other read, so it is answered within the latency of x and a few trips
  localparam int unsigned ANSWER_LIMIT = 2000;

  kntb_read held[$];

  function new();
    super.new();
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    allow_4k_reads(HOLDER);
    cfg = env.controller[TARGET].cfg;
    cfg.max_read_request = 3'd2;
    env.set_port_cfg(TARGET, cfg);
    env.host[TARGET].set_latency(20, 40);
    for (int n = 0; n < HELD_READS; n++) begin
      env.host[TARGET].ignore_addr[kntb_env::bar2_target(HOLDER, TARGET) + HELD_STRIDE * n + SUB_BYTES] = 1'b1;
    end
  endfunction

  // a read whose data is x's fill
  task automatic fill_read(int source, longint unsigned offset, int unsigned size, output kntb_read entry);
    byte unsigned expected[$];
    int destination;
    longint unsigned addr;
    translate(source, BAR_2, env.bar2_offset(TARGET, offset), destination, addr);
    read(source, BAR_2, env.bar2_offset(TARGET, offset), size, entry);
    fill_bytes(TARGET, addr, size, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  // arrivals of held sub-requests at x until none has come for a while
  task automatic wait_quiet(output int unsigned arrived);
    longint last_change;
    int unsigned count;
    count = env.host[TARGET].ignored_reads.size();
    last_change = env.cycle;
    while (env.cycle - last_change < QUIET_CYCLES && env.cycle - last_change < FILL_LIMIT) begin
      wait_cycles(1);
      if (env.host[TARGET].ignored_reads.size() != count) begin
        count = env.host[TARGET].ignored_reads.size();
        last_change = env.cycle;
      end
    end
    arrived = count;
  endtask

  virtual task body();
    kntb_read entry;
    kntb_read others[$];
    logic [31:0] count;
    logic [1:0] resp;
    int unsigned arrived;
    longint start;
    string what;

    what = "reserved entries of a source while split reads of another hold the tracker";
    env.program_default();
    wait_credits();

    // A's reads, each first sub-request answered and its second held
    for (int n = 0; n < HELD_READS; n++) begin
      throttle(HOLDER, 8);
      fill_read(HOLDER, HELD_STRIDE * n, READ_BYTES, entry);
      held.push_back(entry);
    end
    wait_quiet(arrived);
    env.mgmt.trk_count(TARGET, count, resp);
    $display("%s: %0d second sub-requests held by host %0d, TRK_COUNT of port %0d reads %h", what, arrived, TARGET,
             TARGET, count);
    if (arrived == 0) begin
      kntb_error($sformatf("%s: no second sub-request reached host %0d, so the case was not set up", what, TARGET));
    end

    // B's reads must find its reserved entries
    start = env.cycle;
    for (int n = 0; n < OTHER_READS; n++) begin
      fill_read(OTHER, OTHER_OFFSET + OTHER_BYTES * n, OTHER_BYTES, entry);
      others.push_back(entry);
    end
    foreach (others[i]) begin
      wait_read(others[i], (env.cycle - start < ANSWER_LIMIT) ? ANSWER_LIMIT - (env.cycle - start) : 1);
      expect_read(others[i], CPL_SC, {what, ", read of host B"});
    end
    $display("%s: %0d reads of host %0d issued, the last ended %0d cycles later", what, OTHER_READS, OTHER,
             env.cycle - start);
    foreach (held[i]) begin
      if (held[i].done) begin
        kntb_error($sformatf("%s: read %0d of host A ended while its second sub-request was held", what, i));
      end
    end

    // x answers every held sub-request, and A's reads end with their data
    env.host[TARGET].ignore_addr.delete();
    while (env.host[TARGET].ignored_reads.size() != 0) begin
      env.host[TARGET].accept_read(env.host[TARGET].ignored_reads.pop_front());
    end
    foreach (held[i]) begin
      wait_read(held[i], FILL_LIMIT);
      expect_read(held[i], CPL_SC, {what, ", read of host A"});
      if (held[i].data.size() != READ_BYTES) begin
        kntb_error($sformatf("%s: read %0d of host A delivered %0d bytes", what, i, held[i].data.size()));
      end
    end
  endtask
endclass

// split reads of two hosts toward host x end by their last completions in most cycles, while host y issues long
// split reads toward x one sub-request at a time and is reset at a different moment in every round. The purge of
// y cancels the read that y is issuing, and some round ends it in the cycle in which a completion ends another read.
// Every entry of tracker x must be free at the end, and all 256 must be allocated again
class kntb_test_tracker_read_end_collision extends kntb_test_containment;
  localparam int TARGET = 3;
  localparam int CANCELLED = 1;
  localparam int unsigned ENDING_READ_BYTES = 256;
  localparam int unsigned LONG_READ_BYTES = 4096;
  localparam int unsigned ENDING_DEPTH = 24;
  localparam int unsigned LONG_DEPTH = 2;
  localparam int unsigned DEFAULT_ROUNDS = 48;
  localparam int unsigned FILL_LIMIT = 20000;
  localparam int unsigned QUIET_CYCLES = 500;
  // per source of tracker x: the 32 reserved entries, and the 160 shared ones for the first
  localparam int unsigned CAPACITY_READS[NUM_PORTS] = '{192, 32, 32, 0};
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned SHORT_TIMEOUT = 28750;

  int unsigned rounds;
  bit running[NUM_PORTS];
  kntb_read ending[$];

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 600000;
    rounds = DEFAULT_ROUNDS;
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  // every read is split at 128 bytes toward x, which answers in pieces of 64 bytes
  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[TARGET].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(TARGET, cfg);
    allow_4k_reads(CANCELLED);
    env.host[TARGET].set_latency(8, 40);
    env.host[TARGET].cpl_piece_max = 64;
    env.host[TARGET].split_percent = 100;
    env.host[TARGET].cpl_interleave_window = 32;
  endfunction

  // short split reads that end often
  task automatic keep_ending(int source);
    kntb_read entry;
    int n;
    n = 0;
    while (running[source]) begin
      while (env.host[source].outstanding_reads() >= ENDING_DEPTH && running[source]) begin
        wait_cycles(1);
      end
      if (!running[source]) begin
        break;
      end
      entry = env.host[source].read(BAR_2, env.bar2_offset(TARGET, ENDING_READ_BYTES * (n % 2048)),
                                    ENDING_READ_BYTES);
      if (entry == null) begin
        wait_cycles(1);
        continue;
      end
      ending.push_back(entry);
      n++;
    end
  endtask

  // long split reads whose sub-requests leave one at a time, so the read being issued often has none in flight
  task automatic keep_issuing();
    kntb_read entry;
    int n;
    n = 0;
    while (running[CANCELLED]) begin
      while (env.host[CANCELLED].outstanding_reads() >= LONG_DEPTH && running[CANCELLED]) begin
        wait_cycles(1);
      end
      if (!running[CANCELLED]) begin
        break;
      end
      tracked_read(CANCELLED, BAR_2, env.bar2_offset(TARGET, LONG_READ_BYTES * (n % 64)), LONG_READ_BYTES, entry);
      entry.status_free = 1'b1;
      n++;
    end
  endtask

  function void start(int source);
    running[source] = 1'b1;
    fork
      automatic int port = source;
      if (port == CANCELLED) begin
        keep_issuing();
      end else begin
        keep_ending(port);
      end
    join_none
  endfunction

  // entries of tracker x still allocated or in quarantine; a quarantine is shortened as the leak check does
  task automatic wait_tracker_free(string what);
    logic [31:0] count;
    logic [1:0] resp;
    longint start;
    bit shortened;
    start = env.cycle;
    shortened = 1'b0;
    forever begin
      env.mgmt.trk_count(TARGET, count, resp);
      if (count[TRK_ALLOCATED_LSB+:9] == 0 && count[TRK_QUARANTINE_LSB+:9] == 0) begin
        break;
      end
      if (!shortened && env.cycle - start > 2 * QUIET_CYCLES) begin
        env.mgmt.timeout_cycles(TARGET, SHORT_TIMEOUT);
        shortened = 1'b1;
      end
      if (env.cycle - start > 3 * SHORT_TIMEOUT) begin
        kntb_error($sformatf("%s: tracker %0d holds %0d allocated and %0d quarantined entries after the traffic",
                             what, TARGET, count[TRK_ALLOCATED_LSB+:9], count[TRK_QUARANTINE_LSB+:9]));
        break;
      end
      wait_cycles(64);
    end
  endtask

  // reads that x holds until all 256 entries are taken; a lost entry leaves one read in the bridge
  task automatic check_capacity(string what);
    kntb_read entries[$];
    kntb_read entry;
    longint last_change;
    int unsigned count;
    env.host[TARGET].ignore_from = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int n = 0; n < CAPACITY_READS[p]; n++) begin
        throttle(p, 8);
        read(p, BAR_2, env.bar2_offset(TARGET, 'h80000 + 64 * n), 64, entry);
        entries.push_back(entry);
      end
    end
    count = env.host[TARGET].ignored_reads.size();
    last_change = env.cycle;
    while (env.cycle - last_change < QUIET_CYCLES && env.cycle - last_change < FILL_LIMIT) begin
      wait_cycles(1);
      if (env.host[TARGET].ignored_reads.size() != count) begin
        count = env.host[TARGET].ignored_reads.size();
        last_change = env.cycle;
      end
    end
    $display("%s: %0d reads held by host %0d at once, %0d entries in tracker %0d", what, count, TARGET,
             TRACKER_ENTRIES, TARGET);
    if (count != TRACKER_ENTRIES) begin
      kntb_error($sformatf("%s: %0d reads reached host %0d with every source within its share, %0d expected", what,
                           count, TARGET, TRACKER_ENTRIES));
    end
    env.host[TARGET].ignore_from = '1;
    while (env.host[TARGET].ignored_reads.size() != 0) begin
      env.host[TARGET].accept_read(env.host[TARGET].ignored_reads.pop_front());
    end
    foreach (entries[i]) begin
      wait_read(entries[i], FILL_LIMIT);
      expect_read(entries[i], CPL_SC, {what, ", read that takes an entry"});
    end
  endtask

  virtual task body();
    kntb_port_event_e kind;
    longint seen;
    string what;

    what = "reads ending in one cycle by a completion and by a purge";
    env.program_default();
    wait_credits();
    start(0);
    start(2);
    start(CANCELLED);
    wait_cycles(1000);

    for (int round = 0; round < rounds; round++) begin
      wait_cycles($urandom_range(120, 40));
      running[CANCELLED] = 1'b0;
      kind = kntb_port_event_e'(round % 3);
      $display("%s: round %0d, %s of port %0d at cycle %0d", what, round, kind.name(), CANCELLED, env.cycle);
      contain(CANCELLED, kind);
      env.wait_purge_done(CANCELLED, MEASURE_LIMIT, seen);
      if (seen < 0) begin
        kntb_error($sformatf("%s: port %0d did not report contained in round %0d", what, CANCELLED, round));
        break;
      end
      readmit(CANCELLED);
      start(CANCELLED);
    end

    running = '{default: 1'b0};
    wait_hosts_idle();
    foreach (ending[i]) begin
      expect_read(ending[i], CPL_SC, {what, ", read of a host that was never reset"});
    end
    wait_tracker_free(what);
    check_capacity(what);
  endtask
endclass
