// a read that the completer of the test answers piece by piece, in an order the test chooses
class kntb_tail_job;
  kntb_tlp request;
  kntb_read entry;
  longint unsigned current;
  int unsigned remaining;
  longint unsigned dw_end;

  function new(kntb_tlp request);
    this.request = request;
    entry = null;
    current = request.first_byte_addr();
    remaining = request.byte_count();
    dw_end = (longint'(request.hdr.addr) & ~longint'(3)) + 4 * request.length_dws();
  endfunction

  function bit finished();
    return remaining == 0;
  endfunction

  function longint unsigned byte_end();
    return current + remaining;
  endfunction
endclass

// a requester with a 128-byte boundary and a completer that cuts its completions at every 64-byte boundary,
// so that every completion that ends at an odd multiple of 64 leaves a tail for the bridge to hold
class kntb_test_tail_store_base extends kntb_test;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int unsigned COMPLETER_RCB = 64;
  localparam int unsigned REQUESTER_RCB = 128;
  localparam int unsigned MAX_READ_BYTES = 512;

  function new();
    super.new();
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.rcb_128 = 1'b1;
    env.controller[REQUESTER].cfg = cfg;
    env.host[COMPLETER].ignore_from = '0;
  endfunction

  // a read toward the completer whose data is the completer's fill
  task automatic fill_read(longint unsigned offset, int unsigned size, output kntb_read entry);
    byte unsigned expected[$];
    int destination;
    longint unsigned addr;
    translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, offset), destination, addr);
    read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, offset), size, entry);
    fill_bytes(COMPLETER, addr, size, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  // the reads the completer has taken, in arrival order
  task automatic collect_reads(int unsigned count, ref kntb_tail_job jobs[$], input int completer = COMPLETER);
    int unsigned waited;
    waited = 0;
    while (env.host[completer].ignored_reads.size() < count && waited < 20000) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[completer].ignored_reads.size() < count) begin
      kntb_error($sformatf("%0d of %0d reads reached the completer", env.host[completer].ignored_reads.size(),
                           count));
    end
    while (env.host[completer].ignored_reads.size() > 0) begin
      kntb_tail_job job;
      job = new(env.host[completer].ignored_reads.pop_front());
      jobs.push_back(job);
    end
  endtask

  // the completion of job from its next byte up to end (an address on the completer's boundary, or the end
  // of the read)
  function kntb_tlp send_piece(kntb_tail_job job, longint unsigned end_addr, int completer = COMPLETER,
                              bit poisoned = 1'b0);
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
    tlp.hdr.completer_id = env.host[completer].completer_id;
    tlp.hdr.tc = job.request.hdr.tc;
    tlp.hdr.attr = job.request.hdr.attr;
    tlp.hdr.byte_count = BC_W'(job.remaining);
    tlp.hdr.lower_addr = LA_W'(job.current);
    tlp.hdr.cpl_status = CPL_SC;
    tlp.hdr.poisoned = poisoned;
    piece_start = job.current & ~longint'(3);
    piece_end = (end_addr == job.byte_end()) ? job.dw_end : end_addr;
    tlp.hdr.length = LEN_W'((piece_end - piece_start) / 4);
    for (longint unsigned position = piece_start; position < piece_end; position++) begin
      tlp.payload.push_back(env.host[completer].memory_byte(position));
    end
    env.controller[completer].send(tlp);
    job.remaining -= int'(end_addr - job.current);
    job.current = end_addr;
    return tlp;
  endfunction

  // next completer boundary after the job's next byte, and the one after that
  static function longint unsigned next_boundary(kntb_tail_job job, int unsigned blocks = 1);
    return (job.current / COMPLETER_RCB + blocks) * COMPLETER_RCB;
  endfunction

  // one piece of one to three completer blocks
  function void send_random_piece(kntb_tail_job job);
    void'(send_piece(job, next_boundary(job, $urandom_range(3, 1))));
  endfunction

  // tails the bridge holds for the requester: jobs whose data so far ends off its boundary
  static function int unsigned held_tails(kntb_tail_job jobs[$]);
    int unsigned count;
    count = 0;
    foreach (jobs[i]) begin
      if (!jobs[i].finished() && jobs[i].current != jobs[i].request.first_byte_addr() &&
          jobs[i].current % REQUESTER_RCB != 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // the requester's read that job answers
  function kntb_read entry_of(kntb_tail_job job, kntb_read entries[$]);
    foreach (entries[i]) begin
      if (entries[i].addr - HOST_BAR2_BASE - env.bar2_offset(COMPLETER, 0) + kntb_env::bar2_target(REQUESTER, COMPLETER) ==
          job.request.first_byte_addr()) begin
        return entries[i];
      end
    end
    return null;
  endfunction

  task automatic pace();
    while (env.controller[COMPLETER].pending_count() > 4) begin
      wait_cycles(1);
    end
  endtask
endclass

// twelve reads that hold tails at the same time, more than the eight the old tail store kept, while the
// pieces of other reads of the same requester pass between them
class kntb_test_tail_store extends kntb_test_tail_store_base;
  localparam int unsigned HELD_READS = 12;
  localparam int unsigned OTHER_READS = 6;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned SETTLE_CYCLES = 200;

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    kntb_tail_job held[$];
    kntb_tail_job others[$];
    kntb_tail_job jobs[$];
    kntb_tail_job open_jobs[$];
    longint unsigned offset;
    int unsigned size;
    int unsigned most_tails;
    int pick;

    env.program_default();
    wait_credits();
    most_tails = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      entries.delete();
      held.delete();
      others.delete();
      jobs.delete();

      // reads whose first completion ends at an odd multiple of 64
      for (int n = 0; n < HELD_READS; n++) begin
        size = $urandom_range(512, 200);
        offset = 'h1000 * (16 * round + n) + $urandom_range(PAGE_BYTES / REQUESTER_RCB - 5) * REQUESTER_RCB +
                 $urandom_range(COMPLETER_RCB - 1);
        fill_read(offset, fit_dws(offset, size, MAX_READ_BYTES), entry);
        entries.push_back(entry);
      end

      // other reads of the requester, anywhere in a page
      for (int n = 0; n < OTHER_READS; n++) begin
        size = $urandom_range(512, 1);
        offset = 'h1000 * (16 * round + HELD_READS + n) + $urandom_range(PAGE_BYTES - size);
        fill_read(offset, fit_dws(offset, size, MAX_READ_BYTES), entry);
        entries.push_back(entry);
      end
      collect_reads(HELD_READS + OTHER_READS, jobs);
      foreach (jobs[i]) begin
        if (next_boundary(jobs[i]) % REQUESTER_RCB != 0 && next_boundary(jobs[i]) < jobs[i].byte_end()) begin
          held.push_back(jobs[i]);
        end else begin
          others.push_back(jobs[i]);
        end
      end

      // the first completion of every held read, with pieces of other tags between them
      foreach (held[i]) begin
        pace();
        void'(send_piece(held[i], next_boundary(held[i])));
        if (i % 2 == 1 && others.size() > 0) begin
          pick = $urandom_range(others.size() - 1);
          if (!others[pick].finished()) begin
            send_random_piece(others[pick]);
          end
        end
      end
      while (env.controller[COMPLETER].pending_count() != 0) begin
        wait_cycles(1);
      end
      wait_cycles(SETTLE_CYCLES);
      foreach (held[i]) begin
        entry = entry_of(held[i], entries);
        if (entry != null && entry.completions != 0) begin
          kntb_error($sformatf("read at %h: %0d completions delivered while its only data ends off the boundary",
                               entry.addr, entry.completions));
        end
      end
      if (held_tails(jobs) > most_tails) begin
        most_tails = held_tails(jobs);
      end

      // the rest in random order across every read
      forever begin
        open_jobs.delete();
        foreach (jobs[i]) begin
          if (!jobs[i].finished()) begin
            open_jobs.push_back(jobs[i]);
          end
        end
        if (open_jobs.size() == 0) begin
          break;
        end
        pace();
        send_random_piece(open_jobs[$urandom_range(open_jobs.size() - 1)]);
        if (held_tails(jobs) > most_tails) begin
          most_tails = held_tails(jobs);
        end
      end
      foreach (entries[i]) begin
        wait_read(entries[i], 20000);
        expect_read(entries[i], CPL_SC, "read answered around held tails");
      end
    end
    $display("tail store: at most %0d tails held toward port %0d at once", most_tails, REQUESTER);
    if (most_tails < HELD_READS) begin
      kntb_error($sformatf("only %0d tails were held at once, %0d intended", most_tails, HELD_READS));
    end
  endtask
endclass

// a read with a tail held whose next completion waits behind a posted write of the completer: the completer's
// link goes down, the purge removes the write, and the read ends in one completer abort that covers the tail
class kntb_test_tail_store_contain extends kntb_test_tail_store_base;
  localparam int unsigned READ_BYTES = 512;
  localparam longint unsigned READ_OFFSET = 'h2000;
  localparam int unsigned SETTLE_CYCLES = 300;

  // no posted credits toward the requester, so that the completer's write stays in the bridge
  virtual function void configure();
    super.configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_P] = 0;
  endfunction

  virtual task body();
    kntb_read entry;
    kntb_read later;
    kntb_tail_job jobs[$];
    byte unsigned data[$];
    longint seen_cycle;
    longint event_cycle;

    env.program_default();
    wait_credits();
    fill_read(READ_OFFSET, READ_BYTES, entry);
    entry.expect_status = CPL_CA;
    collect_reads(1, jobs);

    // the first 64 bytes become a tail the bridge holds
    void'(send_piece(jobs[0], next_boundary(jobs[0])));
    wait_cycles(SETTLE_CYCLES);
    if (entry.completions != 0) begin
      kntb_error($sformatf("%0d completions delivered for a read whose only data ends off the boundary",
                           entry.completions));
    end

    // a write toward the requester, then the next completion of the read behind it
    random_bytes(64, data);
    void'(env.host[COMPLETER].write(BAR_2, env.bar2_offset(REQUESTER, 'h100), data));
    void'(send_piece(jobs[0], next_boundary(jobs[0])));
    while (env.controller[COMPLETER].pending_count() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(SETTLE_CYCLES);
    if (entry.done) begin
      kntb_error("the read ended while its completion waited behind a posted write");
    end

    // link down of the completer
    event_cycle = env.cycle;
    env.port_event(COMPLETER, EVENT_LINK_DOWN);
    wait_read(entry, CONTAINMENT_CYCLES);
    expect_read(entry, CPL_CA, "read whose completion followed a purged write, with a tail held");
    if (entry.done && entry.completions != 1) begin
      kntb_error($sformatf("%0d completions for the read, one completer abort expected", entry.completions));
    end
    if (entry.done) begin
      $display("tail store: completer abort %0d cycles after the link down", entry.done_cycle - event_cycle);
    end

    // the completer comes back and answers a read of the same kind whole
    env.wait_purge_done(COMPLETER, 4 * CONTAINMENT_CYCLES, seen_cycle);
    if (seen_cycle < 0) begin
      kntb_error("the completer did not report contained");
    end
    env.release_port(COMPLETER);
    wait_cycles(100);
    env.host[COMPLETER].ignore_from = '1;
    env.host[COMPLETER].cpl_piece_max = COMPLETER_RCB;
    env.host[COMPLETER].split_percent = 100;
    fill_read(READ_OFFSET, READ_BYTES, later);
    wait_read(later, 20000);
    expect_read(later, CPL_SC, "read after the release");
  endtask
endclass
