// host d reads 1 KB from host x, split at x's 512-byte max read request size. x answers the first sub-request at
// once and holds the second, and d's reads then bring the free fifo round to where A's first entry would be when a
// new read B is issued. x queues completions of both reads behind a posted write toward d and is reset: B must
// leave with another entry, A must deliver the bytes of its first sub-request and one CA, and B one CA
class kntb_test_contain_mark_entry_reuse extends kntb_test_contain_mark_base;
  localparam int unsigned READ_BYTES = 1024;
  localparam int unsigned SUB_BYTES = 512;
  localparam int unsigned SECOND_BYTES = 256;
  localparam int unsigned PIECE_BYTES = 256;
  localparam int unsigned FILLER_BYTES = 64;
  localparam int unsigned FILLER_DEPTH = 16;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned INDEX_BITS = 8;
  localparam longint unsigned READ_OFFSET = 'h4000;
  localparam longint unsigned SECOND_OFFSET = 'h6000;
  localparam longint unsigned FILLER_OFFSET = 'h8000;
  localparam int unsigned ARRIVAL_LIMIT = 5000;

  function new();
    super.new();
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    allow_4k_reads(REQUESTER);
    cfg = env.controller[TARGET].cfg;
    cfg.max_read_request = 3'd2;
    env.set_port_cfg(TARGET, cfg);
    env.host[TARGET].record_reads = 1'b1;
    env.host[TARGET].ignore_addr[kntb_env::bar2_target(REQUESTER, TARGET) + READ_OFFSET + SUB_BYTES] = 1'b1;
    env.host[TARGET].ignore_addr[kntb_env::bar2_target(REQUESTER, TARGET) + SECOND_OFFSET] = 1'b1;
  endfunction

  // the read of host x that reached it with the given address
  function kntb_tlp read_at(longint unsigned addr);
    for (int i = env.host[TARGET].read_log.size() - 1; i >= 0; i--) begin
      if ((longint'(env.host[TARGET].read_log[i].hdr.addr) & ~longint'(3)) == addr) begin
        return env.host[TARGET].read_log[i];
      end
    end
    return null;
  endfunction

  // a completion of job from its next byte up to end_addr, sent by host x
  function void answer_piece(kntb_tail_job job, longint unsigned end_addr);
    kntb_tlp tlp;
    longint unsigned piece_start;
    longint unsigned piece_end;
    if (end_addr > job.byte_end()) begin
      end_addr = job.byte_end();
    end
    tlp = new();
    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.requester_id = job.request.hdr.requester_id;
    tlp.hdr.tag = job.request.hdr.tag;
    tlp.hdr.completer_id = env.host[TARGET].completer_id;
    tlp.hdr.tc = job.request.hdr.tc;
    tlp.hdr.attr = job.request.hdr.attr;
    tlp.hdr.byte_count = BC_W'(job.remaining);
    tlp.hdr.lower_addr = LA_W'(job.current);
    tlp.hdr.cpl_status = CPL_SC;
    piece_start = job.current & ~longint'(3);
    piece_end = (end_addr == job.byte_end()) ? job.dw_end : end_addr;
    tlp.hdr.length = LEN_W'((piece_end - piece_start) / 4);
    for (longint unsigned position = piece_start; position < piece_end; position++) begin
      tlp.payload.push_back(env.host[TARGET].memory_byte(position));
    end
    env.controller[TARGET].send(tlp);
    job.remaining -= int'(end_addr - job.current);
    job.current = end_addr;
  endfunction

  task automatic wait_ignored(int unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (env.host[TARGET].ignored_reads.size() < count && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[TARGET].ignored_reads.size() < count) begin
      kntb_error($sformatf("%s: %0d of %0d held reads reached host %0d", what, env.host[TARGET].ignored_reads.size(),
                           count, TARGET));
    end
  endtask

  // short reads of d, each answered at once, until count entries have been allocated
  task automatic cycle_entries(int unsigned count);
    kntb_read entries[$];
    kntb_read entry;
    byte unsigned expected[$];
    int destination;
    longint unsigned addr;
    longint unsigned offset;
    for (int n = 0; n < count; n++) begin
      while (entries.size() >= FILLER_DEPTH) begin
        wait_read(entries[0]);
        expect_read(entries[0], CPL_SC, "read that moves the free fifo on");
        void'(entries.pop_front());
      end
      offset = env.bar2_offset(TARGET, FILLER_OFFSET + FILLER_BYTES * (n % 64));
      translate(REQUESTER, BAR_2, offset, destination, addr);
      read(REQUESTER, BAR_2, offset, FILLER_BYTES, entry);
      fill_bytes(TARGET, addr, FILLER_BYTES, expected);
      entry.check_data = 1'b1;
      entry.expect_data = expected;
      entries.push_back(entry);
    end
    foreach (entries[i]) begin
      wait_read(entries[i]);
      expect_read(entries[i], CPL_SC, "read that moves the free fifo on");
    end
  endtask

  virtual task body();
    kntb_read first;
    kntb_read second;
    kntb_tail_job first_rest;
    kntb_tail_job second_job;
    kntb_tlp first_sub;
    kntb_tlp second_read;
    byte unsigned data[$];
    byte unsigned expected[$];
    logic [31:0] count;
    logic [1:0] resp;
    longint event_cycle;
    longint unsigned base;
    int destination;
    longint unsigned addr;
    int unsigned first_pieces;
    string what;

    what = "first entry of a split read held from a later read";
    base = kntb_env::bar2_target(REQUESTER, TARGET);
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();

    // read A, its first sub-request answered
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), destination, addr);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), READ_BYTES, first);
    fill_bytes(TARGET, addr, SUB_BYTES, expected);
    first.check_data = 1'b1;
    first.expect_data = expected;
    first.partial_ok = 1'b1;
    wait_ignored(1, what);
    for (int waited = 0; waited < ARRIVAL_LIMIT && first.data.size() < SUB_BYTES; waited++) begin
      wait_cycles(1);
    end
    if (first.data.size() != SUB_BYTES) begin
      kntb_error($sformatf("%s: the first sub-request delivered %0d bytes", what, first.data.size()));
    end
    first_sub = read_at(base + READ_OFFSET);
    if (first_sub == null) begin
      kntb_error($sformatf("%s: the first sub-request never reached host %0d", what, TARGET));
      return;
    end
    first_rest = new(env.host[TARGET].ignored_reads.pop_front());
    wait_cycles(20);

    // every other free entry is allocated once, so A's first entry would be next
    cycle_entries(TRACKER_ENTRIES - 2);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, SECOND_OFFSET), SECOND_BYTES, second);
    wait_ignored(1, what);
    second_job = new(env.host[TARGET].ignored_reads.pop_front());
    second_read = second_job.request;
    $display("%s: first sub-request of A had tag %h, B has tag %h, A's second sub-request %h", what, first_sub.hdr.tag,
             second_read.hdr.tag, first_rest.request.hdr.tag);
    if (second_read.hdr.tag[INDEX_BITS-1:0] == first_sub.hdr.tag[INDEX_BITS-1:0] ||
        second_read.hdr.tag[INDEX_BITS-1:0] == first_rest.request.hdr.tag[INDEX_BITS-1:0]) begin
      kntb_error($sformatf("%s: B took entry %0d while A held entries %0d and %0d", what,
                           second_read.hdr.tag[INDEX_BITS-1:0], first_sub.hdr.tag[INDEX_BITS-1:0],
                           first_rest.request.hdr.tag[INDEX_BITS-1:0]));
    end

    // A's held first entry, its second sub-request and B
    wait_cycles(8);
    env.mgmt.trk_count(TARGET, count, resp);
    $display("%s: TRK_COUNT of port %0d reads %h", what, TARGET, count);
    if (count[TRK_ALLOCATED_LSB+:9] != 3 || count[TRK_QUARANTINE_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: tracker %0d holds %0d allocated and %0d quarantined entries, 3 and 0 expected", what,
                           TARGET, count[TRK_ALLOCATED_LSB+:9], count[TRK_QUARANTINE_LSB+:9]));
    end
    first_pieces = first.completions;

    // completions of both reads behind posted writes of x toward d, which d's credits hold
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    answer_piece(first_rest, first_rest.current + PIECE_BYTES);
    answer_piece(second_job, second_job.current + PIECE_BYTES / 2);
    answer_piece(first_rest, first_rest.current + PIECE_BYTES);
    wait_cycles(400);
    if (first.done || second.done) begin
      kntb_error($sformatf("%s: a read ended ahead of the posted writes its completions were queued behind", what));
    end
    first.expect_status = CPL_CA;
    second.expect_status = CPL_CA;

    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    first.status_free = 1'b0;
    second.status_free = 1'b0;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    expect_read(first, CPL_CA, {what, ", read A"});
    expect_read(second, CPL_CA, {what, ", read B"});
    wait_cycles(1000);
    $display("%s: A ended with %0d completions and %0d bytes, B with %0d completions and %0d bytes", what,
             first.completions, first.data.size(), second.completions, second.data.size());
    if (first.data.size() != SUB_BYTES || first.completions != first_pieces + 1) begin
      kntb_error($sformatf("%s: A delivered %0d bytes in %0d completions, the %0d bytes of its first sub-request in %0d and one CA expected",
                           what, first.data.size(), first.completions, SUB_BYTES, first_pieces));
    end
    if (second.completions != 1 || second.data.size() != 0) begin
      kntb_error($sformatf("%s: B got %0d completions and %0d bytes, one CA expected", what, second.completions,
                           second.data.size()));
    end

    // every entry of x free, the held first one included
    while (env.cycle < event_cycle + CONTAINMENT_CYCLES) begin
      wait_cycles(1);
    end
    env.mgmt.trk_count(TARGET, count, resp);
    if (count[TRK_ALLOCATED_LSB+:9] != 0 || count[TRK_QUARANTINE_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: tracker %0d still holds %0d allocated and %0d quarantined entries after the reset",
                           what, TARGET, count[TRK_ALLOCATED_LSB+:9], count[TRK_QUARANTINE_LSB+:9]));
    end
  endtask
endclass
