// the block of a host that withholds credits, polled back to back so that the cycle it took effect is known to
// within one register read
class kntb_test_block_base extends kntb_test_containment;
  localparam int BLOCKED_BIT = 1;
  localparam int unsigned BLOCK_LIMIT = 20000;
  localparam int unsigned WRITE_BYTES = 256;
  localparam int unsigned STALL_NEVER = 'hFFFF;

  bit writing;
  // cycles of the last read of CONTAIN_STATUS that did not show the block and of the return of the first that did
  longint clear_issue;
  longint blocked_return;

  function new();
    super.new();
    track_memory = 1'b0;
  endfunction

  // posted writes of one host toward the host being blocked, until told to stop
  task automatic keep_writing(int source, int destination);
    byte unsigned data[$];
    int n;
    random_bytes(WRITE_BYTES, data);
    n = 0;
    while (writing) begin
      throttle(source, 8);
      if (!writing) begin
        break;
      end
      void'(env.host[source].write(BAR_2, env.bar2_offset(destination, WRITE_BYTES * (n % 64)), data));
      n++;
    end
  endtask

  task automatic start_writing(int source, int destination);
    writing = 1'b1;
    fork
      keep_writing(source, destination);
    join_none
  endtask

  // returns 0 when the host was not blocked within the limit
  task automatic wait_blocked(int port, output bit blocked);
    logic [31:0] status;
    longint start;
    longint issued;
    start = env.cycle;
    clear_issue = env.cycle;
    blocked_return = -1;
    blocked = 1'b0;
    env.mgmt.valid_delay_max = 0;
    env.mgmt.ready_percent = 100;
    while (env.cycle - start < BLOCK_LIMIT) begin
      issued = env.cycle;
      env.mgmt.contain_status(port, status);
      if (status[BLOCKED_BIT] === 1'b1) begin
        blocked_return = env.cycle;
        blocked = 1'b1;
        env.model.port_blocked(port, blocked_return);
        break;
      end
      clear_issue = issued;
    end
    env.mgmt.valid_delay_max = 3;
    env.mgmt.ready_percent = 70;
  endtask

  // the host takes its traffic again and management readmits it
  task automatic release_block(int port, string what);
    longint seen;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[port].withhold[c] = 1'b0;
    end
    env.wait_purge_done(port, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained after its block", what, port));
    end
    readmit(port);
  endtask
endclass

// host c withholds its posted and completion credits while host w writes to it, and is blocked at a stall threshold
// that moves from 64 to 300 from one round to the next. Host r keeps reading one to four DWs from c, which answers
// after 20 to 40 cycles, so reads that c has taken just before its block are answered just after it. Every read of
// r toward c must end in c's answer or one completer abort within the containment limit of the block
class kntb_test_block_read_answer extends kntb_test_block_base;
  localparam int WRITER = 0;
  localparam int COMPLETER = 2;
  localparam int REQUESTER = 3;
  localparam int unsigned FIRST_THRESHOLD = 64;
  localparam int unsigned LAST_THRESHOLD = 300;
  localparam int unsigned DEFAULT_ROUNDS = 12;
  localparam int unsigned READ_DEPTH = 16;
  localparam int unsigned WARM_CYCLES = 300;
  // the shortest completion timeout, so that a read the bridge loses ends by its timeout in a short run
  localparam int unsigned SHORT_TIMEOUT = 28750;

  int unsigned rounds;
  bit reading;

  function new();
    super.new();
    watchdog_cycles = 400000;
    rounds = DEFAULT_ROUNDS;
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  // reads and their completions start two to a beat, so that completions arrive in most cycles around the block
  virtual function void configure();
    env.host[COMPLETER].set_latency(20, 40);
    env.host[COMPLETER].split_percent = 0;
    env.host[COMPLETER].cpl_queue_limit = 8;
    env.controller[COMPLETER].two_start_percent = 100;
    env.controller[REQUESTER].two_start_percent = 100;
  endfunction

  task automatic keep_reading();
    kntb_read entry;
    longint unsigned offset;
    int unsigned size;
    int n;
    n = 0;
    while (reading) begin
      throttle(REQUESTER, READ_DEPTH);
      if (!reading) begin
        break;
      end
      offset = env.bar2_offset(COMPLETER, 'h40 * (n % 256) + $urandom_range(3));
      size = fit_dws(offset, $urandom_range(16, 1), 16);
      entry = env.host[REQUESTER].read(BAR_2, offset, size);
      if (entry == null) begin
        wait_cycles(1);
        continue;
      end
      entry.status_free = 1'b1;
      toward[COMPLETER].push_back(entry);
      n++;
    end
  endtask

  // returns 1 when every read ended in time
  task automatic block_round(int unsigned threshold, string what, output bit clean);
    bit blocked;
    longint deadline;
    int unsigned open_at_block;
    int unsigned answered;
    int unsigned aborted;
    int unsigned late;

    clean = 1'b1;
    toward[COMPLETER].delete();
    env.mgmt.stall_threshold(COMPLETER, threshold);
    reading = 1'b1;
    fork
      keep_reading();
    join_none
    wait_cycles(WARM_CYCLES);

    // c stops taking writes and completions while w writes to it
    env.controller[COMPLETER].withhold[CLS_P] = 1'b1;
    env.controller[COMPLETER].withhold[CLS_CPL] = 1'b1;
    start_writing(WRITER, COMPLETER);
    wait_blocked(COMPLETER, blocked);
    writing = 1'b0;
    reading = 1'b0;
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, COMPLETER, BLOCK_LIMIT));
      clean = 1'b0;
      return;
    end
    open_at_block = 0;
    for (int i = 0; i < toward[COMPLETER].size(); i++) begin
      if (!toward[COMPLETER][i].done || toward[COMPLETER][i].done_cycle > clear_issue) begin
        open_at_block++;
      end
    end

    // the block took effect between the two reads of CONTAIN_STATUS, and the limit is counted from the later
    deadline = blocked_return + CONTAINMENT_CYCLES;
    while (env.cycle <= deadline) begin
      wait_cycles(1);
    end
    answered = 0;
    aborted = 0;
    late = 0;
    for (int i = 0; i < toward[COMPLETER].size(); i++) begin
      if (!toward[COMPLETER][i].done) begin
        late++;
        if (late <= 4) begin
          kntb_error($sformatf({"%s: read of host %0d toward host %0d (%0d bytes at %h, tag %0d, sent at cycle %0d) ",
                                "not answered within %0d cycles of the block, seen between cycles %0d and %0d"}, what,
                               REQUESTER, COMPLETER, toward[COMPLETER][i].size, toward[COMPLETER][i].addr,
                               toward[COMPLETER][i].tag, toward[COMPLETER][i].issue_cycle, CONTAINMENT_CYCLES,
                               clear_issue, blocked_return));
        end
        continue;
      end
      if (!(toward[COMPLETER][i].status inside {CPL_SC, CPL_CA})) begin
        kntb_error($sformatf("%s: read of host %0d toward host %0d ended with %s", what, REQUESTER, COMPLETER,
                             toward[COMPLETER][i].status.name()));
      end else if (toward[COMPLETER][i].done_cycle > clear_issue) begin
        if (toward[COMPLETER][i].status == CPL_SC) begin
          answered++;
        end else begin
          aborted++;
        end
      end
    end
    $display("%s", {$sformatf("%s: block seen between cycles %0d and %0d, %0d reads of host %0d open, ", what,
                              clear_issue, blocked_return, open_at_block, REQUESTER),
                    $sformatf("%0d answered and %0d aborted after it, %0d not ended within %0d cycles", answered,
                              aborted, late, CONTAINMENT_CYCLES)});
    if (late != 0) begin
      clean = 1'b0;
    end

    // reads the bridge lost end by their timeout
    for (int i = 0; i < toward[COMPLETER].size(); i++) begin
      wait_read(toward[COMPLETER][i], 2 * SHORT_TIMEOUT);
    end
    release_block(COMPLETER, what);
    wait_hosts_idle();
    check_leaks(1'b0);
  endtask

  virtual task body();
    int unsigned threshold;
    bit clean;
    string what;

    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    wait_credits();
    env.model.port_may_block(COMPLETER);
    skip_memory[COMPLETER] = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      threshold = FIRST_THRESHOLD + (LAST_THRESHOLD - FIRST_THRESHOLD) * round / ((rounds > 1) ? rounds - 1 : 1);
      what = $sformatf("reads toward a host blocked at stall threshold %0d", threshold);
      block_round(threshold, what, clean);
      // every further round of a failing design waits a whole timeout, so the sweep ends at the first failure
      if (!clean) begin
        $display("%s: sweep stopped after round %0d of %0d", what, round, rounds);
        break;
      end
    end
    env.mgmt.stall_threshold(COMPLETER, STALL_NEVER);
  endtask
endclass

// host r (max read request 512 bytes) sends twelve reads of 512 bytes to host c (max read request 128 bytes,
// SPLIT_POOL 172), which has given the bridge non-posted credits for eight of them and withholds the rest, so four
// wait in the bridge. r then withholds every credit while host w writes to it and is blocked. c returns its
// credits once the block purge is done, the four reads leave as sixteen sub-requests, and c answers each after 100 to
// 3,000 cycles. r is released at a delay after that which moves on from one round to the next. Each of the four reads
// must reach r whole or not at all
class kntb_test_block_own_reads extends kntb_test_block_base;
  localparam int REQUESTER = 1;
  localparam int COMPLETER = 2;
  localparam int WRITER = 3;
  localparam int unsigned READS = 12;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned ISSUED_READS = 8;
  localparam int unsigned SUB_REQUESTS = 4;
  localparam int unsigned SPLIT_POOL_CELLS = 172;
  localparam int unsigned REQUESTER_THRESHOLD = 200;
  localparam int unsigned DEFAULT_ROUNDS = 8;
  localparam int unsigned ISSUE_DELAY = 1430;
  localparam int unsigned FIRST_RELEASE = 200;
  localparam int unsigned RELEASE_STEP = 400;
  localparam int unsigned ANSWER_LIMIT = 20000;
  // the sub-requests leave within a few hundred cycles of the credits, unless the bridge has dropped their reads
  localparam int unsigned SEND_LIMIT = 3000;
  localparam int unsigned SETTLE_CYCLES = 500;

  int unsigned rounds;
  int unsigned first_delay;
  int unsigned whole;
  int unsigned aborted;
  int unsigned dropped;

  function new();
    super.new();
    watchdog_cycles = 250000;
    rounds = DEFAULT_ROUNDS;
    first_delay = FIRST_RELEASE;
    whole = 0;
    aborted = 0;
    dropped = 0;
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("FIRST_DELAY=%d", first_delay));
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.max_read_request = 3'd2;
    env.set_port_cfg(REQUESTER, cfg);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    env.controller[COMPLETER].tx_hdr_capacity[CLS_NP] = ISSUED_READS * SUB_REQUESTS;
    env.host[COMPLETER].set_latency(100, 3000);
  endfunction

  // a read of r that got no completion is forgotten by its host, as one the bridge dropped
  function void forget_read(kntb_read entry);
    env.host[REQUESTER].outstanding.delete(entry.tag);
    env.host[REQUESTER].free_tags.push_back(entry.tag);
  endfunction

  task automatic own_reads_round(int unsigned delay, int unsigned round, string what);
    kntb_read entries[$];
    kntb_read entry;
    bit blocked;
    longint released;
    longint seen;
    int unsigned waited;
    int unsigned open;
    int unsigned sent_before;
    int unsigned sent;

    // every non-posted credit of c is back with the bridge, then c keeps what it frees
    waited = 0;
    while (env.controller[COMPLETER].bridge_hdr_avail[CLS_NP] < ISSUED_READS * SUB_REQUESTS && waited < ANSWER_LIMIT)
    begin
      wait_cycles(1);
      waited++;
    end
    env.controller[COMPLETER].withhold[CLS_NP] = 1'b1;
    for (int n = 0; n < READS; n++) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, 'h10000 * round + READ_BYTES * n), READ_BYTES, entry);
      entry.status_free = 1'b1;
      entries.push_back(entry);
    end
    waited = 0;
    while (env.host[REQUESTER].outstanding_reads() > READS - ISSUED_READS && waited < ANSWER_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(SETTLE_CYCLES);
    open = env.host[REQUESTER].outstanding_reads();
    if (open != READS - ISSUED_READS) begin
      kntb_error($sformatf("%s: %0d reads of host %0d open before its block, expected %0d", what, open, REQUESTER,
                           READS - ISSUED_READS));
    end

    // r withholds every credit while w writes to it
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[REQUESTER].withhold[c] = 1'b1;
    end
    start_writing(WRITER, REQUESTER);
    wait_blocked(REQUESTER, blocked);
    writing = 1'b0;
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, REQUESTER, BLOCK_LIMIT));
      return;
    end

    // once the block purge is done the reads still waiting leave toward c, and r is released while their answers
    // come in. Only reads of r go to c, so the tlps sent to c count their sub-requests
    env.wait_purge_done(REQUESTER, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained after its block", what, REQUESTER));
    end
    while (env.cycle < blocked_return + ISSUE_DELAY) begin
      wait_cycles(1);
    end
    sent_before = env.controller[COMPLETER].tx_monitor.tlp_count;
    env.controller[COMPLETER].withhold[CLS_NP] = 1'b0;
    wait_cycles(delay);
    released = env.cycle;
    release_block(REQUESTER, what);
    waited = 0;
    while (env.controller[COMPLETER].tx_monitor.tlp_count - sent_before < (READS - ISSUED_READS) * SUB_REQUESTS &&
           waited < SEND_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    sent = env.controller[COMPLETER].tx_monitor.tlp_count - sent_before;
    waited = 0;
    while ((env.host[COMPLETER].jobs.size() != 0 || env.controller[COMPLETER].pending_count() != 0) &&
           waited < ANSWER_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(SETTLE_CYCLES);

    // whole, one error completion for the whole read, or nothing
    for (int i = 0; i < entries.size(); i++) begin
      if (entries[i].done && entries[i].done_cycle < clear_issue) begin
        continue;
      end
      if (entries[i].completions == 0) begin
        dropped++;
        forget_read(entries[i]);
      end else if (entries[i].done && entries[i].status == CPL_SC && entries[i].data.size() == READ_BYTES) begin
        whole++;
      end else if (entries[i].done && entries[i].status != CPL_SC && entries[i].completions == 1) begin
        aborted++;
      end else begin
        kntb_error($sformatf({"%s: read %0d of host %0d (%0d bytes at %h, tag %0d) received %0d completions ",
                              "with %0d bytes and %s"}, what, i, REQUESTER, entries[i].size, entries[i].addr,
                             entries[i].tag, entries[i].completions, entries[i].data.size(),
                             entries[i].done ? entries[i].status.name() : "no end"));
        if (!entries[i].done) begin
          forget_read(entries[i]);
        end
      end
    end
    $display("%s", {$sformatf("%s: blocked between cycles %0d and %0d, released at cycle %0d, ", what, clear_issue,
                              blocked_return, released),
                    $sformatf("%0d sub-requests sent to host %0d after the block, ", sent, COMPLETER),
                    $sformatf("%0d reads whole, %0d aborted and %0d dropped so far", whole, aborted, dropped)});
    toward[COMPLETER].delete();
    wait_hosts_idle();
    check_leaks(1'b0);
  endtask

  virtual task body();
    string what;
    env.program_default();
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    env.mgmt.stall_threshold(COMPLETER, STALL_NEVER);
    env.mgmt.stall_threshold(REQUESTER, REQUESTER_THRESHOLD);
    wait_credits();
    env.model.port_may_block(REQUESTER);
    skip_memory[REQUESTER] = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      what = $sformatf("reads of a blocked host issued during its block, release %0d cycles after their issue",
                       first_delay + RELEASE_STEP * round);
      own_reads_round(first_delay + RELEASE_STEP * round, round, what);
    end
  endtask
endclass
