class kntb_test_split_read_base extends kntb_test;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int unsigned SPLIT_POOL_CELLS = 64;
  localparam int unsigned SHORTEST_TIMEOUT = 28750;

  function new();
    super.new();
    watchdog_cycles = 200000;
  endfunction

  // the shortest completion timeout, so that a lost completion is answered within the test
  task automatic setup();
    allow_4k_reads(REQUESTER);
    env.program_default();
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    env.mgmt.timeout_cycles(COMPLETER, SHORTEST_TIMEOUT);
    wait_credits();
  endtask

  // the timeout is logged at the completer's port with the original requester ID, tag, attributes and
  // traffic class, and the byte count and lower address of the error completion
  task automatic expect_timeout_log(kntb_read entry, int unsigned byte_count, longint unsigned next_address);
    logic [31:0] status;
    logic [31:0] words[6];
    logic [31:0] expected;
    env.mgmt.error_status(COMPLETER, status);
    if (status[0] !== 1'b1 || status[7:4] != ERR_TIMEOUT) begin
      kntb_error($sformatf("ERR_STATUS of port %0d is %h after a timeout", COMPLETER, status));
    end
    env.mgmt.error_header(COMPLETER, words);
    expected = 32'(TLP_MRD) | (32'(entry.request.hdr.tc) << 22) | (32'(entry.request.hdr.attr.ns) << 25) |
               (32'(entry.request.hdr.attr.ro) << 26) | (32'(entry.request.hdr.attr.ido) << 27);
    if ((words[0] & 32'h0FC0_000F) != expected) begin
      kntb_error($sformatf("ERR_HDR0 of the timeout is %h, expected type, traffic class and attributes %h", words[0],
                           expected));
    end
    expected = 32'(entry.request.hdr.requester_id) | (32'(entry.tag) << 16);
    if (words[1] != expected) begin
      kntb_error($sformatf("ERR_HDR1 of the timeout is %h, expected %h", words[1], expected));
    end
    expected = 32'(byte_count) | (32'(LA_W'(next_address)) << 16);
    if (words[5] != expected) begin
      kntb_error($sformatf("ERR_HDR5 of the timeout is %h, expected %h", words[5], expected));
    end
  endtask

  // a read whose data the test knows: the fill of the completer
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
endclass

// six 4 KB reads split at 512 bytes, answered newest first, with a small cap toward the requester
class kntb_test_split_read_park extends kntb_test_split_read_base;
  virtual function void configure();
    env.host[COMPLETER].answer_newest_first = 1'b1;
    env.host[COMPLETER].cpl_interleave_window = 64;
    env.host[COMPLETER].set_latency(200, 200);
  endfunction

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    setup();
    env.mgmt.dest_cap(COMPLETER, REQUESTER, 16);
    for (int n = 0; n < 6; n++) begin
      fill_read('h1000 * n, 4096, entry);
      entries.push_back(entry);
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 20000);
      expect_read(entries[i], CPL_SC, "4 KB split read");
    end
  endtask
endclass

// an error status on the second sub-request ends the read with one error completion
class kntb_test_split_read_error extends kntb_test_split_read_base;
  virtual function void configure();
    env.host[COMPLETER].set_latency(40, 40);
    env.host[COMPLETER].status_for_addr[kntb_env::bar2_target(REQUESTER, COMPLETER) + 512] = CPL_UR;
  endfunction

  virtual task body();
    kntb_read entry;
    setup();
    fill_read(0, 2048, entry);
    entry.expect_status = CPL_UR;
    entry.partial_ok = 1'b1;
    wait_read(entry, 20000);
    expect_read(entry, CPL_UR, "split read whose second sub-request got UR");
    if (entry.data.size() > 512) begin
      kntb_error($sformatf("%0d bytes delivered past the failed sub-request", entry.data.size()));
    end

    // the tags of the read are not reused for the late data of its other sub-requests
    fill_read('h2000, 256, entry);
    wait_read(entry, 20000);
    expect_read(entry, CPL_SC, "read after the failed split read");
  endtask
endclass

// completions re-split for a requester with a 128-byte boundary and 128-byte payloads
class kntb_test_completion_rcb extends kntb_test_split_read_base;
  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.rcb_128 = 1'b1;
    cfg.max_payload = 3'd0;
    env.controller[REQUESTER].cfg = cfg;
    env.host[COMPLETER].split_percent = 100;
    env.host[COMPLETER].set_latency(20, 300);
  endfunction

  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    longint unsigned offset;
    int unsigned size;
    setup();
    fill_read('h020, 1024, entry);
    entries.push_back(entry);
    for (int n = 0; n < 40; n++) begin
      size = $urandom_range(1024, 1);
      offset = 'h1000 * (n + 1) + $urandom_range(PAGE_BYTES - size);
      fill_read(offset, size, entry);
      entries.push_back(entry);
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 20000);
      expect_read(entries[i], CPL_SC, "re-split completion");
    end
  endtask
endclass

// a completion that arrives after its read timed out is discarded while the tracker stays busy
class kntb_test_late_completion extends kntb_test_split_read_base;
  localparam int OTHER = 2;
  localparam longint unsigned TIMEOUT_BOUND = 2 * SHORTEST_TIMEOUT;
  localparam int TIMEOUT_CLASS = 6;

  function new();
    super.new();
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    env.host[COMPLETER].set_latency(30, 200);
    env.host[COMPLETER].ignore_addr[kntb_env::bar2_target(REQUESTER, COMPLETER) + 'h800] = 1'b1;
  endfunction

  task automatic busy_reads(int count);
    kntb_read entry;
    for (int n = 0; n < count; n++) begin
      throttle(OTHER, 4);
      read(OTHER, BAR_2, env.bar2_offset(COMPLETER, 'h100 * (n % 64)), 64, entry);
    end
  endtask

  virtual task body();
    kntb_read lost;
    kntb_tlp late;
    logic [31:0] status;
    setup();
    read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, 'h800), 64, lost);
    lost.expect_status = CPL_CA;
    fork
      busy_reads(2000);
      wait_read(lost, TIMEOUT_BOUND);
    join
    expect_read(lost, CPL_CA, "read that timed out");
    env.mgmt.error_status(COMPLETER, status);
    if (status[7:4] != ERR_TIMEOUT) begin
      kntb_error($sformatf("ERR_STATUS of port %0d is %h after a timeout", COMPLETER, status));
    end
    env.mgmt.error_clear(COMPLETER);

    // the timeout interrupt class, raised and cleared
    env.mgmt.irq_status(status);
    if (status[8*COMPLETER+TIMEOUT_CLASS] !== 1'b1) begin
      kntb_error($sformatf("IRQ_STATUS is %h after a timeout at port %0d", status, COMPLETER));
    end
    env.mgmt.irq_clear(32'h1 << (8 * COMPLETER + TIMEOUT_CLASS));
    env.mgmt.irq_status(status);
    if (status[8*COMPLETER+TIMEOUT_CLASS] !== 1'b0) begin
      kntb_error($sformatf("IRQ_STATUS is %h after the timeout class was cleared", status));
    end

    // the completer answers at last
    if (env.host[COMPLETER].ignored_reads.size() != 1) begin
      kntb_error($sformatf("the completer saw %0d ignored reads", env.host[COMPLETER].ignored_reads.size()));
      return;
    end
    late = new();
    late.hdr.tlp_type = TLP_CPLD;
    late.hdr.requester_id = env.host[COMPLETER].ignored_reads[0].hdr.requester_id;
    late.hdr.tag = env.host[COMPLETER].ignored_reads[0].hdr.tag;
    late.hdr.completer_id = env.host[COMPLETER].completer_id;
    late.hdr.byte_count = 64;
    late.hdr.length = 16;
    random_bytes(64, late.payload);
    fork
      busy_reads(500);
      env.controller[COMPLETER].send(late);
    join
    wait_hosts_idle();
    env.mgmt.error_status(COMPLETER, status);
    if (status[0] !== 1'b1 || status[7:4] != ERR_UNEXPECTED) begin
      kntb_error($sformatf("ERR_STATUS of port %0d is %h after a late completion", COMPLETER, status));
    end
  endtask
endclass

// a sub-request in the middle of a split read times out: one error completion for every byte not yet sent
class kntb_test_timeout_middle extends kntb_test_split_read_base;
  virtual function void configure();
    env.host[COMPLETER].set_latency(40, 40);
    env.host[COMPLETER].ignore_addr[kntb_env::bar2_target(REQUESTER, COMPLETER) + 512] = 1'b1;
  endfunction

  virtual task body();
    kntb_read entry;
    setup();
    fill_read(0, 2048, entry);
    entry.expect_status = CPL_CA;
    entry.partial_ok = 1'b1;
    wait_read(entry, 2 * SHORTEST_TIMEOUT + 4000);
    expect_read(entry, CPL_CA, "split read with a lost middle sub-request");
    if (entry.data.size() > 512) begin
      kntb_error($sformatf("%0d bytes delivered past the lost sub-request", entry.data.size()));
    end
    expect_timeout_log(entry, 2048 - 512, entry.addr + 512);
  endtask
endclass

// byte enables of split reads: one-dw first and last sub-requests keep the enables of their end of the read,
// and zero-length and one-byte reads leave whole with their pcie meaning
class kntb_test_split_read_enables extends kntb_test_split_read_base;
  localparam int unsigned RANDOM_READS = 60;

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.controller[COMPLETER].cfg = cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.max_payload = 3'd0;
    env.controller[REQUESTER].cfg = cfg;
    env.host[COMPLETER].set_latency(20, 400);
    env.host[COMPLETER].cpl_interleave_window = 16;
  endfunction

  // a zero-length read returns one dw whose content means nothing
  task automatic enabled_read(longint unsigned offset, int unsigned size, ref kntb_read entries[$]);
    kntb_read entry;
    if (size == 0) begin
      read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, offset), 0, entry);
    end else begin
      fill_read(offset, size, entry);
    end
    entries.push_back(entry);
  endtask

  virtual task body();
    kntb_read entries[$];
    longint unsigned offsets[$];
    int unsigned sizes[$];
    longint unsigned offset;
    int unsigned size;
    setup();

    // one-dw first, last, or both, around the 128-byte request boundaries
    offsets = '{'h07D, 'h000, 'h07E, 'h0FF, 'h17F, 'h280, 'h37F, 'h3FF, 'h401, 'h4FC, 'h5FD};
    sizes = '{130, 129, 132, 2, 130, 0, 0, 1, 382, 256, 7};
    foreach (offsets[i]) begin
      throttle(REQUESTER, 4);
      enabled_read(offsets[i], sizes[i], entries);
    end
    for (int n = 0; n < RANDOM_READS; n++) begin
      throttle(REQUESTER, 4);
      size = (n % 8 == 0) ? 0 : $urandom_range(700, 1);
      offset = 'h1000 * (1 + n % 15) + $urandom_range(PAGE_BYTES - ((size == 0) ? 4 : size));
      enabled_read(offset, size, entries);
    end

    foreach (entries[i]) begin
      wait_read(entries[i], 40000);
      expect_read(entries[i], CPL_SC, "split read with partial byte enables");
      if (entries[i].data.size() != entries[i].size) begin
        kntb_error($sformatf("read of %0d bytes at %h delivered %0d bytes", entries[i].size, entries[i].addr,
                             entries[i].data.size()));
      end
    end
  endtask
endclass

// poisoned completion data leaves marked in every piece that holds some of it, and only there
class kntb_test_poisoned_completion extends kntb_test_split_read_base;
  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.max_payload = 3'd0;
    env.controller[REQUESTER].cfg = cfg;
    env.host[COMPLETER].set_latency(20, 200);
    env.host[COMPLETER].split_percent = 100;
  endfunction

  function void poison(longint unsigned offset);
    env.host[COMPLETER].poison_for_addr[kntb_env::bar2_target(REQUESTER, COMPLETER) + offset] = 1'b1;
  endfunction

  // reads whose completions the completer poisons: every piece is marked
  task automatic poisoned_reads(ref kntb_read entries[$]);
    kntb_read entry;
    longint unsigned offsets[$];
    int unsigned sizes[$];
    offsets = '{'h000, 'h1010, 'h2043, 'h3000};
    sizes = '{512, 300, 451, 4};
    foreach (offsets[i]) begin
      poison(offsets[i] & ~longint'(3));
      fill_read(offsets[i], sizes[i], entry);
      entries.push_back(entry);
    end
  endtask

  task automatic check_marks(kntb_read entries[$], bit all_marked);
    foreach (entries[i]) begin
      wait_read(entries[i], 20000);
      expect_read(entries[i], CPL_SC, "read with poisoned completion data");
      if (all_marked && entries[i].poisoned_completions != entries[i].completions) begin
        kntb_error($sformatf("read at %h: %0d of %0d completions poisoned, all expected", entries[i].addr,
                             entries[i].poisoned_completions, entries[i].completions));
      end
    end
  endtask

  virtual task body();
    kntb_read entries[$];
    kntb_read clean;
    setup();
    poisoned_reads(entries);
    fill_read('h5000, 256, clean);
    check_marks(entries, 1'b1);
    wait_read(clean, 20000);
    expect_read(clean, CPL_SC, "read without poisoned data");
    if (clean.poisoned_completions != 0) begin
      kntb_error($sformatf("%0d completions of a clean read poisoned", clean.poisoned_completions));
    end
  endtask
endclass

// one poisoned sub-request of a split read marks only the pieces that hold its bytes
class kntb_test_poisoned_split_read extends kntb_test_poisoned_completion;
  virtual task body();
    kntb_read entries[$];
    kntb_read entry;
    setup();
    poison('h1200);
    fill_read('h1000, 2048, entry);
    wait_read(entry, 20000);
    expect_read(entry, CPL_SC, "split read with one poisoned sub-request");
    if (entry.poisoned_completions == 0 || entry.poisoned_completions == entry.completions) begin
      kntb_error($sformatf("%0d of %0d completions of the split read poisoned, some but not all expected",
                           entry.poisoned_completions, entry.completions));
    end
  endtask
endclass

// a timeout is logged with its header and raises its interrupt, and completions for a quarantined and for a
// retired entry are discarded and logged with their own headers
class kntb_test_completion_log extends kntb_test_split_read_base;
  localparam int unsigned TIMEOUT_CLASS = 6;
  localparam int unsigned UNEXPECTED_CLASS = 4;
  localparam int unsigned PIN_WAIT = 8;
  localparam longint unsigned LOST_OFFSET = 'h843;
  localparam longint unsigned RETIRED_OFFSET = 'h900;
  // one pass over the tracker, and the path of the error completion to the requester
  localparam longint TRACKER_PASS = 256;
  localparam longint DELIVERY_CYCLES = 256;

  virtual function void configure();
    env.host[COMPLETER].set_latency(30, 60);
    env.host[COMPLETER].ignore_addr[kntb_env::bar2_target(REQUESTER, COMPLETER) + (LOST_OFFSET & ~longint'(3))] = 1'b1;
    env.host[COMPLETER].record_reads = 1'b1;
  endfunction

  task automatic expect_interrupt(int unsigned irq_class, string what);
    logic [31:0] status;
    logic [31:0] bit_mask;
    bit_mask = 32'h1 << (8 * COMPLETER + irq_class);
    env.mgmt.irq_status(status);
    if ((status & bit_mask) == 0) begin
      kntb_error($sformatf("%s: IRQ_STATUS is %h", what, status));
    end
    env.mgmt.irq_enable(bit_mask);
    wait_cycles(PIN_WAIT);
    if (env.mgmt.vif.irq !== 1'b1) begin
      kntb_error($sformatf("%s: ntb_mgmt_irq low with its status bit enabled", what));
    end
    env.mgmt.irq_clear(bit_mask);
    wait_cycles(PIN_WAIT);
    if (env.mgmt.vif.irq !== 1'b0) begin
      kntb_error($sformatf("%s: ntb_mgmt_irq high after its status bit was cleared", what));
    end
    env.mgmt.irq_enable(32'h0);
  endtask

  // the completion is dropped and logged as unexpected with every field it arrived with
  task automatic send_stray(kntb_tlp stray, string what);
    logic [31:0] status;
    logic [31:0] words[6];
    logic [31:0] count_before;
    logic [31:0] count_after;
    env.mgmt.error_clear(COMPLETER);
    env.mgmt.error_count(COMPLETER, ERR_UNEXPECTED, count_before);
    env.controller[COMPLETER].send(stray);
    wait_hosts_idle();
    wait_cycles(200);
    env.mgmt.error_status(COMPLETER, status);
    if (status[0] !== 1'b1 || status[7:4] != ERR_UNEXPECTED) begin
      kntb_error($sformatf("%s: ERR_STATUS of port %0d is %h", what, COMPLETER, status));
    end
    env.mgmt.error_header(COMPLETER, words);
    for (int i = 0; i < 6; i++) begin
      if (words[i] != kntb_test_errors::header_word(stray.hdr, i)) begin
        kntb_error($sformatf("%s: ERR_HDR%0d is %h, expected %h", what, i, words[i],
                             kntb_test_errors::header_word(stray.hdr, i)));
      end
    end
    env.mgmt.error_count(COMPLETER, ERR_UNEXPECTED, count_after);
    if (count_after != count_before + 1) begin
      kntb_error($sformatf("%s: ERR_COUNT of unexpected completions went from %0d to %0d", what, count_before,
                           count_after));
    end
    expect_interrupt(UNEXPECTED_CLASS, what);
  endtask

  // between three quarters of and the whole timeout, give or take one pass over the tracker
  function void check_timeout_window(longint elapsed);
    longint earliest;
    longint latest;
    earliest = 3 * longint'(SHORTEST_TIMEOUT) / 4 - TRACKER_PASS;
    latest = longint'(SHORTEST_TIMEOUT) + TRACKER_PASS + DELIVERY_CYCLES;
    $display("timeout answered %0d cycles after the read left the bridge", elapsed);
    if (elapsed < earliest || elapsed > latest) begin
      kntb_error($sformatf("timeout answered %0d cycles after the read left, outside %0d to %0d", elapsed, earliest,
                           latest));
    end
  endfunction

  function kntb_tlp answer_to(kntb_tlp request, int unsigned byte_count);
    kntb_tlp tlp;
    tlp = new();
    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.requester_id = request.hdr.requester_id;
    tlp.hdr.tag = request.hdr.tag;
    tlp.hdr.completer_id = env.host[COMPLETER].completer_id;
    tlp.hdr.byte_count = BC_W'(byte_count);
    tlp.hdr.lower_addr = LA_W'(request.first_byte_addr());
    tlp.hdr.length = request.hdr.length;
    random_bytes(4 * request.length_dws(), tlp.payload);
    return tlp;
  endfunction

  virtual task body();
    kntb_tlp request;
    kntb_tlp found;
    kntb_read lost;
    kntb_read entry;
    logic [31:0] count_before;
    logic [31:0] count_after;
    setup();
    env.mgmt.error_count(COMPLETER, ERR_TIMEOUT, count_before);

    // a read with a traffic class and no-snoop that the completer never answers
    request = new();
    request.hdr = kntb_host::request_header(TLP_MRD, bar_base(BAR_2) +
                                           env.bar2_offset(COMPLETER, LOST_OFFSET), 100,
                                           env.host[REQUESTER].requester_id);
    request.hdr.tc = 3'd3;
    request.hdr.attr.ns = 1'b1;
    request.bar_hit = bar_hit_of(BAR_2);
    lost = env.host[REQUESTER].issue(request);
    lost.expect_status = CPL_CA;
    wait_read(lost, 2 * SHORTEST_TIMEOUT + 4000);
    expect_read(lost, CPL_CA, "read that timed out");
    expect_timeout_log(lost, 100, lost.addr);
    if (env.host[COMPLETER].ignored_reads.size() == 1) begin
      check_timeout_window(lost.done_cycle - env.host[COMPLETER].ignored_reads[0].start_cycle);
    end
    env.mgmt.error_count(COMPLETER, ERR_TIMEOUT, count_after);
    if (count_after != count_before + 1) begin
      kntb_error($sformatf("ERR_COUNT of timeouts went from %0d to %0d", count_before, count_after));
    end
    expect_interrupt(TIMEOUT_CLASS, "timeout");

    // the completer answers the timed-out read while its entry is in quarantine
    if (env.host[COMPLETER].ignored_reads.size() != 1) begin
      kntb_error($sformatf("the completer saw %0d ignored reads", env.host[COMPLETER].ignored_reads.size()));
      return;
    end
    send_stray(answer_to(env.host[COMPLETER].ignored_reads[0], 100), "completion for a quarantined entry");

    // a second answer to a read that has already completed
    fill_read(RETIRED_OFFSET, 64, entry);
    wait_read(entry, 20000);
    expect_read(entry, CPL_SC, "read answered before its duplicate");
    found = null;
    foreach (env.host[COMPLETER].read_log[i]) begin
      if (env.host[COMPLETER].read_log[i].first_byte_addr() ==
          kntb_env::bar2_target(REQUESTER, COMPLETER) + RETIRED_OFFSET) begin
        found = env.host[COMPLETER].read_log[i];
      end
    end
    if (found == null) begin
      kntb_error("the completer never saw the read it answered");
      return;
    end
    send_stray(answer_to(found, 64), "completion for a retired entry");
  endtask
endclass

// a 64-byte completer boundary toward a 128-byte requester boundary, so that every completion tail waits to be
// joined to the next completion of its read
class kntb_test_join_base extends kntb_test_split_read_base;
  localparam longint unsigned READ_OFFSET = 'h000;
  localparam int unsigned READ_BYTES = 512;

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.rcb_128 = 1'b1;
    env.controller[REQUESTER].cfg = cfg;
    env.host[COMPLETER].set_latency(40, 40);
    env.host[COMPLETER].cpl_piece_max = 64;
    env.host[COMPLETER].split_percent = 100;
  endfunction

  function longint unsigned target(longint unsigned offset);
    return kntb_env::bar2_target(REQUESTER, COMPLETER) + offset;
  endfunction
endclass

// a poisoned 64-byte completion joined to a clean one leaves in one poisoned piece
class kntb_test_poisoned_join extends kntb_test_join_base;
  virtual function void configure();
    super.configure();
    env.host[COMPLETER].poison_piece_at[target(READ_OFFSET)] = 1'b1;
  endfunction

  virtual task body();
    kntb_read entry;
    setup();
    fill_read(READ_OFFSET, READ_BYTES, entry);
    wait_read(entry, 20000);
    expect_read(entry, CPL_SC, "read whose poisoned first completion is joined");
    if (entry.poisoned_completions == 0 || entry.poisoned_completions == entry.completions) begin
      kntb_error($sformatf("%0d of %0d completions poisoned, some but not all expected",
                           entry.poisoned_completions, entry.completions));
    end
  endtask
endclass

// the completer sends one 64-byte completion and then an error status for the rest: the error completion
// covers the held tail too, because a piece that is not the last may not end off the requester's boundary
class kntb_test_join_error extends kntb_test_join_base;
  virtual function void configure();
    super.configure();
    env.host[COMPLETER].status_after_first[target(READ_OFFSET)] = CPL_UR;
  endfunction

  virtual task body();
    kntb_read entry;
    setup();
    fill_read(READ_OFFSET, READ_BYTES, entry);
    entry.expect_status = CPL_UR;
    wait_read(entry, 20000);
    expect_read(entry, CPL_UR, "read ended by UR behind a held tail");
    if (entry.data.size() != 0) begin
      kntb_error($sformatf("%0d bytes delivered ahead of the UR, none expected", entry.data.size()));
    end

    // the bridge still answers the next read of the requester
    fill_read('h1000, READ_BYTES, entry);
    wait_read(entry, 20000);
    expect_read(entry, CPL_SC, "read after the UR");
  endtask
endclass

// the completer sends one 64-byte completion and then nothing: the timeout covers the held tail too
class kntb_test_join_timeout extends kntb_test_join_base;
  virtual function void configure();
    super.configure();
    env.host[COMPLETER].stop_after_first[target(READ_OFFSET)] = 1'b1;
  endfunction

  virtual task body();
    kntb_read entry;
    setup();
    fill_read(READ_OFFSET, READ_BYTES, entry);
    entry.expect_status = CPL_CA;
    wait_read(entry, 2 * SHORTEST_TIMEOUT + 4000);
    expect_read(entry, CPL_CA, "read timed out behind a held tail");
    if (entry.data.size() != 0) begin
      kntb_error($sformatf("%0d bytes delivered ahead of the timeout, none expected", entry.data.size()));
    end
    expect_timeout_log(entry, READ_BYTES, entry.addr);
  endtask
endclass

// split reads whose completer answers one sub-request (first, middle or last) with UR or CA, among clean ones,
// answered out of order: the requester gets every byte before that sub-request and then one error completion
class kntb_test_split_read_errors extends kntb_test_split_read_base;
  localparam int unsigned READS = 48;
  localparam int unsigned REQUEST_BYTES = 512;

  virtual function void configure();
    env.host[COMPLETER].set_latency(20, 400);
    env.host[COMPLETER].cpl_interleave_window = 16;
  endfunction

  virtual task body();
    kntb_read entries[$];
    int unsigned delivered[$];
    kntb_read entry;
    longint unsigned offset;
    longint unsigned first;
    longint unsigned failing;
    int unsigned size;
    int unsigned subs;
    int unsigned pick;
    setup();
    for (int n = 0; n < READS; n++) begin
      throttle(REQUESTER, 4);
      size = $urandom_range(PAGE_BYTES, REQUEST_BYTES + 1);
      offset = 'h1000 * n + $urandom_range(PAGE_BYTES - size);
      first = kntb_env::bar2_target(REQUESTER, COMPLETER) + offset;
      subs = int'((first + size - 1) / REQUEST_BYTES - first / REQUEST_BYTES) + 1;
      if (n % 3 == 0) begin
        fill_read(offset, size, entry);
        delivered.push_back(size);
      end else begin
        pick = (n % 3 == 1) ? 0 : $urandom_range(subs - 1, 1);
        failing = (pick == 0) ? (first & ~longint'(3)) : (first / REQUEST_BYTES + pick) * REQUEST_BYTES;
        env.host[COMPLETER].status_for_addr[failing] = (n % 2 == 0) ? CPL_UR : CPL_CA;
        fill_read(offset, size, entry);
        entry.expect_status = env.host[COMPLETER].status_for_addr[failing];
        entry.partial_ok = 1'b1;
        delivered.push_back((pick == 0) ? 0 : int'(failing - first));
      end
      entries.push_back(entry);
    end

    foreach (entries[i]) begin
      wait_read(entries[i], 40000);
      expect_read(entries[i], entries[i].expect_status, "split read with an error on one sub-request");
      if (entries[i].data.size() != delivered[i]) begin
        kntb_error($sformatf("read of %0d bytes at %h: %0d bytes delivered, %0d expected ahead of its status %s",
                             entries[i].size, entries[i].addr, entries[i].data.size(), delivered[i],
                             entries[i].expect_status.name()));
      end
    end
  endtask
endclass

// the same toward a completer without 10-bit tags, whose completions are matched by entry index alone
class kntb_test_tag8_split_reads extends kntb_test_split_read_errors;
  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    cfg = env.controller[COMPLETER].cfg;
    cfg.tag10_enable = 1'b0;
    env.controller[COMPLETER].cfg = cfg;
  endfunction
endclass

// a completer without 10-bit tags ignores a few reads and answers each of them late, inside the quarantine of
// its entry, while two requesters keep the tracker's entries turning over: every late answer is discarded and
// logged, and no tag of a timed-out read comes back while its quarantine lasts
class kntb_test_late_completion_churn extends kntb_test_split_read_base;
  localparam int OTHER = 2;
  localparam int unsigned IGNORE_PERCENT = 2;
  localparam int unsigned READ_GAP = 40;
  localparam longint RUN_CYCLES = 4 * SHORTEST_TIMEOUT;
  // a late answer leaves after the timeout and before the quarantine can have ended
  localparam longint LATE_FROM = SHORTEST_TIMEOUT + 600;
  localparam longint LATE_TO = 3 * SHORTEST_TIMEOUT / 2 - 600;

  bit reading;
  bit answering;
  int unsigned late_sent;
  kntb_read entries[$];

  function new();
    super.new();
    watchdog_cycles = RUN_CYCLES + 8 * SHORTEST_TIMEOUT;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[COMPLETER].cfg;
    cfg.tag10_enable = 1'b0;
    env.controller[COMPLETER].cfg = cfg;
    env.host[COMPLETER].set_latency(30, 200);
    env.host[COMPLETER].ignore_percent = IGNORE_PERCENT;
  endfunction

  task automatic reads_from(int source);
    kntb_read entry;
    int unsigned n;
    n = 0;
    while (reading) begin
      throttle(source, 4);
      read(source, BAR_2, env.bar2_offset(COMPLETER, 'h40 * (n % 1024)), 64, entry);
      entry.status_free = 1'b1;
      entries.push_back(entry);
      n++;
      wait_cycles(READ_GAP);
    end
  endtask

  task automatic late_answer(kntb_tlp request);
    kntb_tlp late;
    longint due;
    due = request.start_cycle + LATE_FROM + longint'($urandom_range(int'(LATE_TO - LATE_FROM)));
    while (env.cycle < due) begin
      wait_cycles(1);
    end
    late = new();
    late.hdr.tlp_type = TLP_CPLD;
    late.hdr.requester_id = request.hdr.requester_id;
    late.hdr.tag = request.hdr.tag;
    late.hdr.completer_id = env.host[COMPLETER].completer_id;
    late.hdr.byte_count = BC_W'(request.byte_count());
    late.hdr.lower_addr = LA_W'(request.first_byte_addr());
    late.hdr.length = request.hdr.length;
    random_bytes(4 * request.length_dws(), late.payload);
    env.controller[COMPLETER].send(late);
    late_sent++;
  endtask

  task automatic late_answers();
    int unsigned next;
    next = 0;
    while (answering || next < env.host[COMPLETER].ignored_reads.size()) begin
      if (next < env.host[COMPLETER].ignored_reads.size()) begin
        fork
          automatic kntb_tlp request = env.host[COMPLETER].ignored_reads[next];
          late_answer(request);
        join_none
        next++;
      end else begin
        wait_cycles(1);
      end
    end
    wait fork;
  endtask

  virtual task body();
    logic [31:0] timeouts_before;
    logic [31:0] timeouts_after;
    logic [31:0] unexpected_before;
    logic [31:0] unexpected_after;
    int unsigned aborted;
    setup();
    env.mgmt.error_count(COMPLETER, ERR_TIMEOUT, timeouts_before);
    env.mgmt.error_count(COMPLETER, ERR_UNEXPECTED, unexpected_before);
    reading = 1'b1;
    answering = 1'b1;
    fork
      reads_from(REQUESTER);
      reads_from(OTHER);
      late_answers();
      begin
        wait_cycles(RUN_CYCLES);
        reading = 1'b0;
        // reads still on their way to the completer may be ignored too
        wait_cycles(2000);
        answering = 1'b0;
      end
    join
    wait_hosts_idle(2 * SHORTEST_TIMEOUT);
    wait_cycles(200);

    aborted = 0;
    foreach (entries[i]) begin
      if (!entries[i].done) begin
        kntb_error($sformatf("host %0d: read at %h never completed", entries[i].port, entries[i].addr));
      end else if (entries[i].status == CPL_CA) begin
        aborted++;
      end
    end
    env.mgmt.error_count(COMPLETER, ERR_TIMEOUT, timeouts_after);
    env.mgmt.error_count(COMPLETER, ERR_UNEXPECTED, unexpected_after);
    $display("%0d reads, %0d ignored by the completer, %0d answered late, %0d timed out", entries.size(),
             env.host[COMPLETER].ignored_reads.size(), late_sent, aborted);
    if (late_sent == 0 || late_sent != env.host[COMPLETER].ignored_reads.size()) begin
      kntb_error($sformatf("%0d late answers for %0d ignored reads", late_sent,
                           env.host[COMPLETER].ignored_reads.size()));
    end
    if (aborted != env.host[COMPLETER].ignored_reads.size() || timeouts_after - timeouts_before != aborted) begin
      kntb_error($sformatf("%0d reads ended in CA and %0d timeouts were counted for %0d ignored reads", aborted,
                           timeouts_after - timeouts_before, env.host[COMPLETER].ignored_reads.size()));
    end
    if (unexpected_after - unexpected_before != late_sent) begin
      kntb_error($sformatf("%0d unexpected completions counted for %0d late answers",
                           unexpected_after - unexpected_before, late_sent));
    end
  endtask
endclass
