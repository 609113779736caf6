// tracker entries of a contained requester stay in quarantine only until the bytes they expected have arrived
class kntb_test_quarantine_answered extends kntb_test;
  localparam int REQUESTER = 3;
  localparam int COMPLETER = 2;
  localparam int unsigned READS = 40;
  localparam int unsigned MAX_READ_DWS = 128;
  localparam int unsigned EVENT_ALLOCATED = 34;
  localparam int unsigned POOL_CELLS = 172;
  localparam int unsigned ALLOCATED_WAIT = 20000;
  // a late completion is matched and dropped like any other, and the tracker answers a lookup two cycles after it
  // takes it; the bound adds one pass over the tracker (256 cycles) for the lookups queued ahead
  localparam int unsigned LEAVE_CYCLES = 256;

  function new();
    super.new();
    watchdog_cycles = 60000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    env.host[COMPLETER].set_latency(300, 1500);
    env.host[COMPLETER].split_percent = 50;
  endfunction

  task automatic read_count(int port, output int unsigned allocated, output int unsigned quarantined);
    logic [31:0] count;
    logic [1:0] resp;
    env.mgmt.trk_count(port, count, resp);
    if (resp != kntb_mgmt::RESP_OKAY) begin
      kntb_error($sformatf("TRK_COUNT of port %0d could not be read (response %0d)", port, resp));
    end
    allocated = count[TRK_ALLOCATED_LSB+:9];
    quarantined = count[TRK_QUARANTINE_LSB+:9];
  endtask

  virtual task body();
    kntb_read entry;
    longint unsigned offset;
    longint start;
    longint purge_done;
    longint answered;
    int unsigned size;
    int unsigned allocated;
    int unsigned quarantined;
    int unsigned peak;

    env.program_default();
    env.mgmt.split_pool(COMPLETER, POOL_CELLS);
    wait_credits();

    for (int n = 0; n < READS; n++) begin
      size = 4 * $urandom_range(MAX_READ_DWS, 1);
      offset = env.bar2_offset(COMPLETER, longint'(n) * PAGE_BYTES + 4 * $urandom_range((PAGE_BYTES - size) / 4));
      read(REQUESTER, BAR_2, offset, size, entry);
    end

    // the flr comes once the tracker of the completer holds the report's 34 entries
    start = env.cycle;
    peak = 0;
    do begin
      read_count(COMPLETER, allocated, quarantined);
      peak = (allocated > peak) ? allocated : peak;
    end while (allocated < EVENT_ALLOCATED && env.cycle - start < ALLOCATED_WAIT);
    if (allocated < EVENT_ALLOCATED) begin
      kntb_error($sformatf("tracker %0d never held %0d entries of host %0d's reads (at most %0d)", COMPLETER,
                           EVENT_ALLOCATED, REQUESTER, peak));
    end
    $display("flr of port %0d at cycle %0d with %0d entries of tracker %0d allocated", REQUESTER, env.cycle, allocated,
             COMPLETER);
    env.port_event(REQUESTER, EVENT_FLR);

    // host 2 answers every byte it was asked for
    env.wait_purge_done(REQUESTER, 4 * CONTAINMENT_CYCLES, purge_done);
    if (purge_done < 0) begin
      kntb_error($sformatf("port %0d never reported its purge done", REQUESTER));
    end
    start = env.cycle;
    while ((env.host[COMPLETER].jobs.size() != 0 || env.controller[COMPLETER].pending_count() != 0) &&
           env.cycle - start < ALLOCATED_WAIT) begin
      wait_cycles(1);
    end
    answered = env.cycle;
    if (env.host[COMPLETER].jobs.size() != 0 || env.controller[COMPLETER].pending_count() != 0) begin
      kntb_error($sformatf("host %0d did not send all its answers within %0d cycles", COMPLETER, ALLOCATED_WAIT));
    end
    $display("purge of port %0d done at cycle %0d, last answer of host %0d at cycle %0d", REQUESTER, purge_done,
             COMPLETER, answered);

    do begin
      read_count(COMPLETER, allocated, quarantined);
    end while ((allocated != 0 || quarantined != 0) && env.cycle - answered < LEAVE_CYCLES);
    $display("tracker %0d: %0d allocated and %0d in quarantine %0d cycles after the last answer", COMPLETER,
             allocated, quarantined, env.cycle - answered);
    if (allocated != 0 || quarantined != 0) begin
      kntb_error($sformatf("tracker %0d holds %0d allocated and %0d quarantined entries %0d cycles after every byte was answered, expected none",
                           COMPLETER, allocated, quarantined, env.cycle - answered));
    end
  endtask
endclass

// quarantine left by repeated resets of one requester must not take the entries another source has reserved
class kntb_test_quarantine_reserve extends kntb_test_quarantine_answered;
  localparam int RESET_HOST = 1;
  localparam int OTHER = 3;
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned ROUND_READS = 60;
  localparam int unsigned ROUND_READ_BYTES = 512;
  localparam int unsigned ROUND_CYCLES = 1500;
  localparam int unsigned OTHER_READS = 32;
  localparam int unsigned OTHER_LATENCY = 3000;
  // the 32 reads are within the 32 entries that host 3 has reserved, so none waits for an answer or a sweep, and
  // the bound is half the answer latency, so that no read can have used an entry that an answer freed
  localparam longint ISSUE_CYCLES = 1500;

  function new();
    super.new();
    watchdog_cycles = 120000;
  endfunction

  virtual function void configure();
    super.configure();
    env.host[COMPLETER].set_latency(200, 2500);
    env.host[COMPLETER].record_reads = 1'b1;
    env.log_rx[OTHER] = 1'b1;
  endfunction

  // host 3's single-dw reads must all leave port 2 within the bound of the first one's arrival
  task automatic other_reads(string what);
    kntb_read entries[$];
    kntb_read entry;
    longint unsigned offset;
    longint unsigned low;
    longint unsigned high;
    longint first_arrival;
    longint last_leave;
    int destination;
    int unsigned reads_before;
    int unsigned rx_before;
    int unsigned left;

    env.host[COMPLETER].set_latency(OTHER_LATENCY, OTHER_LATENCY);
    reads_before = env.host[COMPLETER].read_log.size();
    rx_before = env.rx_log[OTHER].size();
    offset = env.bar2_offset(COMPLETER, 0);
    translate(OTHER, BAR_2, offset, destination, low);
    high = low + OTHER_READS * 64;
    for (int n = 0; n < OTHER_READS; n++) begin
      read(OTHER, BAR_2, offset + 64 * n, 4, entry);
      entries.push_back(entry);
    end
    wait_cycles(ISSUE_CYCLES + 256);

    first_arrival = -1;
    for (int i = rx_before; i < env.rx_log[OTHER].size(); i++) begin
      if (env.rx_log[OTHER][i].hdr.tlp_type == TLP_MRD) begin
        first_arrival = env.rx_log[OTHER][i].cycle;
        break;
      end
    end
    left = 0;
    last_leave = -1;
    for (int i = reads_before; i < env.host[COMPLETER].read_log.size(); i++) begin
      if (env.host[COMPLETER].read_log[i].hdr.addr >= low && env.host[COMPLETER].read_log[i].hdr.addr < high &&
          env.host[COMPLETER].read_log[i].start_cycle <= first_arrival + ISSUE_CYCLES) begin
        left++;
        last_leave = env.host[COMPLETER].read_log[i].start_cycle;
      end
    end
    $display("%s: %0d of host %0d's %0d reads left port %0d within %0d cycles of the first one's arrival at cycle %0d, the last at cycle %0d",
             what, left, OTHER, OTHER_READS, COMPLETER, ISSUE_CYCLES, first_arrival, last_leave);
    if (first_arrival < 0 || left != OTHER_READS) begin
      kntb_error($sformatf("%s: %0d of host %0d's %0d single-dw reads left port %0d within %0d cycles, expected all",
                           what, left, OTHER, OTHER_READS, COMPLETER, ISSUE_CYCLES));
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 4 * OTHER_LATENCY);
      expect_read(entries[i], CPL_SC, what);
    end
  endtask

  virtual task body();
    kntb_read entry;
    longint unsigned offset;
    longint start;
    longint purge_done;
    int unsigned allocated;
    int unsigned quarantined;

    env.program_default();
    env.mgmt.split_pool(COMPLETER, POOL_CELLS);
    wait_credits();

    // the same reads on an empty tracker
    other_reads("reads on an idle bridge");
    env.host[COMPLETER].set_latency(200, 2500);

    for (int round = 0; round < ROUNDS; round++) begin
      start = env.cycle;
      for (int n = 0; n < ROUND_READS; n++) begin
        offset = env.bar2_offset(COMPLETER, longint'(n % 16) * PAGE_BYTES + ROUND_READ_BYTES * (n / 16));
        read(RESET_HOST, BAR_2, offset, ROUND_READ_BYTES, entry);
        entry.status_free = 1'b1;
      end
      while (env.cycle - start < ROUND_CYCLES) begin
        wait_cycles(1);
      end
      read_count(COMPLETER, allocated, quarantined);
      $display("round %0d: flr of port %0d at cycle %0d, tracker %0d holds %0d allocated and %0d in quarantine",
               round, RESET_HOST, env.cycle, COMPLETER, allocated, quarantined);
      env.port_event(RESET_HOST, EVENT_FLR);
      env.wait_purge_done(RESET_HOST, 4 * CONTAINMENT_CYCLES, purge_done);
      if (purge_done < 0) begin
        kntb_error($sformatf("round %0d: port %0d never reported its purge done", round, RESET_HOST));
        return;
      end
      env.release_port(RESET_HOST);
      wait_cycles(kntb_env::FIRST_CREDIT_LIMIT);
    end

    // every read of host 1 is answered before host 3 starts
    start = env.cycle;
    while ((env.host[COMPLETER].jobs.size() != 0 || env.controller[COMPLETER].pending_count() != 0) &&
           env.cycle - start < ALLOCATED_WAIT) begin
      wait_cycles(1);
    end
    wait_cycles(LEAVE_CYCLES);
    read_count(COMPLETER, allocated, quarantined);
    $display("after %0d resets of port %0d, tracker %0d holds %0d allocated and %0d in quarantine at cycle %0d",
             ROUNDS, RESET_HOST, COMPLETER, allocated, quarantined, env.cycle);
    other_reads("reads after the resets");
  endtask
endclass
