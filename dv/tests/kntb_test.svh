class kntb_test;
  kntb_env env;
  string name;
  longint watchdog_cycles;
  int unsigned reset_cycles;
  longint unsigned idle_limit;

  // host memory as the test's own writes must leave it
  byte unsigned expected_memory[NUM_PORTS][longint unsigned];
  bit track_memory;
  bit exact_memory;
  bit skip_memory[NUM_PORTS];

  // random requests
  int unsigned write_percent;
  int unsigned small_percent;
  int unsigned max_write;
  int unsigned max_read;
  int unsigned queue_depth;
  bit reads_status_free;

  // end of test leak checks
  string credit_leak_reason[NUM_PORTS];
  longint unsigned quarantine_wait;
  longint leak_cycles;

  // one round of a sweep, ended by the watchdog when it runs past its own limit. Passing rounds take at most about
  // 3,000 cycles, so a hung round ends the test at once instead of spending the drain limit at every later offset
  localparam longint unsigned ROUND_LIMIT = 20000;
  string step_name;
  longint step_start;
  longint step_limit;

  function new();
    watchdog_cycles = 100000;
    reset_cycles = 20;
    idle_limit = 20000;
    track_memory = 1'b0;
    exact_memory = 1'b1;
    write_percent = 60;
    small_percent = 20;
    max_write = 512;
    max_read = 512;
    queue_depth = 6;
    reads_status_free = 1'b0;
    quarantine_wait = 4096;
    leak_cycles = 0;
    step_limit = 0;
  endfunction

  function void begin_step(string what, longint limit);
    step_name = what;
    step_start = env.cycle;
    step_limit = limit;
  endfunction

  function void end_step();
    step_limit = 0;
  endfunction

  function bit step_overdue();
    return step_limit > 0 && env.cycle - step_start >= step_limit;
  endfunction

  // knobs that must be set before reset ends
  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  // checks of the test itself once traffic has drained
  virtual task final_checks();
    if (track_memory) begin
      check_expected_memory();
    end
  endtask

  localparam int unsigned CREDIT_QUIET_CYCLES = 64;
  localparam int unsigned CREDIT_SETTLE_LIMIT = 4096;
  localparam int unsigned SHORT_QUARANTINE_TIMEOUT = 28750;
  localparam int unsigned TRK_ALLOCATED_LSB = 0;
  localparam int unsigned TRK_QUARANTINE_LSB = 16;
  // data credits are compared in whole cells, because the buffer sizes a grant by the cells the credits
  // can bring, so a port can end up to three data credits above its earlier level
  localparam int unsigned CELL_CREDITS = 4;
  localparam string CLASS_NAMES[NUM_CLASSES] = '{"posted", "non-posted", "completion"};

  // a port that ends the test holding receive credits back, with the reason the log gives
  function void allow_credit_leak(int port, string reason);
    credit_leak_reason[port] = reason;
  endfunction

  function bit holds_credits(int port);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (env.controller[port].rx_hdr_avail[c] != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // once traffic has drained, every port holds the receive credits it advertised after reset, so every cell and
  // descriptor of its buffer is free, and no tracker holds an entry. Between the steps of a sweep the quarantine may
  // be left to the check at the end, because it lasts up to a timeout period after each purge
  task automatic check_leaks(bit wait_quarantine = 1'b1);
    longint start;
    bit quiet;
    logic [31:0] count[NUM_PORTS];
    logic [1:0] resp;
    bit held;
    bit shortened;
    bit retry;
    bit released[NUM_PORTS];
    longint granted[NUM_PORTS];

    // a port still contained gets its credits again only once management releases it
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (env.host[p].contained && credit_leak_reason[p] == "") begin
        env.wait_purge_done(p, 4 * CONTAINMENT_CYCLES, start);
        if (start < 0) begin
          kntb_error($sformatf("leak check: port %0d never reported its purge done", p));
        end
        $display("leak check: port %0d released at cycle %0d", p, env.cycle);
        released[p] = 1'b1;
        granted[p] = env.controller[p].last_credit_cycle;
        env.release_port(p);
      end
    end
    start = env.cycle;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (released[p] && env.controller[p].last_credit_cycle == granted[p] &&
             env.cycle - start < kntb_env::FIRST_CREDIT_LIMIT) begin
        wait_cycles(1);
      end
    end

    // a port that the test released just before gets its credits again within the first-credit limit
    start = env.cycle;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (credit_leak_reason[p] == "" && !env.host[p].contained && !holds_credits(p) &&
             env.cycle - start < kntb_env::FIRST_CREDIT_LIMIT) begin
        wait_cycles(1);
      end
    end

    // credit returns settle
    start = env.cycle;
    do begin
      quiet = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (env.controller[p].last_credit_cycle + CREDIT_QUIET_CYCLES > env.cycle) begin
          quiet = 1'b0;
        end
      end
      if (!quiet) begin
        wait_cycles(1);
      end
    end while (!quiet && env.cycle - start < CREDIT_SETTLE_LIMIT);

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (credit_leak_reason[p] != "") begin
        $display("leak check: receive credits of port %0d not checked, %s", p, credit_leak_reason[p]);
        continue;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (env.controller[p].rx_hdr_avail[c] != env.controller[p].advertised_hdr[c] ||
            env.controller[p].rx_data_avail[c] / CELL_CREDITS != env.controller[p].advertised_data[c] / CELL_CREDITS)
        begin
          kntb_error($sformatf("leak check: port %0d holds %0d header and %0d data credits of %s, %0d and %0d before",
                               p, env.controller[p].rx_hdr_avail[c], env.controller[p].rx_data_avail[c],
                               CLASS_NAMES[c], env.controller[p].advertised_hdr[c],
                               env.controller[p].advertised_data[c]));
        end
      end
    end

    // quarantined entries leave once their bytes arrive or one more timeout has passed
    start = env.cycle;
    shortened = 1'b0;
    do begin
      retry = 1'b0;
      forever begin
        held = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          env.mgmt.trk_count(p, count[p], resp);
          if (resp != kntb_mgmt::RESP_OKAY) begin
            kntb_error($sformatf("leak check: TRK_COUNT of port %0d could not be read (response %0d)", p, resp));
            return;
          end
          if (count[p][TRK_ALLOCATED_LSB+:9] != 0 || (wait_quarantine && count[p][TRK_QUARANTINE_LSB+:9] != 0)) begin
            held = 1'b1;
          end
        end
        if (!held || env.cycle - start >= quarantine_wait) begin
          break;
        end
        wait_cycles(256);
      end

      // quarantine ends one timeout period after the release, so a port whose entries are only in
      // quarantine gets the shortest period, and its entries must then leave within two such periods
      if (held && !shortened && wait_quarantine) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (count[p][TRK_ALLOCATED_LSB+:9] == 0 && count[p][TRK_QUARANTINE_LSB+:9] != 0) begin
            $display("leak check: TIMEOUT of port %0d set to %0d cycles for %0d quarantined entries", p,
                     SHORT_QUARANTINE_TIMEOUT, count[p][TRK_QUARANTINE_LSB+:9]);
            env.mgmt.timeout_cycles(p, SHORT_QUARANTINE_TIMEOUT);
            shortened = 1'b1;
          end
        end
        if (shortened) begin
          leak_cycles += 2 * SHORT_QUARANTINE_TIMEOUT + quarantine_wait;
          quarantine_wait += 2 * SHORT_QUARANTINE_TIMEOUT;
          retry = 1'b1;
        end
      end
    end while (retry);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (count[p][TRK_ALLOCATED_LSB+:9] != 0 || (wait_quarantine && count[p][TRK_QUARANTINE_LSB+:9] != 0)) begin
        kntb_error($sformatf("leak check: tracker %0d holds %0d allocated and %0d quarantined entries %0d cycles after the traffic drained",
                             p, count[p][TRK_ALLOCATED_LSB+:9], count[p][TRK_QUARANTINE_LSB+:9], env.cycle - start));
      end
    end
  endtask

  // destination and address that the default plan gives a host's bar2 or bar4 offset
  function void translate(int source, kntb_bar_e bar, longint unsigned offset, output int destination,
                          output longint unsigned addr);
    longint unsigned index;
    longint unsigned mask;
    if (bar == BAR_2) begin
      index = offset >> env.bar2_slot_log2;
      mask = (longint'(1) << env.bar2_slot_log2) - 1;
      destination = int'(index % NUM_PORTS);
      addr = kntb_env::bar2_target(source, destination) | (offset & mask);
    end else begin
      index = offset >> env.bar4_segment_log2;
      mask = (longint'(1) << env.bar4_segment_log2) - 1;
      destination = kntb_env::bar4_peer(source, int'(index));
      addr = env.bar4_target(source, int'(index)) | (offset & mask);
    end
  endfunction

  // a write whose effect on the destination the test predicts itself
  function kntb_tlp write_tracked(int source, kntb_bar_e bar, longint unsigned offset, byte unsigned data[$]);
    int destination;
    longint unsigned addr;
    translate(source, bar, offset, destination, addr);
    for (int i = 0; i < data.size(); i++) begin
      expected_memory[destination][addr+i] = data[i];
    end
    return env.host[source].write(bar, offset, data);
  endfunction

  // a requester that may send reads of up to 4 KB, changed only while it has nothing in flight
  function void allow_4k_reads(int port);
    kntb_port_cfg_t cfg;
    cfg = env.controller[port].cfg;
    cfg.max_read_request = 3'd5;
    env.set_port_cfg(port, cfg);
  endfunction

  function void check_expected_memory();
    longint unsigned addr;
    int unsigned mismatches;
    int unsigned extra;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mismatches = 0;
      extra = 0;
      if (skip_memory[p]) begin
        continue;
      end
      if (expected_memory[p].first(addr)) begin
        do begin
          if (!env.host[p].memory_written(addr) || env.host[p].memory[addr] != expected_memory[p][addr]) begin
            if (mismatches < 4) begin
              kntb_error($sformatf("host %0d byte at %h is %02h (%s), expected %02h", p, addr,
                                   env.host[p].memory_byte(addr),
                                   env.host[p].memory_written(addr) ? "written" : "never written",
                                   expected_memory[p][addr]));
            end
            mismatches++;
          end
        end while (expected_memory[p].next(addr));
      end
      if (exact_memory && env.host[p].memory.first(addr)) begin
        do begin
          if (!expected_memory[p].exists(addr)) begin
            if (extra < 4) begin
              kntb_error($sformatf("host %0d byte at %h was written by nobody's request", p, addr));
            end
            extra++;
          end
        end while (env.host[p].memory.next(addr));
      end
      if (mismatches + extra > 0) begin
        kntb_error($sformatf("host %0d memory: %0d bytes differ, %0d bytes written unexpectedly", p, mismatches,
                             extra));
      end
    end
  endfunction

  task automatic wait_cycles(longint unsigned count);
    env.wait_cycles(count);
  endtask

  // first receive credits on every port
  task automatic wait_credits();
    int waited;
    waited = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (env.controller[p].first_credit_cycle < 0 && waited < 2 * kntb_env::FIRST_CREDIT_LIMIT) begin
        wait_cycles(1);
        waited++;
      end
    end
  endtask

  task automatic wait_read(kntb_read entry, longint unsigned limit = 50000);
    longint unsigned waited;
    waited = 0;
    while (!entry.done && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!entry.done) begin
      kntb_error($sformatf("host %0d: read of %0d bytes at %h (tag %0d) not completed after %0d cycles", entry.port,
                           entry.size, entry.addr, entry.tag, limit));
    end
  endtask

  // a read that waits for a free tag
  task automatic read(int source, kntb_bar_e bar, longint unsigned offset, int unsigned size, output kntb_read entry);
    entry = env.host[source].read(bar, offset, size);
    while (entry == null) begin
      wait_cycles(1);
      entry = env.host[source].read(bar, offset, size);
    end
  endtask

  // keeps the host's send queue short so that tests do not run far ahead of the link
  task automatic throttle(int source, int unsigned depth = 8);
    while (env.controller[source].pending_count() >= depth) begin
      wait_cycles(1);
    end
  endtask

  task automatic wait_hosts_idle(longint unsigned limit = 50000);
    bit reached;
    env.wait_idle(limit, reached);
    if (!reached) begin
      kntb_error($sformatf("traffic did not drain within %0d cycles", limit));
      env.report_stuck();
    end
  endtask

  function int unsigned random_size(int unsigned maximum);
    if (kntb_controller::percent(small_percent)) begin
      return $urandom_range((maximum < 8) ? maximum : 8, 1);
    end
    return $urandom_range(maximum, 1);
  endfunction

  // host-side offset of size bytes toward a destination, inside one 4 KB page
  function longint unsigned random_offset(int source, int destination, kntb_bar_e bar, int unsigned size);
    longint unsigned start;
    int count;
    int segment;
    start = $urandom_range(PAGE_BYTES - size);
    if (bar == BAR_2) begin
      return env.bar2_offset(destination, longint'($urandom_range(15)) * PAGE_BYTES + start);
    end
    count = 0;
    while (env.bar4_segment_to(source, destination, count) >= 0) begin
      count++;
    end
    segment = env.bar4_segment_to(source, destination, $urandom_range(count - 1));
    return env.bar4_offset(segment, start);
  endfunction

  // shortens a request so that its dws fit in limit bytes
  static function int unsigned fit_dws(longint unsigned offset, int unsigned size, int unsigned limit);
    int unsigned lead;
    lead = int'(offset & 3);
    return (lead + size > limit) ? limit - lead : size;
  endfunction

  function int random_destination(int source, logic [NUM_PORTS-1:0] destinations);
    int choices[$];
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != source && destinations[d]) begin
        choices.push_back(d);
      end
    end
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  task automatic random_requests(int source, int count, logic [NUM_PORTS-1:0] destinations);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    int destination;
    int unsigned size;
    longint unsigned offset;
    int unsigned write_limit;
    int unsigned read_limit;

    // a host sends no more than its own max payload and max read request sizes
    write_limit = max_payload_bytes(env.controller[source].cfg.max_payload);
    write_limit = (max_write < write_limit) ? max_write : write_limit;
    read_limit = max_read_bytes(env.controller[source].cfg.max_read_request);
    read_limit = (max_read < read_limit) ? max_read : read_limit;
    for (int n = 0; n < count; n++) begin
      throttle(source, queue_depth);
      destination = random_destination(source, destinations);
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      if (kntb_controller::percent(write_percent)) begin
        size = random_size(write_limit);
        offset = random_offset(source, destination, bar, size);
        size = fit_dws(offset, size, write_limit);
        random_bytes(size, data);
        void'(write_tracked(source, bar, offset, data));
      end else begin
        size = random_size(read_limit);
        offset = random_offset(source, destination, bar, size);
        read(source, bar, offset, fit_dws(offset, size, read_limit), entry);
        entry.status_free = reads_status_free;
      end
    end
  endtask

  // backpressure and credit throttling on every port
  function void throttle_all(int unsigned ready_percent, int unsigned consume_percent, int unsigned idle_percent);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].ready_percent = ready_percent;
      env.controller[p].idle_percent = idle_percent;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.controller[p].consume_percent[c] = consume_percent;
      end
    end
  endfunction

  localparam logic [31:0] ID_VALUE = 32'h4B4E_5442;

  static function void random_bytes(int unsigned size, ref byte unsigned data[$]);
    data.delete();
    for (int i = 0; i < size; i++) begin
      data.push_back(8'($urandom));
    end
  endfunction

  // expected memory of a host, from what the test itself sent
  function void expect_memory(int port, longint unsigned addr, byte unsigned data[$], string what);
    for (int i = 0; i < data.size(); i++) begin
      if (!env.host[port].memory_written(addr + i) || env.host[port].memory_byte(addr + i) != data[i]) begin
        kntb_error($sformatf("%s: host %0d byte at %h is %02h, expected %02h", what, port, addr + i,
                             env.host[port].memory_byte(addr + i), data[i]));
        return;
      end
    end
  endfunction

  function void expect_untouched(int port, longint unsigned addr, int unsigned size, string what);
    for (int i = 0; i < size; i++) begin
      if (env.host[port].memory_written(addr + i)) begin
        kntb_error($sformatf("%s: host %0d byte at %h was written", what, port, addr + i));
        return;
      end
    end
  endfunction

  function void expect_read(kntb_read entry, kntb_cpl_status_e status, string what);
    if (!entry.done) begin
      kntb_error($sformatf("%s: read not completed", what));
    end else if (entry.status != status) begin
      kntb_error($sformatf("%s: read ended with %s, expected %s", what, entry.status.name(), status.name()));
    end
  endfunction

  // a write and a read back between every ordered pair, through both bars
  task automatic pair_check(string what, logic [NUM_PORTS-1:0] hosts = '1);
    byte unsigned data[$];
    kntb_read entries[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (s == d || !hosts[s] || !hosts[d]) begin
          continue;
        end
        for (int b = 0; b < 2; b++) begin
          bar = (b == 0) ? BAR_2 : BAR_4;
          random_bytes(48, data);
          offset = random_offset(s, d, bar, 48);
          void'(write_tracked(s, bar, offset, data));
          read(s, bar, offset, 48, entry);
          entry.check_data = 1'b1;
          entry.expect_data = data;
          entries.push_back(entry);
        end
      end
    end
    foreach (entries[i]) begin
      wait_read(entries[i]);
      expect_read(entries[i], CPL_SC, what);
    end
  endtask

  static function void dw_bytes(logic [31:0] value, ref byte unsigned data[$]);
    for (int i = 0; i < 4; i++) begin
      data.push_back(value[8*i+:8]);
    end
  endfunction

  // a bar0 read of one or two registers whose values the test knows
  task automatic bar0_read_expect(int source, int unsigned offset, logic [31:0] values[$], output kntb_read entry);
    byte unsigned expected[$];
    foreach (values[i]) begin
      dw_bytes(values[i], expected);
    end
    read(source, BAR_0, offset, 4 * values.size(), entry);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  // values of the identity registers that every port shows
  static function logic [31:0] port_info(int port);
    return 32'(port) | (32'(NUM_PORTS) << 4) | (32'(FW_ENTRIES) << 8) | (32'(BAR4_SEGMENTS) << 16);
  endfunction

  // the fill a host returns for memory nobody wrote
  static function void fill_bytes(int port, longint unsigned addr, int unsigned size, ref byte unsigned data[$]);
    data.delete();
    for (int i = 0; i < size; i++) begin
      data.push_back(memory_fill(port, addr + i));
    end
  endfunction
endclass
