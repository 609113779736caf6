class kntb_test_stall_isolation extends kntb_test_containment;
  localparam int STALLED = 3;
  localparam real LOSS_LIMIT = 0.05;
  localparam int unsigned WRITE_BYTES = 256;
  localparam int unsigned TRAFFIC_SEED = 4242;
  localparam int BLOCKED_BIT = 1;

  longint unsigned window_cycles;
  bit running;
  bit withhold_all;
  kntb_class_e withheld;

  function new();
    super.new();
    window_cycles = 200000;
    withhold_all = 1'b1;
    withheld = CLS_NP;
    track_memory = 1'b0;
  endfunction

  virtual function void configure();
    watchdog_cycles = 2 * window_cycles + 60000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(20, 200);
    end
  endfunction

  // mostly posted writes to the other two, now and then a write or a read toward the stalled host
  virtual task source_traffic(int source);
    byte unsigned data[$];
    kntb_read entry;
    longint unsigned offset;
    int destination;
    int n;
    random_bytes(WRITE_BYTES, data);
    n = 0;
    while (running) begin
      throttle(source, 8);
      if (n % 16 == 15) begin
        tracked_read(source, BAR_2, env.bar2_offset(STALLED, 'h40 * (n % 64)), 64, entry);
        entry.status_free = 1'b1;
      end else if (n % 16 == 7) begin
        void'(env.host[source].write(BAR_2, env.bar2_offset(STALLED, 'h100 * (n % 64)), data));
      end else begin
        destination = (source + 1 + n % 2) % (NUM_PORTS - 1);
        offset = env.bar2_offset(destination, WRITE_BYTES * (n % 256));
        void'(env.host[source].write(BAR_2, offset, data));
      end
      n++;
    end
  endtask

  virtual function longint unsigned delivered();
    longint unsigned total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != STALLED) begin
        total += env.controller[p].measure_bytes[CLS_P];
      end
    end
    return total;
  endfunction

  // the window ends early once the other hosts have delivered nothing for a while
  task automatic watch_window();
    localparam int unsigned STEP = 1000;
    localparam int unsigned STOPPED_LIMIT = 20000;
    longint unsigned elapsed;
    longint unsigned last_bytes;
    longint unsigned quiet;
    elapsed = 0;
    quiet = 0;
    last_bytes = delivered();
    while (elapsed < window_cycles) begin
      wait_cycles(STEP);
      elapsed += STEP;
      quiet = (delivered() == last_bytes) ? quiet + STEP : 0;
      last_bytes = delivered();
      if (quiet >= STOPPED_LIMIT) begin
        kntb_error($sformatf("traffic among the other hosts stopped at cycle %0d", env.cycle - quiet));
        break;
      end
    end
  endtask

  task automatic measure(output longint unsigned bytes);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].clear_measurement();
      env.controller[p].measuring = 1'b1;
    end
    running = 1'b1;
    fork
      begin
        // both runs draw the same traffic from the same seeds
        env.reseed(TRAFFIC_SEED);
        for (int p = 0; p < NUM_PORTS; p++) begin
          fork
            automatic int source = p;
            begin
              process::self().srandom(TRAFFIC_SEED + source);
              if (source == STALLED) begin
                stalled_traffic();
              end else begin
                source_traffic(source);
              end
            end
          join_none
        end
        watch_window();
        running = 1'b0;

        // a source that waits for a tag or for credits that never come is given up
        disable fork;
      end
    join
    bytes = delivered();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].measuring = 1'b0;
    end
  endtask

  // what the stalled host itself sends
  virtual task stalled_traffic();
  endtask

  virtual function void stall();
    env.model.port_may_block(STALLED);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (withhold_all || c == withheld) begin
        env.controller[STALLED].withhold[c] = 1'b1;
      end
    end
  endfunction

  virtual task body();
    longint unsigned healthy;
    longint unsigned stalled;
    real loss;
    env.program_default();
    wait_credits();
    measure(healthy);
    wait_hosts_idle();
    skip_memory[STALLED] = 1'b1;
    stall();
    measure(stalled);
    loss = 1.0 - real'(stalled) / real'(healthy);
    $display("stall isolation: %0d bytes among the other hosts without the stall, %0d with it, loss %.4f",
             healthy, stalled, loss);
    if (loss > LOSS_LIMIT) begin
      kntb_error($sformatf("traffic among the other hosts lost %.4f of its throughput", loss));
    end
    expect_blocked();
  endtask

  // the stalled host is blocked, and forgets what it was waiting for
  task automatic expect_blocked();
    logic [31:0] status;
    env.mgmt.contain_status(STALLED, status);
    if (status[BLOCKED_BIT] !== 1'b1) begin
      kntb_error($sformatf("CONTAIN_STATUS of the stalled host %0d is %h, not blocked", STALLED, status));
    end
    env.host[STALLED].reset_state();
    env.host[STALLED].contained = 1'b1;
  endtask
endclass

// the stalled host withholds only non-posted credits and takes posted writes
class kntb_test_stall_isolation_np extends kntb_test_stall_isolation;
  function new();
    super.new();
    withhold_all = 1'b0;
  endfunction

  // reads among the other three, the rate of their completions is measured
  virtual task source_traffic(int source);
    byte unsigned data[$];
    kntb_read entry;
    int destination;
    int n;
    random_bytes(64, data);
    n = 0;
    while (running) begin
      throttle(source, 8);
      if (n % 8 == 7) begin
        tracked_read(source, BAR_2, env.bar2_offset(STALLED, 'h40 * (n % 64)), 64, entry);
        entry.status_free = 1'b1;
      end else if (n % 8 == 3) begin
        void'(env.host[source].write(BAR_2, env.bar2_offset(STALLED, 'h40 * (n % 64)), data));
      end else begin
        destination = (source + 1 + n % 2) % (NUM_PORTS - 1);
        read(source, BAR_2, env.bar2_offset(destination, 'h200 * (n % 64)), 512, entry);
      end
      n++;
    end
  endtask

  virtual function longint unsigned delivered();
    longint unsigned total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != STALLED) begin
        total += env.controller[p].measure_bytes[CLS_CPL];
      end
    end
    return total;
  endfunction
endclass

// the stalled host withholds only completion credits while it takes posted writes and reads from the others;
// the completion rate among the other hosts is measured
class kntb_test_stall_isolation_cpl extends kntb_test_stall_isolation_np;
  function new();
    super.new();
    withhold_all = 1'b0;
    withheld = CLS_CPL;
  endfunction

  virtual task stalled_traffic();
    kntb_read entry;
    int n;
    n = 0;
    while (running) begin
      throttle(STALLED, 8);
      entry = env.host[STALLED].read(BAR_2, env.bar2_offset(n % (NUM_PORTS - 1), 'h200 * (n % 64)), 512);
      if (entry == null) begin
        wait_cycles(1);
        continue;
      end
      entry.status_free = 1'b1;
      n++;
    end
  endtask
endclass

// a blocked host still had sub-requests of a split read to receive
class kntb_test_stall_split_read extends kntb_test_containment;
  localparam int SOURCE = 0;
  localparam int STALLED = 3;
  localparam int BLOCKED_BIT = 1;

  virtual function void configure();
    allow_4k_reads(SOURCE);
    env.controller[STALLED].tx_hdr_capacity[CLS_NP] = 1;
    env.host[STALLED].set_latency(50, 50);
    env.host[STALLED].ignore_from = kntb_env::bar2_target(SOURCE, STALLED) + 512;
  endfunction

  virtual task body();
    kntb_read entry;
    logic [31:0] status;
    env.program_default();
    env.mgmt.split_pool(STALLED, 64);
    env.mgmt.stall_threshold(STALLED, 1024);
    wait_credits();
    tracked_read(SOURCE, BAR_2, env.bar2_offset(STALLED, 0), 2048, entry);
    while (env.host[STALLED].jobs.size() == 0 && env.host[STALLED].reads_answered == 0 && !entry.done) begin
      wait_cycles(1);
    end
    env.model.port_may_block(STALLED);
    env.controller[STALLED].withhold[CLS_NP] = 1'b1;
    entry.expect_status = CPL_CA;
    entry.partial_ok = 1'b1;
    wait_read(entry, 4 * CONTAINMENT_CYCLES);
    env.mgmt.contain_status(STALLED, status);
    if (status[BLOCKED_BIT] !== 1'b1) begin
      kntb_error($sformatf("CONTAIN_STATUS of the stalled host %0d is %h, not blocked", STALLED, status));
    end
    expect_read(entry, CPL_CA, "split read toward a blocked host");
    if (entry.data.size() != 512) begin
      kntb_error($sformatf("%0d bytes delivered before the block, expected 512", entry.data.size()));
    end
    skip_memory[STALLED] = 1'b1;
  endtask
endclass

// the stalled host takes a tlp only now and then, so it returns its credits in a trickle instead of withholding
// them; its score still rises and it is blocked
class kntb_test_stall_isolation_trickle extends kntb_test_stall_isolation;
  localparam int unsigned TRICKLE_PERCENT = 1;

  virtual function void stall();
    env.model.port_may_block(STALLED);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[STALLED].consume_percent[c] = TRICKLE_PERCENT;
    end
  endfunction
endclass

// a slow host that answers every read after a long latency, with the tracker toward it full so that reads wait for
// tags, is never blocked, however low its stall threshold
class kntb_test_stall_slow_host extends kntb_test_containment;
  localparam int SLOW = 3;
  localparam int unsigned READS_PER_SOURCE = 300;
  localparam int unsigned THRESHOLD = 256;
  localparam int unsigned FULL_TRACKER = 200;
  localparam int BLOCKED_BIT = 1;

  int unsigned most_jobs;
  bit reading;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    env.host[SLOW].set_latency(2500, 3500);
  endfunction

  task automatic reads_from(int source);
    kntb_read entry;
    for (int n = 0; n < READS_PER_SOURCE; n++) begin
      tracked_read(source, BAR_2, env.bar2_offset(SLOW, 'h40 * (n % 256)), 64, entry);
    end
  endtask

  // reads the slow host holds at once, which stay near the tracker size only if reads wait for tags
  task automatic watch_jobs();
    most_jobs = 0;
    while (reading) begin
      if (env.host[SLOW].jobs.size() > most_jobs) begin
        most_jobs = env.host[SLOW].jobs.size();
      end
      wait_cycles(1);
    end
  endtask

  virtual task body();
    logic [31:0] status;
    env.program_default();
    env.mgmt.stall_threshold(SLOW, THRESHOLD);
    wait_credits();
    reading = 1'b1;
    fork
      watch_jobs();
      begin
        fork
          reads_from(0);
          reads_from(1);
          reads_from(2);
        join
        wait_hosts_idle(100000);
        reading = 1'b0;
      end
    join
    $display("slow host: at most %0d reads held by host %0d at once", most_jobs, SLOW);
    if (most_jobs < FULL_TRACKER) begin
      kntb_error($sformatf("host %0d held at most %0d reads at once, so the tracker toward it never filled", SLOW,
                           most_jobs));
    end
    env.mgmt.contain_status(SLOW, status);
    if (status[BLOCKED_BIT] !== 1'b0) begin
      kntb_error($sformatf("CONTAIN_STATUS of the slow host %0d is %h, blocked", SLOW, status));
    end
    for (int i = 0; i < toward[SLOW].size(); i++) begin
      expect_read(toward[SLOW][i], CPL_SC, "read of the slow host");
    end
  endtask
endclass
