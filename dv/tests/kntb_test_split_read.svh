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
  endtask
endclass
