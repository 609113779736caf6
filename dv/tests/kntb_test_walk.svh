// buffer 3 full of one-cell posted writes of its own host, held by destinations that give no posted credits; host 3
// withholds its credits while the others send to it until it is blocked, and it is reset just after its block purge
// was granted, so the fence walk of its buffer follows the block walk of the others
class kntb_test_purge_walk_full extends kntb_test_containment;
  localparam int X = 3;
  localparam int unsigned X_WRITES = 256;
  localparam int unsigned PEER_READS = 16;
  localparam int unsigned WRITE_BYTES = 64;
  localparam int unsigned STALL_THRESHOLD = 1024;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned DESC_RESERVE = 32'h30;
  localparam int unsigned LEAST_RESERVE = 1;
  localparam int unsigned FILL_QUIET = 200;
  localparam int unsigned BLOCK_LIMIT = 20000;
  localparam int BLOCKED_BIT = 1;
  // settle time and request cycle of the sequencer, and the two cycles in which the pins reach it
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned PIN_CYCLES = 2;

  bit peers_sending;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 80000;
  endfunction

  // hosts 0, 1 and 2 grant no posted credits until the test does
  virtual function void configure();
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != X) begin
        env.controller[d].tx_hdr_capacity[CLS_P] = 0;
        env.controller[d].tx_data_capacity[CLS_P] = 0;
      end
    end
  endfunction

  // one-cell writes toward host 3 for as long as the test runs, which its ingress drops once 3 is unavailable,
  // and reads among the peers, whose completions are freed by the egresses
  task automatic peer_traffic(int source);
    byte unsigned data[$];
    kntb_read entry;
    int n;
    n = 0;
    while (peers_sending) begin
      throttle(source, 8);
      random_bytes(WRITE_BYTES, data);
      void'(env.host[source].write(BAR_2, env.bar2_offset(X, WRITE_BYTES * (n % 1024)), data));
      if (n % 8 == 7) begin
        tracked_read(source, BAR_2, env.bar2_offset(X, 'h10000 + WRITE_BYTES * (n % 1024)), WRITE_BYTES, entry);
        entry.status_free = 1'b1;
      end else if (n % 4 == 1 && env.host[source].outstanding_reads() < PEER_READS) begin
        read(source, BAR_2, env.bar2_offset((source + 1 + n % 2) % (NUM_PORTS - 1), WRITE_BYTES * (n % 1024)),
             WRITE_BYTES, entry);
      end
      n++;
    end
  endtask

  virtual task body();
    byte unsigned data[$];
    logic [31:0] status;
    longint issued_cycle;
    longint returned_cycle;
    longint previous_issue;
    longint pin_cycle;
    longint fill_cycle;
    int unsigned count;
    int unsigned held;
    int unsigned flr_before;
    string what;

    what = "FLR of a blocked port just after its block purge was granted";
    env.program_default();
    for (int d = 0; d < NUM_PORTS; d++) begin
      env.mgmt.stall_threshold(d, (d == X) ? STALL_THRESHOLD : STALL_NEVER);
    end
    env.mgmt.write(AXIL_ADDR_W'(kntb_mgmt::port_block(X) + DESC_RESERVE + 4 * CLS_NP), LEAST_RESERVE);
    env.mgmt.write(AXIL_ADDR_W'(kntb_mgmt::port_block(X) + DESC_RESERVE + 4 * CLS_CPL), LEAST_RESERVE);
    wait_credits();

    // one-cell writes of host 3 until its buffer takes no more
    for (int n = 0; n < X_WRITES; n++) begin
      random_bytes(WRITE_BYTES, data);
      void'(env.host[X].write(BAR_2, env.bar2_offset(n % (NUM_PORTS - 1), WRITE_BYTES * n), data));
    end
    count = 0;
    fill_cycle = env.cycle;
    while (env.cycle - fill_cycle < FILL_QUIET) begin
      wait_cycles(1);
      if (env.rx_monitor[X].tlp_count != count) begin
        count = env.rx_monitor[X].tlp_count;
        fill_cycle = env.cycle;
      end
    end
    held = env.rx_monitor[X].tlp_count;
    $display("purge walk: buffer %0d holds %0d one-cell posted writes of its host, %0d wait in the host", X, held,
             X_WRITES - held);

    // host 3 stops returning credits while the others write and read toward it
    env.model.port_may_block(X);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].withhold[c] = 1'b1;
    end
    peers_sending = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          peer_traffic(source);
        join_none
      end
    end

    // the sequencer enters its settle time in the cycle before CONTAIN_STATUS shows the block, which the read
    // that first shows it sampled between its issue and its return, so reads are polled back to back
    previous_issue = env.cycle;
    issued_cycle = env.cycle;
    returned_cycle = -1;
    env.mgmt.valid_delay_max = 0;
    env.mgmt.ready_percent = 100;
    while (env.cycle - fill_cycle < BLOCK_LIMIT) begin
      issued_cycle = env.cycle;
      env.mgmt.contain_status(X, status);
      if (status[BLOCKED_BIT] === 1'b1) begin
        returned_cycle = env.cycle;
        break;
      end
      previous_issue = issued_cycle;
    end
    env.mgmt.valid_delay_max = 3;
    env.mgmt.ready_percent = 70;
    if (returned_cycle < 0) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, X, BLOCK_LIMIT));
      return;
    end

    // the pins change one cycle after port_event is called
    pin_cycle = returned_cycle - 1 + SETTLE_CYCLES + 1 + 1 - PIN_CYCLES;
    while (env.cycle < pin_cycle - 1) begin
      wait_cycles(1);
    end
    $display("%s", {$sformatf("purge walk: CONTAIN_STATUS showed the block in the read issued at cycle %0d ",
                              issued_cycle),
                    $sformatf("and returned at cycle %0d, the grant lies between cycles %0d and %0d, ", returned_cycle,
                              previous_issue + SETTLE_CYCLES + 1, returned_cycle - 1 + SETTLE_CYCLES + 1),
                    $sformatf("and the event reaches the pins at cycle %0d", pin_cycle)});
    flr_before = env.controller[X].flr_done_count;
    contain(X, EVENT_FLR);
    measure_containment(X, EVENT_FLR, flr_before, what);
    $display("purge walk: containment figure %0d cycles for %0d writes in buffer %0d (limit %0d)", figure[X], held, X,
             CONTAINMENT_CYCLES);

    // every host takes its traffic again
    peers_sending = 1'b0;
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != X) begin
        env.controller[d].return_hdr[CLS_P] += 64;
        env.controller[d].return_data[CLS_P] += 1024;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].withhold[c] = 1'b0;
    end
    wait_hosts_idle();
    skip_memory = '{default: 1'b1};
  endtask
endclass

// tracker 3 full of reads from the three peers, answered after about 2,000 cycles in 64-byte completions, so that a
// completion arrives in nearly every cycle, and then a hot reset of port 3
class kntb_test_tracker_walk_full extends kntb_test_containment;
  localparam int X = 3;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned PEER_OUTSTANDING = 120;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned FULL_LIMIT = 20000;
  localparam int unsigned STREAM_CYCLES = 3000;

  bit peers_reading;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 80000;
  endfunction

  virtual function void configure();
    env.host[X].set_latency(1500, 2500);
    env.host[X].cpl_piece_max = 64;
    env.host[X].split_percent = 100;
    env.host[X].cpl_interleave_window = 16;
    env.host[X].cpl_queue_limit = 4;
  endfunction

  task automatic peer_reads(int source);
    kntb_read entry;
    int n;
    n = 0;
    while (peers_reading) begin
      throttle(source, 8);
      if (env.host[source].outstanding_reads() >= PEER_OUTSTANDING) begin
        wait_cycles(1);
        continue;
      end
      tracked_read(source, BAR_2, env.bar2_offset(X, READ_BYTES * (n % 512)), READ_BYTES, entry);
      n++;
    end
  endtask

  virtual task body();
    logic [31:0] count;
    logic [1:0] resp;
    longint start;
    longint full_cycle;
    int unsigned allocated;
    int unsigned most;
    int unsigned completions_before;
    int unsigned flr_before;
    string what;

    what = "hot reset of a port whose tracker is full";
    env.program_default();
    wait_credits();
    peers_reading = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          peer_reads(source);
        join_none
      end
    end

    // the answers start once the first reads have waited their latency
    wait_cycles(STREAM_CYCLES);
    start = env.cycle;
    full_cycle = -1;
    most = 0;
    while (env.cycle - start < FULL_LIMIT) begin
      env.mgmt.trk_count(X, count, resp);
      allocated = count[TRK_ALLOCATED_LSB+:9];
      if (allocated > most) begin
        most = allocated;
      end
      if (allocated == TRACKER_ENTRIES) begin
        full_cycle = env.cycle;
        break;
      end
    end
    if (full_cycle < 0) begin
      kntb_error($sformatf("%s: at most %0d tracker entries of port %0d allocated", what, most, X));
    end
    completions_before = env.rx_monitor[X].tlp_count;
    wait_cycles(100);
    $display("tracker walk: %0d entries of tracker %0d allocated at cycle %0d, %0d completions received in the next 100 cycles",
             most, X, full_cycle, env.rx_monitor[X].tlp_count - completions_before);

    peers_reading = 1'b0;
    flr_before = env.controller[X].flr_done_count;
    contain(X, EVENT_HOT_RESET);
    measure_containment(X, EVENT_HOT_RESET, flr_before, what);
    $display("tracker walk: containment figure %0d cycles (limit %0d)", figure[X], CONTAINMENT_CYCLES);
    wait_hosts_idle();
    expect_fenced(X, what);
  endtask
endclass

// tracker 3 full of reads from the three peers and trackers 0 and 1 holding up to 256 reads of host 3, with 64-byte
// completions arriving at every tracker; host 3 then withholds its credits until it is blocked and takes an FLR just
// after its block purge was granted, so the fence walks of the trackers follow their block walks
class kntb_test_contain_block_fence_trackers extends kntb_test_containment;
  localparam int X = 3;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned SHORT_BYTES = 64;
  localparam int unsigned PEER_OUTSTANDING = 120;
  localparam int unsigned PEER_SIDE_READS = 16;
  localparam int unsigned X_READS_AT_FIRST = 192;
  localparam int unsigned X_READS = 256;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned STREAM_CYCLES = 3000;
  localparam int unsigned FULL_LIMIT = 20000;
  localparam int unsigned STALL_THRESHOLD = 1024;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned BLOCK_LIMIT = 20000;
  localparam int BLOCKED_BIT = 1;
  // settle time and request cycle of the sequencer, and the two cycles in which the pins reach it
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned PIN_CYCLES = 2;

  bit peers_reading;
  bit peers_writing;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 100000;
  endfunction

  // every host answers in 64-byte pieces, and the peers late enough that the reads of host 3 are still open at its
  // event
  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == X) begin
        env.host[p].set_latency(1500, 2500);
      end else begin
        env.host[p].set_latency(4000, 5000);
      end
      env.host[p].cpl_piece_max = SHORT_BYTES;
      env.host[p].split_percent = 100;
      env.host[p].cpl_interleave_window = 16;
      env.host[p].cpl_queue_limit = 4;
    end
  endfunction

  // reads toward host 3 that keep its tracker full, and a few reads between the peers so that completions reach
  // their own trackers as well
  task automatic peer_reads(int source);
    kntb_read entry;
    int n;
    n = 0;
    while (peers_reading) begin
      throttle(source, 8);
      if (env.host[source].outstanding_reads() >= PEER_OUTSTANDING) begin
        wait_cycles(1);
        continue;
      end
      if (n % 8 == 3 && env.host[source].outstanding_reads() < PEER_OUTSTANDING - PEER_SIDE_READS) begin
        tracked_read(source, BAR_2, env.bar2_offset((source + 1) % X, READ_BYTES * (n % 512)), READ_BYTES, entry);
      end else begin
        tracked_read(source, BAR_2, env.bar2_offset(X, READ_BYTES * (n % 512)), READ_BYTES, entry);
      end
      n++;
    end
  endtask

  // posted writes toward host 3, whose stall score they raise once it withholds its credits
  task automatic peer_writes(int source);
    byte unsigned data[$];
    int n;
    n = 0;
    while (peers_writing) begin
      throttle(source, 8);
      random_bytes(SHORT_BYTES, data);
      void'(env.host[source].write(BAR_2, env.bar2_offset(X, 'h40000 + SHORT_BYTES * (n % 1024)), data));
      n++;
      wait_cycles(4);
    end
  endtask

  // 192 reads of host 3 toward host 0 and the rest toward host 1
  task automatic x_reads();
    kntb_read entry;
    int n;
    n = 0;
    while (n < X_READS) begin
      throttle(X, 8);
      if (!env.host[X].tag_available()) begin
        wait_cycles(1);
        continue;
      end
      tracked_read(X, BAR_2, env.bar2_offset((n < X_READS_AT_FIRST) ? 0 : 1, 'h80000 + SHORT_BYTES * n), SHORT_BYTES,
                   entry);
      entry.status_free = 1'b1;
      n++;
    end
  endtask

  virtual task body();
    logic [31:0] count;
    logic [31:0] status;
    logic [1:0] resp;
    longint start;
    longint full_cycle;
    longint issued_cycle;
    longint returned_cycle;
    longint previous_issue;
    longint pin_cycle;
    int unsigned allocated[NUM_PORTS];
    int unsigned most;
    int unsigned flr_before;
    string what;

    what = "FLR of a blocked port with full trackers just after its block purge was granted";
    env.program_default();
    for (int d = 0; d < NUM_PORTS; d++) begin
      env.mgmt.stall_threshold(d, (d == X) ? STALL_THRESHOLD : STALL_NEVER);
    end
    wait_credits();

    // tracker 3 fills with the reads of the peers
    peers_reading = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          peer_reads(source);
        join_none
      end
    end
    wait_cycles(STREAM_CYCLES);
    start = env.cycle;
    full_cycle = -1;
    most = 0;
    while (env.cycle - start < FULL_LIMIT) begin
      env.mgmt.trk_count(X, count, resp);
      allocated[X] = count[TRK_ALLOCATED_LSB+:9];
      if (allocated[X] > most) begin
        most = allocated[X];
      end
      if (allocated[X] == TRACKER_ENTRIES) begin
        full_cycle = env.cycle;
        break;
      end
    end
    if (full_cycle < 0) begin
      kntb_error($sformatf("%s: at most %0d tracker entries of port %0d allocated", what, most, X));
      return;
    end

    // host 3 withholds every credit and reads from hosts 0 and 1 while the peers write toward it
    for (int i = 0; i < toward[X].size(); i++) begin
      toward[X][i].status_free = 1'b1;
    end
    unavailable[X] = 1'b1;
    env.model.port_may_block(X);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].withhold[c] = 1'b1;
    end
    fork
      x_reads();
    join_none
    peers_writing = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          peer_writes(source);
        join_none
      end
    end

    // polled back to back, so that the event follows the grant of the block purge
    previous_issue = env.cycle;
    issued_cycle = env.cycle;
    returned_cycle = -1;
    start = env.cycle;
    env.mgmt.valid_delay_max = 0;
    env.mgmt.ready_percent = 100;
    while (env.cycle - start < BLOCK_LIMIT) begin
      issued_cycle = env.cycle;
      env.mgmt.contain_status(X, status);
      if (status[BLOCKED_BIT] === 1'b1) begin
        returned_cycle = env.cycle;
        break;
      end
      previous_issue = issued_cycle;
    end
    env.mgmt.valid_delay_max = 3;
    env.mgmt.ready_percent = 70;
    if (returned_cycle < 0) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, X, BLOCK_LIMIT));
      return;
    end
    pin_cycle = returned_cycle - 1 + SETTLE_CYCLES + 1 + 1 - PIN_CYCLES;
    while (env.cycle < pin_cycle - 1) begin
      wait_cycles(1);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.trk_count(p, count, resp);
      allocated[p] = count[TRK_ALLOCATED_LSB+:9];
    end
    $display("walk join: block seen at cycle %0d (read issued at %0d), event at cycle %0d, %0d reads of host %0d open",
             returned_cycle, issued_cycle, env.cycle + 1, env.host[X].outstanding_reads(), X);
    $display("walk join: tracker entries allocated %0d %0d %0d %0d", allocated[0], allocated[1], allocated[2],
             allocated[3]);

    peers_reading = 1'b0;
    flr_before = env.controller[X].flr_done_count;
    contain(X, EVENT_FLR);
    measure_containment(X, EVENT_FLR, flr_before, what);
    $display("walk join: containment figure %0d cycles (limit %0d)", figure[X], CONTAINMENT_CYCLES);

    // every host takes its traffic again
    peers_writing = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].withhold[c] = 1'b0;
    end
    wait_hosts_idle();
    expect_fenced(X, what);
    skip_memory = '{default: 1'b1};
  endtask
endclass
