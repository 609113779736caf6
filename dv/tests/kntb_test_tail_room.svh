// completions toward requesters with a 128-byte boundary from a completer that cuts on 64 bytes, answered by the
// test so that the bridge holds many tails at once while other hosts keep reading from the same completer
class kntb_test_tail_room_base extends kntb_test_tail_store_base;
  localparam int unsigned SHORT_TIMEOUT = 28750;
  localparam int unsigned STOP_LIMIT = 5000;
  localparam int unsigned WATCH_STEP = 100;
  localparam longint unsigned BACKGROUND_REGION = 'h40000;
  localparam int unsigned BACKGROUND_READS = 16;
  localparam int unsigned QUIET_CYCLES = 1000;

  kntb_read background[$];
  bit background_running;
  bit watching;
  logic [NUM_PORTS-1:0] watched;
  logic [NUM_PORTS-1:0] stopped;
  longint unsigned most_quiet[NUM_PORTS];

  function new();
    super.new();
    watchdog_cycles = 300000;
    idle_limit = 2 * SHORT_TIMEOUT;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.rcb_128 = 1'b1;
    env.set_port_cfg(REQUESTER, cfg);
  endfunction

  // a read of the completer's fill from any host, checked byte by byte
  task automatic fill_read_from(int source, longint unsigned offset, int unsigned size, output kntb_read entry);
    byte unsigned expected[$];
    int destination;
    longint unsigned addr;
    translate(source, BAR_2, env.bar2_offset(COMPLETER, offset), destination, addr);
    read(source, BAR_2, env.bar2_offset(COMPLETER, offset), size, entry);
    fill_bytes(COMPLETER, addr, size, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  // the completer's own model answers these in pieces on its 64-byte boundary
  task automatic background_reads(int source);
    kntb_read entry;
    longint unsigned offset;
    int unsigned size;
    while (background_running) begin
      throttle(source, 4);
      while (env.host[source].outstanding_reads() >= BACKGROUND_READS) begin
        wait_cycles(1);
      end
      size = $urandom_range(MAX_READ_BYTES, 1);
      offset = BACKGROUND_REGION + longint'($urandom_range(15)) * PAGE_BYTES + $urandom_range(PAGE_BYTES - size);
      fill_read_from(source, offset, fit_dws(offset, size, MAX_READ_BYTES), entry);
      background.push_back(entry);
    end
  endtask

  function void start_background(logic [NUM_PORTS-1:0] sources);
    background_running = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sources[p]) begin
        fork
          automatic int source = p;
          background_reads(source);
        join_none
      end
    end
  endfunction

  // a host with reads outstanding must receive a completion at least every STOP_LIMIT cycles
  task automatic watch_progress();
    longint unsigned last_count[NUM_PORTS];
    longint last_cycle[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_count[p] = env.host[p].completions_received;
      last_cycle[p] = env.cycle;
      most_quiet[p] = 0;
    end
    stopped = '0;
    while (watching) begin
      wait_cycles(WATCH_STEP);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!watched[p]) begin
          continue;
        end
        if (env.host[p].completions_received != last_count[p] || env.host[p].outstanding_reads() == 0) begin
          last_count[p] = env.host[p].completions_received;
          last_cycle[p] = env.cycle;
        end
        if (env.cycle - last_cycle[p] > most_quiet[p]) begin
          most_quiet[p] = env.cycle - last_cycle[p];
        end
        if (env.cycle - last_cycle[p] > STOP_LIMIT && !stopped[p]) begin
          stopped[p] = 1'b1;
          kntb_error($sformatf("completions toward host %0d stopped at cycle %0d with %0d reads outstanding", p,
                               last_cycle[p], env.host[p].outstanding_reads()));

          // the timeouts that end these reads are counted by wait_reads, not once per completion
          foreach (env.host[p].outstanding[tag]) begin
            env.host[p].outstanding[tag].status_free = 1'b1;
          end
        end
      end
    end
  endtask

  function void start_watch(logic [NUM_PORTS-1:0] ports);
    watched = ports;
    watching = 1'b1;
    fork
      watch_progress();
    join_none
  endfunction

  // waits for the completer's controller to take up its queue; 0 if it made no progress for STOP_LIMIT cycles
  task automatic pace_limited(int unsigned depth, output bit moving);
    int unsigned previous;
    longint unsigned still;
    still = 0;
    moving = 1'b1;
    while (env.controller[COMPLETER].pending_count() > depth) begin
      previous = env.controller[COMPLETER].pending_count();
      wait_cycles(1);
      still = (env.controller[COMPLETER].pending_count() < previous) ? 0 : still + 1;
      if (still > STOP_LIMIT) begin
        moving = 1'b0;
        return;
      end
    end
  endtask

  // reads that reach the completer until count have come or none has come for QUIET_CYCLES, because a bridge
  // may hold back reads that can leave a tail
  task automatic gather_reads(int unsigned count, ref kntb_tail_job jobs[$]);
    longint last;
    last = env.cycle;
    while (jobs.size() < count && env.cycle - last < QUIET_CYCLES) begin
      while (env.host[COMPLETER].ignored_reads.size() > 0) begin
        kntb_tail_job job;
        job = new(env.host[COMPLETER].ignored_reads.pop_front());
        jobs.push_back(job);
        last = env.cycle;
      end
      wait_cycles(1);
    end
  endtask

  static function int unsigned started(kntb_tlp tlps[$]);
    int unsigned count;
    count = 0;
    foreach (tlps[i]) begin
      if (tlps[i].start_cycle > 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // every read by one deadline, so that a hang costs one wait and not one per read
  task automatic wait_reads(kntb_read entries[$], longint unsigned limit, string what);
    longint deadline;
    int unsigned late;
    int unsigned failed;
    deadline = env.cycle + limit;
    late = 0;
    failed = 0;
    foreach (entries[i]) begin
      while (!entries[i].done && env.cycle < deadline) begin
        wait_cycles(1);
      end
      if (!entries[i].done) begin
        late++;
        if (late <= 4) begin
          $display("%s: read of host %0d at %h (%0d bytes, tag %0d) not completed, %0d bytes due", what,
                   entries[i].port, entries[i].addr, entries[i].size, entries[i].tag, entries[i].remaining);
        end
        entries[i].status_free = 1'b1;
      end else if (entries[i].status != CPL_SC) begin
        failed++;
        if (failed <= 4) begin
          $display("%s: read of host %0d at %h (%0d bytes, tag %0d) ended with %s after %0d cycles", what,
                   entries[i].port, entries[i].addr, entries[i].size, entries[i].tag, entries[i].status.name(),
                   entries[i].done_cycle - entries[i].issue_cycle);
        end
      end
    end
    if (late + failed != 0) begin
      kntb_error($sformatf("%s: %0d of %0d reads not completed within %0d cycles, %0d ended in an error status",
                           what, late, entries.size(), limit, failed));
    end
  endtask

  task automatic stop_background();
    background_running = 1'b0;
    wait_reads(background, 4 * STOP_LIMIT, "read of another host from the completer");
  endtask
endclass

// 120 reads of 512 bytes, more than the tail cap of 109 at the reset values lets reach the completer, each
// answered first with 448 bytes, which leaves a 64-byte tail, and only then with the last 64 bytes of every read;
// hosts 2 and 3 keep reading from the same completer all the while
class kntb_test_tail_room_hold extends kntb_test_tail_room_base;
  localparam int unsigned HELD_READS = 120;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned FIRST_BYTES = 448;
  localparam longint unsigned READ_REGION = 'h8000;

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    kntb_tail_job jobs[$];
    kntb_tlp firsts[$];
    kntb_tlp rests[$];
    longint unsigned offset;
    longint unsigned addr;
    longint first_sent;
    int destination;
    int unsigned held;
    bit moving;

    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    wait_credits();
    start_background(4'b1100);
    start_watch(4'b1101);

    // reads the test answers itself, each on its own 128-byte aligned block
    for (int n = 0; n < HELD_READS; n++) begin
      offset = READ_REGION + READ_BYTES * n;
      translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, offset), destination, addr);
      env.host[COMPLETER].ignore_addr[addr] = 1'b1;
      fill_read(offset, READ_BYTES, entry);
      entries.push_back(entry);
    end
    gather_reads(HELD_READS, jobs);
    $display("tail room: %0d of %0d reads reached the completer while it held every answer", jobs.size(), HELD_READS);

    // first answers
    moving = 1'b1;
    foreach (jobs[i]) begin
      if (moving) begin
        pace_limited(4, moving);
      end
      firsts.push_back(send_piece(jobs[i], jobs[i].current + FIRST_BYTES));
    end
    first_sent = env.cycle;
    while (moving && started(firsts) < jobs.size() && env.cycle - first_sent < STOP_LIMIT) begin
      wait_cycles(1);
    end
    $display("tail room: %0d of %0d first answers of 448 bytes taken by the bridge, %0d tails held", started(firsts),
             jobs.size(), held_tails(jobs));
    if (started(firsts) < jobs.size()) begin
      kntb_error($sformatf("the completer could send only %0d of its %0d first answers", started(firsts),
                           jobs.size()));
    end
    foreach (entries[i]) begin
      if (entries[i].data.size() != FIRST_BYTES - FIRST_BYTES % REQUESTER_RCB && entries[i].data.size() != 0) begin
        kntb_error($sformatf("read at %h: %0d bytes delivered before its last 64 bytes were sent", entries[i].addr,
                             entries[i].data.size()));
      end
    end

    // the rests, then the reads held back in the bridge, each answered in the same two completions
    foreach (jobs[i]) begin
      rests.push_back(send_piece(jobs[i], jobs[i].byte_end()));
    end
    held = jobs.size();
    while (jobs.size() < HELD_READS && env.cycle - first_sent < 2 * SHORT_TIMEOUT) begin
      gather_reads(held + 1, jobs);
      for (int i = held; i < jobs.size(); i++) begin
        firsts.push_back(send_piece(jobs[i], jobs[i].current + FIRST_BYTES));
        rests.push_back(send_piece(jobs[i], jobs[i].byte_end()));
      end
      held = jobs.size();
    end
    wait_reads(entries, 3 * STOP_LIMIT, "read answered 448 bytes first and 64 bytes last");
    $display("tail room: %0d of %0d rests taken by the bridge", started(rests), jobs.size());
    stop_background();
    watching = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (watched[p]) begin
        $display("tail room: completions toward host %0d paused for at most %0d cycles", p, most_quiet[p]);
      end
    end
  endtask
endclass

// three requesters with 128-byte boundaries keep the tracker of one completer full of reads, and the completer
// answers them in interleaved completions that each end at an odd multiple of 64 bytes, so that every read in
// flight can hold a tail
class kntb_test_tail_cap_three extends kntb_test_tail_room_base;
  localparam int unsigned READS_PER_REQUESTER = 100;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned FRESH_PERCENT = 70;
  localparam int REQUESTERS[3] = '{0, 2, 3};

  kntb_read entries[$];
  int unsigned issued[NUM_PORTS];
  int unsigned most_open;
  int unsigned most_tails;

  virtual function void configure();
    kntb_port_cfg_t cfg;
    foreach (REQUESTERS[i]) begin
      cfg = env.controller[REQUESTERS[i]].cfg;
      cfg.rcb_128 = 1'b1;
      env.set_port_cfg(REQUESTERS[i], cfg);
    end
    env.host[COMPLETER].ignore_from = '0;
  endfunction

  task automatic reads_from(int source);
    kntb_read entry;
    for (int n = 0; n < READS_PER_REQUESTER; n++) begin
      throttle(source, 8);
      fill_read_from(source, READ_BYTES * n, READ_BYTES, entry);
      entries.push_back(entry);
      issued[source]++;
    end
  endtask

  // first piece of 64, 192, 320 or 448 bytes, then pieces of 128 bytes, so every piece but the last ends at an
  // odd multiple of 64
  function kntb_tlp answer(kntb_tail_job job);
    int unsigned blocks;
    if (job.current == job.request.first_byte_addr()) begin
      blocks = kntb_controller::percent(50) ? 7 : 2 * $urandom_range(3) + 1;
      return send_piece(job, job.current + COMPLETER_RCB * blocks);
    end
    return send_piece(job, job.current + 2 * COMPLETER_RCB);
  endfunction

  function int unsigned open_tails(kntb_tail_job jobs[$]);
    int unsigned count;
    count = 0;
    foreach (jobs[i]) begin
      if (!jobs[i].finished() && jobs[i].current != jobs[i].request.first_byte_addr()) begin
        count++;
      end
    end
    return count;
  endfunction

  virtual task body();
    kntb_tail_job jobs[$];
    kntb_tail_job fresh[$];
    kntb_tail_job begun[$];
    int unsigned total;
    int unsigned answered;
    int unsigned idle;
    bit moving;
    bit draining;

    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    wait_credits();
    start_watch(4'b1101);
    total = READS_PER_REQUESTER * $size(REQUESTERS);
    foreach (REQUESTERS[i]) begin
      fork
        automatic int source = REQUESTERS[i];
        reads_from(source);
      join_none
    end

    // the completer answers whatever it holds, new reads first most of the time
    moving = 1'b1;
    answered = 0;
    idle = 0;
    draining = 1'b0;
    most_open = 0;
    most_tails = 0;
    forever begin
      while (env.host[COMPLETER].ignored_reads.size() > 0) begin
        kntb_tail_job job;
        job = new(env.host[COMPLETER].ignored_reads.pop_front());
        jobs.push_back(job);
      end
      for (int i = jobs.size() - 1; i >= 0; i--) begin
        if (jobs[i].finished()) begin
          jobs.delete(i);
          answered++;
        end
      end
      if (jobs.size() > most_open) begin
        most_open = jobs.size();
      end
      if (open_tails(jobs) > most_tails) begin
        most_tails = open_tails(jobs);
      end
      if (answered == total) begin
        break;
      end
      if (jobs.size() == 0) begin
        idle++;
        if (idle > (draining ? 2 * SHORT_TIMEOUT : STOP_LIMIT)) begin
          kntb_error($sformatf("no read reached the completer for %0d cycles, %0d of %0d answered", STOP_LIMIT,
                               answered, total));
          break;
        end
        wait_cycles(1);
        continue;
      end
      idle = 0;
      fresh.delete();
      begun.delete();
      foreach (jobs[i]) begin
        if (jobs[i].current == jobs[i].request.first_byte_addr()) begin
          fresh.push_back(jobs[i]);
        end else begin
          begun.push_back(jobs[i]);
        end
      end
      pace_limited(4, moving);
      if (!moving && !draining) begin
        kntb_error($sformatf("the completer's completions stopped with %0d reads open, %0d of them partly answered",
                             jobs.size(), begun.size()));
        draining = 1'b1;
      end

      // once stopped, the rest of every read goes in one completion, so the reads end after the timeouts
      if (draining) begin
        void'(send_piece(jobs[0], jobs[0].byte_end()));
      end else if (fresh.size() > 0 && (begun.size() == 0 || kntb_controller::percent(FRESH_PERCENT))) begin
        void'(answer(fresh[$urandom_range(fresh.size() - 1)]));
      end else begin
        void'(answer(begun[$urandom_range(begun.size() - 1)]));
      end
    end
    $display("tail cap: %0d reads issued, at most %0d open at the completer, at most %0d partly answered", entries.size(),
             most_open, most_tails);
    wait_reads(entries, 3 * STOP_LIMIT, "read of three requesters answered off their boundary");
    watching = 1'b0;
    foreach (REQUESTERS[i]) begin
      $display("tail cap: completions toward host %0d paused for at most %0d cycles", REQUESTERS[i],
               most_quiet[REQUESTERS[i]]);
    end
  endtask
endclass

// 512-byte reads at 1.5 us answered in 64-byte completions toward a requester with a 128-byte boundary
class kntb_test_read_throughput_64b_rcb extends kntb_test_read_throughput_64b;
  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    cfg = env.controller[REQUESTER].cfg;
    cfg.rcb_128 = 1'b1;
    env.set_port_cfg(REQUESTER, cfg);
  endfunction
endclass

// completers that end a completion off their own read completion boundary before the last of a sub-request. Such a
// completion is malformed: its data is dropped, the read ends in one CA after the bytes that reached the
// requester's boundary, the rest of its sub-request is dropped as unexpected, and no timeout is logged
class kntb_test_completion_off_boundary extends kntb_test_tail_store_base;
  localparam int OTHER_REQUESTER = 2;
  localparam int OTHER_COMPLETER = 3;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned SPLIT_BYTES = 1024;
  localparam int unsigned POOL_CELLS = 16;
  localparam int unsigned DROP_CYCLES = 500;
  localparam int unsigned ANSWER_LIMIT = 5000;
  localparam int NONE = -1;

  // every case reports several errors when the bridge forwards a malformed completion, so the limit lets all
  // of them run
  function new();
    super.new();
    watchdog_cycles = 100000;
    kntb_error_limit = 200;
  endfunction

  // host 3 has a 128-byte boundary and answers host 2, whose boundary is 64 bytes
  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    allow_4k_reads(REQUESTER);
    cfg = env.controller[OTHER_COMPLETER].cfg;
    cfg.rcb_128 = 1'b1;
    env.set_port_cfg(OTHER_COMPLETER, cfg);
    env.host[OTHER_COMPLETER].ignore_from = '0;
  endfunction

  // the job whose bytes hold the piece ending at end_addr
  static function kntb_tail_job job_for(kntb_tail_job jobs[$], longint unsigned end_addr);
    foreach (jobs[i]) begin
      if (jobs[i].current < end_addr && end_addr <= jobs[i].byte_end()) begin
        return jobs[i];
      end
    end
    return null;
  endfunction

  // one read from requester to completer, answered in pieces ending at the given offsets from its start; the piece
  // at index bad is the malformed one, and expect_bytes reach the requester before its CA
  task automatic run_case(string what, int requester, int completer, longint unsigned offset, int unsigned size,
                          int unsigned ends[$], int bad, bit poisoned, int unsigned sub_requests,
                          int unsigned expect_bytes, int unsigned unexpected);
    kntb_read entry;
    kntb_tail_job jobs[$];
    kntb_tail_job job;
    kntb_tlp sent;
    kntb_tlp_hdr_t bad_hdr;
    byte unsigned expected[$];
    logic [31:0] status;
    logic [31:0] words[6];
    logic [31:0] malformed;
    logic [31:0] stray;
    logic [31:0] timeouts;
    longint unsigned addr;
    longint unsigned start;
    int destination;

    env.mgmt.error_clear(completer);
    env.mgmt.error_count_clear(completer, ERR_MALFORMED);
    env.mgmt.error_count_clear(completer, ERR_UNEXPECTED);
    env.mgmt.error_count_clear(completer, ERR_TIMEOUT);

    translate(requester, BAR_2, env.bar2_offset(completer, offset), destination, addr);
    read(requester, BAR_2, env.bar2_offset(completer, offset), size, entry);
    fill_bytes(completer, addr, size, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
    entry.expect_status = (bad == NONE) ? CPL_SC : CPL_CA;
    entry.partial_ok = 1'b1;
    collect_reads(sub_requests, jobs, completer);
    start = (jobs.size() > 0) ? jobs[0].request.first_byte_addr() : 0;
    foreach (jobs[i]) begin
      if (jobs[i].request.first_byte_addr() < start) begin
        start = jobs[i].request.first_byte_addr();
      end
    end

    foreach (ends[i]) begin
      job = job_for(jobs, start + ends[i]);
      if (job == null) begin
        kntb_error($sformatf("%s: no sub-request holds the piece ending at offset %h", what, ends[i]));
        return;
      end
      sent = send_piece(job, start + ends[i], completer, i == bad && poisoned);
      if (i == bad) begin
        bad_hdr = sent.hdr;
      end
    end

    wait_read(entry, ANSWER_LIMIT);
    wait_cycles(DROP_CYCLES);
    $display("%s: read ended with %s after %0d bytes in %0d completions", what, entry.status.name(),
             entry.data.size(), entry.completions);
    expect_read(entry, (bad == NONE) ? CPL_SC : CPL_CA, what);
    if (entry.done && entry.data.size() != expect_bytes) begin
      kntb_error($sformatf("%s: %0d bytes reached the requester, expected %0d", what, entry.data.size(),
                           expect_bytes));
    end

    env.mgmt.error_count(completer, ERR_MALFORMED, malformed);
    env.mgmt.error_count(completer, ERR_UNEXPECTED, stray);
    env.mgmt.error_count(completer, ERR_TIMEOUT, timeouts);
    if (malformed != ((bad == NONE) ? 0 : 1) || stray != unexpected || timeouts != 0) begin
      kntb_error($sformatf("%s: port %0d counted %0d malformed, %0d unexpected and %0d timeouts, expected %0d, %0d and 0",
                           what, completer, malformed, stray, timeouts, (bad == NONE) ? 0 : 1, unexpected));
    end
    if (bad == NONE) begin
      return;
    end
    env.mgmt.error_status(completer, status);
    if (status[0] !== 1'b1 || status[7:4] != 4'(ERR_MALFORMED)) begin
      kntb_error($sformatf("%s: ERR_STATUS of port %0d is %h, expected ERR_MALFORMED captured", what, completer,
                           status));
      return;
    end
    env.mgmt.error_header(completer, words);
    for (int i = 0; i < 6; i++) begin
      if (words[i] != kntb_test_errors::header_word(bad_hdr, i)) begin
        kntb_error($sformatf("%s: ERR_HDR%0d of port %0d is %h, the malformed completion had %h", what, i, completer,
                             words[i], kntb_test_errors::header_word(bad_hdr, i)));
      end
    end
  endtask

  virtual task body();
    env.program_default();
    env.mgmt.split_pool(COMPLETER, POOL_CELLS);
    wait_credits();

    run_case("legal pieces ending at odd multiples of 64", REQUESTER, COMPLETER, 'h1000, READ_BYTES,
             '{'h40, 'hC0, 'h140, 'h200}, NONE, 1'b0, 1, READ_BYTES, 0);
    run_case("two completions ending inside one 64-byte block", REQUESTER, COMPLETER, 'h2000, READ_BYTES,
             '{'h50, 'h70, 'h200}, 0, 1'b0, 1, 0, 2);
    run_case("a tail of 64 bytes, then a completion ending inside the next block", REQUESTER, COMPLETER, 'h3000,
             READ_BYTES, '{'h40, 'h60, 'h200}, 1, 1'b0, 1, 0, 1);
    run_case("192 bytes, then a completion ending inside the next block", REQUESTER, COMPLETER, 'h4000, READ_BYTES,
             '{'hC0, 'hE0, 'h200}, 1, 1'b0, 1, 128, 1);
    run_case("a poisoned completion ending off the boundary", REQUESTER, COMPLETER, 'h5000, READ_BYTES,
             '{'h80, 'hA0, 'h200}, 1, 1'b1, 1, 128, 1);
    run_case("the later sub-request answered off the boundary before the earlier one", REQUESTER, COMPLETER, 'h6000,
             SPLIT_BYTES, '{'h230, 'h400, 'h40, 'hC0, 'h140, 'h200}, 0, 1'b0, 2, 512, 1);
    run_case("a 64-byte completion from a completer with a 128-byte boundary", OTHER_REQUESTER, OTHER_COMPLETER,
             'h7000, READ_BYTES, '{'h40, 'h200}, 0, 1'b0, 1, 0, 1);
  endtask
endclass
