// host 1 never answers 48 short reads of host 2 and 16 of host 3, and port 1 has the shortest completion timeout.
// Host 2 holds 4 completion headers and returns none, so 44 of its timeout CAs wait in the bridge. Each read of
// host 3 must still end in one CA within the timeout and one tracker pass, and the reads that hosts 0 and 3 keep
// sending to host 1, which it answers, must go on completing with data meanwhile. Host 2 then returns its credits and
// gets one CA for each of its reads
class kntb_test_withheld_timeout_cas extends kntb_test;
  localparam int COMPLETER = 1;
  localparam int WITHHOLDER = 2;
  localparam int REQUESTER = 3;
  localparam int OTHER = 0;
  localparam int unsigned SHORTEST_TIMEOUT = 28750;
  // one pass over the tracker, and as much again for the link work ahead of the CA and its way to host 3
  localparam int unsigned TIMEOUT_SLACK = 512;
  localparam int unsigned WITHHOLDER_CPL_HEADERS = 4;
  localparam int unsigned WITHHOLDER_READS = 48;
  localparam int unsigned REQUESTER_READS = 16;
  localparam int unsigned MAX_READ_DWS = 8;
  localparam int unsigned REQUESTER_DELAY = 100;
  localparam longint unsigned WITHHOLDER_OFFSET = 'h1000;
  localparam longint unsigned REQUESTER_OFFSET = 'h2000;
  localparam longint unsigned ORDINARY_OFFSET = 'h8000;
  localparam longint unsigned READ_STRIDE = 'h40;

  // ordinary reads, answered by host 1 within 200 cycles
  localparam int unsigned ORDINARY_GAP = 40;
  localparam int unsigned ORDINARY_BYTES = 64;
  localparam int unsigned ORDINARY_LIMIT = 2000;
  localparam int unsigned ORDINARY_AFTER = 2000;

  kntb_read withheld_reads[$];
  kntb_read requester_reads[$];
  kntb_read ordinary_reads[$];
  bit reading;

  function new();
    super.new();
    watchdog_cycles = 250000;
  endfunction

  virtual function void configure();
    env.controller[WITHHOLDER].tx_hdr_capacity[CLS_CPL] = WITHHOLDER_CPL_HEADERS;
  endfunction

  // short reads that host 1 takes and never answers
  task automatic lost_reads(int source, longint unsigned base, int unsigned count, ref kntb_read entries[$]);
    kntb_read entry;
    int destination;
    longint unsigned offset;
    longint unsigned addr;
    for (int n = 0; n < count; n++) begin
      offset = env.bar2_offset(COMPLETER, base + READ_STRIDE * n);
      translate(source, BAR_2, offset, destination, addr);
      env.host[COMPLETER].ignore_addr[addr] = 1'b1;
      read(source, BAR_2, offset, 4 * $urandom_range(MAX_READ_DWS, 1), entry);
      entry.expect_status = CPL_CA;
      entries.push_back(entry);
    end
  endtask

  task automatic keep_reading(int source, kntb_bar_e bar);
    kntb_read entry;
    byte unsigned expected[$];
    int destination;
    longint unsigned offset;
    longint unsigned addr;
    int n;
    n = 0;
    while (reading) begin
      throttle(source, 4);
      if (bar == BAR_2) begin
        offset = env.bar2_offset(COMPLETER, ORDINARY_OFFSET + ORDINARY_BYTES * (n % 64));
      end else begin
        offset = env.bar4_offset(env.bar4_segment_to(source, COMPLETER, 0), ORDINARY_BYTES * (n % 64));
      end
      translate(source, bar, offset, destination, addr);
      read(source, bar, offset, ORDINARY_BYTES, entry);
      fill_bytes(COMPLETER, addr, ORDINARY_BYTES, expected);
      entry.check_data = 1'b1;
      entry.expect_data = expected;
      ordinary_reads.push_back(entry);
      n++;
      wait_cycles(ORDINARY_GAP);
    end
  endtask

  virtual task body();
    string what;
    longint deadline;
    longint return_cycle;
    longint figure;
    longint earliest;
    longint worst;
    longint withheld_last;
    longint ordinary_worst;
    longint host_worst[NUM_PORTS];
    int unsigned late;
    int unsigned withheld_early;

    what = $sformatf("completion timeouts at port %0d while host %0d withholds completion credits", COMPLETER,
                     WITHHOLDER);
    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORTEST_TIMEOUT);
    env.mgmt.stall_threshold(WITHHOLDER, 'hFFFF);
    wait_credits();

    // ordinary reads of hosts 0 and 3 throughout
    reading = 1'b1;
    fork
      keep_reading(OTHER, BAR_2);
      keep_reading(REQUESTER, BAR_4);
    join_none

    // reads that time out, host 2's first
    env.controller[WITHHOLDER].withhold[CLS_CPL] = 1'b1;
    lost_reads(WITHHOLDER, WITHHOLDER_OFFSET, WITHHOLDER_READS, withheld_reads);
    wait_cycles(REQUESTER_DELAY);
    lost_reads(REQUESTER, REQUESTER_OFFSET, REQUESTER_READS, requester_reads);

    // every read of host 3 ends within the timeout limit
    deadline = 0;
    foreach (requester_reads[i]) begin
      while (requester_reads[i].request.start_cycle <= 0) begin
        wait_cycles(1);
      end
      if (requester_reads[i].request.start_cycle + SHORTEST_TIMEOUT + TIMEOUT_SLACK > deadline) begin
        deadline = requester_reads[i].request.start_cycle + SHORTEST_TIMEOUT + TIMEOUT_SLACK;
      end
    end
    while (env.cycle <= deadline) begin
      wait_cycles(1);
    end
    late = 0;
    foreach (requester_reads[i]) begin
      if (!requester_reads[i].done) begin
        late++;
      end
    end
    withheld_early = 0;
    foreach (withheld_reads[i]) begin
      if (withheld_reads[i].done) begin
        withheld_early++;
      end
    end

    // host 2 takes its CAs again
    wait_cycles(ORDINARY_AFTER);
    reading = 1'b0;
    return_cycle = env.cycle;
    env.controller[WITHHOLDER].withhold[CLS_CPL] = 1'b0;
    foreach (withheld_reads[i]) begin
      wait_read(withheld_reads[i], CONTAINMENT_CYCLES);
    end
    foreach (requester_reads[i]) begin
      wait_read(requester_reads[i], 2 * SHORTEST_TIMEOUT);
    end
    foreach (ordinary_reads[i]) begin
      wait_read(ordinary_reads[i], ORDINARY_LIMIT);
    end
    wait_cycles(200);

    earliest = -1;
    worst = 0;
    foreach (requester_reads[i]) begin
      if (!requester_reads[i].done) begin
        continue;
      end
      figure = requester_reads[i].done_cycle - requester_reads[i].request.start_cycle;
      if (earliest < 0 || figure < earliest) begin
        earliest = figure;
      end
      if (figure > worst) begin
        worst = figure;
      end
      if (requester_reads[i].status != CPL_CA || requester_reads[i].completions != 1) begin
        kntb_error($sformatf("%s: read of host %0d (%0d bytes at %h, tag %0d) ended with %s after %0d completions",
                             what, REQUESTER, requester_reads[i].size, requester_reads[i].addr,
                             requester_reads[i].tag, requester_reads[i].status.name(),
                             requester_reads[i].completions));
      end
    end
    withheld_last = 0;
    foreach (withheld_reads[i]) begin
      if (!withheld_reads[i].done) begin
        continue;
      end
      if (withheld_reads[i].status != CPL_CA || withheld_reads[i].completions != 1) begin
        kntb_error($sformatf("%s: read of host %0d (%0d bytes at %h, tag %0d) ended with %s after %0d completions",
                             what, WITHHOLDER, withheld_reads[i].size, withheld_reads[i].addr,
                             withheld_reads[i].tag, withheld_reads[i].status.name(),
                             withheld_reads[i].completions));
      end
      if (withheld_reads[i].done_cycle - return_cycle > withheld_last) begin
        withheld_last = withheld_reads[i].done_cycle - return_cycle;
      end
    end
    ordinary_worst = 0;
    host_worst = '{default: 0};
    foreach (ordinary_reads[i]) begin
      if (!ordinary_reads[i].done) begin
        continue;
      end
      expect_read(ordinary_reads[i], CPL_SC, {what, ", read that host 1 answers"});
      figure = ordinary_reads[i].done_cycle - ordinary_reads[i].request.start_cycle;
      if (figure > ordinary_worst) begin
        ordinary_worst = figure;
      end
      if (figure > host_worst[ordinary_reads[i].port]) begin
        host_worst[ordinary_reads[i].port] = figure;
      end
    end

    // figures against their limits
    $display("%s", {$sformatf("%s: host %0d's %0d CAs came %0d to %0d cycles after their reads arrived, ", what,
                              REQUESTER, REQUESTER_READS, earliest, worst),
                    $sformatf("%0d of them late, host %0d had %0d of its %0d CAs before it returned its credits ",
                              late, WITHHOLDER, withheld_early, WITHHOLDER_READS),
                    $sformatf("and the last %0d cycles after, %0d ordinary reads took at most %0d cycles from ",
                              withheld_last, ordinary_reads.size(), host_worst[OTHER]),
                    $sformatf("host %0d and %0d from host %0d (limit %0d)", OTHER, host_worst[REQUESTER], REQUESTER,
                              ORDINARY_LIMIT)});
    $display("worst timeout figure of host %0d: %0d cycles after arrival (limit %0d)", REQUESTER, worst,
             SHORTEST_TIMEOUT + TIMEOUT_SLACK);
    if (late != 0) begin
      kntb_error($sformatf("%s: %0d reads of host %0d not ended within %0d cycles of their arrival", what, late,
                           REQUESTER, SHORTEST_TIMEOUT + TIMEOUT_SLACK));
    end
    if (withheld_last > CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: host %0d's last CA came %0d cycles after it returned its credits", what, WITHHOLDER,
                           withheld_last));
    end
    if (ordinary_reads.size() == 0) begin
      kntb_error($sformatf("%s: no read that host %0d answers was sent", what, COMPLETER));
    end
    if (ordinary_worst > ORDINARY_LIMIT) begin
      kntb_error($sformatf("%s: a read that host %0d answers took %0d cycles, above %0d", what, COMPLETER,
                           ordinary_worst, ORDINARY_LIMIT));
    end
    wait_hosts_idle();
  endtask
endclass
