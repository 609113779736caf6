// host r reads from host c (max read request 256 bytes, split-read pool of 128 cells), whose every sub-request
// reaches c and is never answered. c then withholds every credit while host w writes to it, is blocked by its stall
// score and stays silent. Every read of r toward c must end in one completer abort within the containment limit
// counted from the block
class kntb_test_block_silent_reads extends kntb_test_block_base;
  localparam int REQUESTER = 0;
  localparam int WRITER = 1;
  localparam int COMPLETER = 2;
  localparam int unsigned MRRS_BYTES = 256;
  localparam int unsigned SPLIT_POOL_CELLS = 128;
  localparam int unsigned ISSUE_LIMIT = 5000;
  // the shortest completion timeout, so that reads the block leaves open end in a short run
  localparam int unsigned SHORT_TIMEOUT = 28750;
  localparam int unsigned READS = 7;
  localparam longint unsigned READ_OFFSETS[READS] = '{'h0000, 'h1040, 'h2000, 'h3020, 'h4000, 'h5000, 'h6004};
  localparam int unsigned READ_SIZES[READS] = '{64, 1024, 128, 768, 8, 1024, 512};

  function new();
    super.new();
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    allow_4k_reads(REQUESTER);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd1;
    env.set_port_cfg(COMPLETER, cfg);
    env.host[COMPLETER].ignore_percent = 100;
  endfunction

  // sub-requests of a read split at the completer's max read request size; translation keeps the low 12 bits
  static function int unsigned sub_requests(longint unsigned offset, int unsigned size);
    return int'(((offset + size - 1) / MRRS_BYTES) - (offset / MRRS_BYTES) + 1);
  endfunction

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    bit blocked;
    longint deadline;
    longint latest;
    int unsigned expected_subs;
    int unsigned waited;
    int unsigned late;
    string what;

    what = "reads toward a silent host blocked after all their sub-requests left";
    env.program_default();
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    wait_credits();
    env.model.port_may_block(COMPLETER);
    skip_memory[COMPLETER] = 1'b1;

    // reads of r, some split, all sub-requests at c
    expected_subs = 0;
    for (int n = 0; n < READS; n++) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSETS[n]), READ_SIZES[n], entry);
      entry.status_free = 1'b1;
      entries.push_back(entry);
      expected_subs += sub_requests(READ_OFFSETS[n], READ_SIZES[n]);
    end
    waited = 0;
    while (env.host[COMPLETER].ignored_reads.size() < expected_subs && waited < ISSUE_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[COMPLETER].ignored_reads.size() != expected_subs) begin
      kntb_error($sformatf("%s: %0d of %0d sub-requests reached host %0d before its block, so the case was not reached",
                           what, env.host[COMPLETER].ignored_reads.size(), expected_subs, COMPLETER));
    end
    $display("%s: %0d reads of host %0d left as %0d sub-requests by cycle %0d", what, READS, REQUESTER, expected_subs,
             env.cycle);

    // c withholds every credit while w writes to it
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[COMPLETER].withhold[c] = 1'b1;
    end
    start_writing(WRITER, COMPLETER);
    wait_blocked(COMPLETER, blocked);
    writing = 1'b0;
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, COMPLETER, BLOCK_LIMIT));
      return;
    end

    // the limit is counted from the later of the two status reads around the block
    deadline = blocked_return + CONTAINMENT_CYCLES;
    while (env.cycle <= deadline) begin
      wait_cycles(1);
    end
    late = 0;
    foreach (entries[i]) begin
      if (!entries[i].done) begin
        late++;
        kntb_error($sformatf({"%s: read of host %0d toward host %0d (%0d bytes at %h, tag %0d, sent at cycle %0d) ",
                              "not answered within %0d cycles of the block, seen between cycles %0d and %0d"}, what,
                             REQUESTER, COMPLETER, entries[i].size, entries[i].addr, entries[i].tag,
                             entries[i].issue_cycle, CONTAINMENT_CYCLES, clear_issue, blocked_return));
      end
    end

    // reads still open end by their completion timeout, and each must have got exactly one completer abort
    latest = blocked_return;
    foreach (entries[i]) begin
      wait_read(entries[i], 2 * SHORT_TIMEOUT);
      if (entries[i].done) begin
        if (entries[i].done_cycle > latest) begin
          latest = entries[i].done_cycle;
        end
        if (entries[i].status != CPL_CA || entries[i].completions != 1) begin
          kntb_error($sformatf("%s: read of %0d bytes at %h ended with %s after %0d completions, expected one CA",
                               what, entries[i].size, entries[i].addr, entries[i].status.name(),
                               entries[i].completions));
        end
      end
    end
    $display("%s: block seen between cycles %0d and %0d, %0d of %0d reads open %0d cycles later, last read ended %0d cycles after the block",
             what, clear_issue, blocked_return, late, READS, CONTAINMENT_CYCLES, latest - blocked_return);

    // c takes its credits again but never answers
    env.host[COMPLETER].ignored_reads.delete();
    release_block(COMPLETER, what);
    wait_hosts_idle();
  endtask
endclass

// host s writes to host x, which withholds every credit, and then rings x's doorbell, so the interrupt write toward
// x waits behind the writes. x is blocked by its stall score, which purges the writes, and is released. The interrupt
// write must not reach x ahead of the writes it was queued behind, nor without them
class kntb_test_block_stale_msix extends kntb_test_doorbell_base;
  localparam int SENDER = 1;
  localparam int RECEIVER = 2;
  localparam int BLOCKED_BIT = 1;
  localparam int unsigned WRITES = 8;
  localparam int unsigned WRITE_BYTES = 256;
  localparam int unsigned BLOCK_LIMIT = 20000;
  localparam int unsigned RELEASE_WAIT = 4 * CONTAINMENT_CYCLES;

  virtual function void configure();
    env.controller[RECEIVER].tx_hdr_capacity[CLS_P] = 4;
  endfunction

  // write log index at which every byte of a write was in place, or -1 if it never arrived
  function int arrival(longint unsigned addr, int unsigned size);
    bit seen[longint unsigned];
    longint unsigned first;
    longint unsigned last;
    foreach (env.host[RECEIVER].write_log[i]) begin
      first = longint'(env.host[RECEIVER].write_log[i].hdr.addr) & ~longint'(3);
      last = first + 4 * env.host[RECEIVER].write_log[i].length_dws();
      for (longint unsigned position = first; position < last; position++) begin
        if (position >= addr && position < addr + size) begin
          seen[position] = 1'b1;
        end
      end
      if (seen.num() == size) begin
        return i;
      end
    end
    return -1;
  endfunction

  virtual task body();
    byte unsigned data[$];
    longint unsigned targets[$];
    longint unsigned addr;
    logic [31:0] status;
    logic [31:0] bits;
    longint start;
    longint seen;
    int destination;
    int interrupt_index;
    int landed;
    int purged;
    int count;
    string what;

    what = "doorbell behind writes that a block of the receiver purged";
    env.program_default();
    wait_credits();
    program_vectors(RECEIVER, 32'hFFFF_FFFF);
    env.model.port_may_block(RECEIVER);
    skip_memory[RECEIVER] = 1'b1;

    // the receiver withholds every credit, the sender writes and rings behind the writes
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[RECEIVER].withhold[c] = 1'b1;
    end
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(WRITE_BYTES, data);
      translate(SENDER, BAR_2, env.bar2_offset(RECEIVER, WRITE_BYTES * n), destination, addr);
      targets.push_back(addr);
      void'(env.host[SENDER].write(BAR_2, env.bar2_offset(RECEIVER, WRITE_BYTES * n), data));
    end
    bits = $urandom() | 32'h1;
    reg_write(SENDER, peer(RECEIVER, DB_OUT), bits);
    wait_cycles(200);
    if (interrupts(RECEIVER, bell_vector(SENDER), interrupt_index) != 0) begin
      kntb_error($sformatf("%s: the interrupt write left ahead of the posted writes it was queued behind", what));
    end

    // blocked by the stall score of the writes held toward it
    start = env.cycle;
    status = '0;
    while (status[BLOCKED_BIT] !== 1'b1 && env.cycle - start < BLOCK_LIMIT) begin
      env.mgmt.contain_status(RECEIVER, status);
    end
    if (status[BLOCKED_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: host %0d not blocked within %0d cycles, CONTAIN_STATUS %h", what, RECEIVER,
                           BLOCK_LIMIT, status));
      return;
    end
    $display("%s: host %0d blocked by cycle %0d", what, RECEIVER, env.cycle);

    // the receiver takes its credits again and management releases it
    env.wait_purge_done(RECEIVER, RELEASE_WAIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained after its block", what, RECEIVER));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[RECEIVER].withhold[c] = 1'b0;
    end
    env.release_port(RECEIVER);
    wait_hosts_idle();
    wait_cycles(INTERRUPT_WAIT);

    // every write the interrupt was queued behind must be in place before it
    count = interrupts(RECEIVER, bell_vector(SENDER), interrupt_index);
    landed = 0;
    purged = 0;
    foreach (targets[n]) begin
      if (arrival(targets[n], WRITE_BYTES) < 0) begin
        purged++;
      end else begin
        landed++;
      end
    end
    $display("%s: %0d of %0d writes reached host %0d, %0d interrupt writes of vector %0d", what, landed, WRITES,
             RECEIVER, count, bell_vector(SENDER));
    if (purged == 0) begin
      kntb_error($sformatf("%s: every write reached host %0d, so the block purged none and the case was not reached",
                           what, RECEIVER));
    end
    if (count > 1) begin
      kntb_error($sformatf("%s: host %0d received %0d interrupt writes for one doorbell", what, RECEIVER, count));
    end
    if (count != 0) begin
      foreach (targets[n]) begin
        if (arrival(targets[n], WRITE_BYTES) < 0 || arrival(targets[n], WRITE_BYTES) > interrupt_index) begin
          kntb_error($sformatf({"%s: the interrupt write reached host %0d without the write of %0d bytes at %h ",
                                "that it was queued behind"}, what, RECEIVER, WRITE_BYTES, targets[n]));
        end
      end
    end
  endtask
endclass
