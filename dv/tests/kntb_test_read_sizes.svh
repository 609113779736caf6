// reads of 128 bytes to 4 KB for every pair of the completer's max read request size and the requester's max
// payload size, with completions split at random sizes and interleaved across tags
class kntb_test_read_sizes extends kntb_test;
  localparam int unsigned READS_PER_PAIR = 12;
  localparam int unsigned PIECE_CHOICES[5] = '{0, 64, 128, 256, 512};

  function new();
    super.new();
    watchdog_cycles = 400000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(20, 600);
      env.host[p].cpl_interleave_window = 32;
      env.host[p].cpl_queue_limit = 4;
    end
  endfunction

  // the completer splits at its boundary, at random sizes, or not at all. A piece limit below its own read
  // completion boundary cannot be kept, so a 128-byte boundary takes 128 bytes for the 64-byte choice.
  function void random_completer(int port);
    env.host[port].split_percent = $urandom_range(100);
    env.host[port].cpl_piece_max = PIECE_CHOICES[$urandom_range(4)];
    if (env.controller[port].cfg.rcb_128 && env.host[port].cpl_piece_max == 64) begin
      env.host[port].cpl_piece_max = 128;
    end
  endfunction

  function void set_sizes(int requester, int completer, int unsigned payload_code, int unsigned read_code);
    kntb_port_cfg_t cfg;
    cfg = env.controller[requester].cfg;
    cfg.max_read_request = 3'd5;
    cfg.max_payload = 3'(payload_code);
    cfg.rcb_128 = 1'($urandom_range(1));
    env.set_port_cfg(requester, cfg);
    cfg = env.controller[completer].cfg;
    cfg.max_read_request = 3'(read_code);
    cfg.rcb_128 = 1'($urandom_range(1));
    env.set_port_cfg(completer, cfg);
    random_completer(completer);
  endfunction

  // reads whose data is the completer's fill, from two requesters so that tags of both interleave
  task automatic read_burst(int requester, int completer, int count, ref kntb_read entries[$]);
    kntb_read entry;
    byte unsigned expected[$];
    longint unsigned offset;
    longint unsigned addr;
    int unsigned size;
    int destination;
    for (int n = 0; n < count; n++) begin
      throttle(requester, 4);
      size = $urandom_range(4096, 128);
      offset = longint'($urandom_range(255)) * PAGE_BYTES + $urandom_range(PAGE_BYTES - size);
      offset = env.bar2_offset(completer, offset);
      translate(requester, BAR_2, offset, destination, addr);
      read(requester, BAR_2, offset, size, entry);
      fill_bytes(completer, addr, size, expected);
      entry.check_data = 1'b1;
      entry.expect_data = expected;
      entries.push_back(entry);
    end
  endtask

  virtual task body();
    kntb_read entries[$];
    env.program_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.split_pool(p, 128);
    end
    wait_credits();
    for (int read_code = 0; read_code <= 5; read_code++) begin
      for (int payload_code = 0; payload_code <= 2; payload_code++) begin
        // the header is changed only while no traffic is in flight
        wait_hosts_idle();
        set_sizes(0, 1, payload_code, read_code);
        set_sizes(2, 1, payload_code, read_code);
        wait_cycles(16);
        $display("reads with max read request %0d bytes toward port 1 and max payload %0d bytes at ports 0 and 2",
                 kntb_ref_model::read_request_bytes(3'(read_code)), kntb_ref_model::payload_bytes(3'(payload_code)));
        fork
          read_burst(0, 1, READS_PER_PAIR, entries);
          read_burst(2, 1, READS_PER_PAIR / 2, entries);
        join
      end
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 40000);
      expect_read(entries[i], CPL_SC, "read of the size sweep");
    end
  endtask
endclass

// completions re-split up to a 4 KB boundary while completions of other tags interleave
class kntb_test_completion_4k extends kntb_test;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int OTHER = 3;

  function new();
    super.new();
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[REQUESTER].cfg;
    cfg.max_payload = 3'd0;
    cfg.rcb_128 = 1'b0;
    env.controller[REQUESTER].cfg = cfg;
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd5;
    cfg.max_payload = 3'd2;
    cfg.rcb_128 = 1'b1;
    env.controller[COMPLETER].cfg = cfg;
    allow_4k_reads(REQUESTER);
    allow_4k_reads(OTHER);
    env.host[COMPLETER].split_percent = 100;
    env.host[COMPLETER].cpl_interleave_window = 64;
    env.host[COMPLETER].set_latency(50, 800);
  endfunction

  task automatic page_read(int requester, longint unsigned offset, int unsigned size, ref kntb_read entries[$]);
    kntb_read entry;
    byte unsigned expected[$];
    longint unsigned addr;
    int destination;
    translate(requester, BAR_2, env.bar2_offset(COMPLETER, offset), destination, addr);
    read(requester, BAR_2, env.bar2_offset(COMPLETER, offset), size, entry);
    fill_bytes(COMPLETER, addr, size, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
    entries.push_back(entry);
  endtask

  virtual task body();
    kntb_read entries[$];
    int unsigned size;
    env.program_default();
    wait_credits();
    for (int n = 0; n < 48; n++) begin
      // every read ends on a 4 KB boundary, from an address off the completion boundaries
      size = (n % 4 == 0) ? PAGE_BYTES : $urandom_range(PAGE_BYTES - 1, 200);
      throttle(REQUESTER, 4);
      page_read(REQUESTER, longint'(n + 1) * PAGE_BYTES - size, size, entries);
      throttle(OTHER, 4);
      page_read(OTHER, 'h80000 + longint'(n) * PAGE_BYTES + $urandom_range(255), $urandom_range(1024, 64), entries);
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 40000);
      expect_read(entries[i], CPL_SC, "read up to a 4 KB boundary");
    end
  endtask
endclass

// 4 KB reads split at a max read request size of 512 bytes, held to the split-read pool bound
class kntb_test_read_throughput_split extends kntb_test_read_throughput;
  int unsigned pool_cells;

  // the reads still in flight when the window closes drain at the measured rate
  function new();
    super.new();
    read_bytes = 4096;
    idle_limit = 150000;
    pool_cells = 128;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    super.configure();
    allow_4k_reads(REQUESTER);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd2;
    env.controller[COMPLETER].cfg = cfg;
  endfunction

  virtual task setup_bridge();
    super.setup_bridge();
    env.mgmt.split_pool(COMPLETER, pool_cells);
  endtask

  // pool bytes per completion latency, capped at the completion beat rate; a cell is one beat
  virtual function real target_fraction();
    real bound;
    bound = real'(pool_cells) / real'(FIXED_LATENCY_1US5);
    $display("split-read pool of %0d cells: bound %.4f of the completion path", pool_cells, bound);
    return TARGET * ((bound < 1.0) ? bound : 1.0);
  endfunction
endclass

// the same with the largest split-read pool; a larger write is held at that size
class kntb_test_read_throughput_split_max extends kntb_test_read_throughput_split;
  localparam int unsigned SPLIT_POOL_MAX = 172;
  localparam int unsigned SPLIT_POOL_FIELD_MAX = 1023;

  function new();
    super.new();
    pool_cells = SPLIT_POOL_MAX;
  endfunction

  virtual task setup_bridge();
    logic [31:0] value;
    super.setup_bridge();
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_FIELD_MAX);
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(COMPLETER) + 'h2C), value);
    if (value != SPLIT_POOL_MAX) begin
      kntb_error($sformatf("SPLIT_POOL of port %0d reads %0d after a write of %0d, expected %0d", COMPLETER, value,
                           SPLIT_POOL_FIELD_MAX, SPLIT_POOL_MAX));
    end
  endtask
endclass

// random traffic with a random configuration header on every port: payload sizes, read sizes and boundaries
class kntb_test_random_config extends kntb_test;
  function new();
    super.new();
    track_memory = 1'b1;
    max_read = 4096;
    watchdog_cycles = 300000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.randomize_port_cfg(p);
      env.host[p].set_latency(20, 1000);
      env.host[p].cpl_interleave_window = 16;
      env.host[p].split_percent = $urandom_range(100);
      $display("port %0d: max payload code %0d, max read request code %0d, 128-byte boundary %0d", p,
               env.controller[p].cfg.max_payload, env.controller[p].cfg.max_read_request,
               env.controller[p].cfg.rcb_128);
    end
  endfunction

  virtual task body();
    env.program_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.split_pool(p, 128);
    end
    wait_credits();
    fork
      random_requests(0, 150, 4'hF);
      random_requests(1, 150, 4'hF);
      random_requests(2, 150, 4'hF);
      random_requests(3, 150, 4'hF);
    join
  endtask
endclass

// random traffic under random configuration headers, with completers that answer some reads with UR or CA and
// poison the data of others, so that errors and poisoned data meet split reads, re-split completions and joins
class kntb_test_random_split_errors extends kntb_test_random_config;
  localparam int unsigned ERROR_PERCENT = 4;
  localparam int unsigned POISON_PERCENT = 4;

  function new();
    super.new();
    reads_status_free = 1'b1;
  endfunction

  virtual function void configure();
    super.configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].error_percent = ERROR_PERCENT;
      env.host[p].poison_percent = POISON_PERCENT;
    end
  endfunction
endclass

// the same under backpressure and trickled credits on every port
class kntb_test_split_backpressure extends kntb_test_random_split_errors;
  virtual function void configure();
    super.configure();
    throttle_all(35, 30, 20);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].gap_percent = 20;
      env.controller[p].two_start_percent = 70;
      env.controller[p].tx_hdr_capacity[CLS_NP] = 2;
      env.controller[p].tx_hdr_capacity[CLS_CPL] = 4;
      env.controller[p].tx_data_capacity[CLS_CPL] = 64;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.controller[p].return_percent[c] = 25;
      end
    end
  endfunction
endclass

// the pair counters of bytes and tlps against the reference model, and the credit-stall counters toward a host
// with infinite credits and toward one that withholds posted credits for a while
class kntb_test_pair_counters extends kntb_test;
  localparam int OPEN_HOST = 0;
  localparam int SLOW_HOST = 3;
  localparam int unsigned WITHHOLD_CYCLES = 1500;

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[OPEN_HOST].tx_hdr_infinite[c] = 1'b1;
      env.controller[OPEN_HOST].tx_data_infinite[c] = 1'b1;
    end

    // few posted credits, so that the writes of the withheld window surely run out of them
    env.controller[SLOW_HOST].tx_hdr_capacity[CLS_P] = 4;
    env.controller[SLOW_HOST].tx_data_capacity[CLS_P] = 64;
  endfunction

  virtual task body();
    longint unsigned value;
    longint unsigned expected;
    kntb_read entry;

    env.program_default();
    wait_credits();
    fork
      random_requests(0, 120, 4'hF);
      random_requests(1, 120, 4'hF);
      random_requests(2, 120, 4'hF);
      random_requests(3, 120, 4'hF);
      begin
        wait_cycles(300);
        env.controller[SLOW_HOST].withhold[CLS_P] = 1'b1;
        wait_cycles(WITHHOLD_CYCLES);
        env.controller[SLOW_HOST].withhold[CLS_P] = 1'b0;
      end
    join
    for (int p = 0; p < NUM_PORTS; p++) begin
      bar0_read_expect(p, 'h0, '{ID_VALUE}, entry);
    end
    wait_hosts_idle();
    wait_cycles(100);

    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        env.mgmt.pair_counter(s, d, 0, value);
        expected = env.model.stat_bytes[s][d];
        if (value != expected) begin
          kntb_error($sformatf("bytes from %0d to %0d: counter %0d, model %0d", s, d, value, expected));
        end
        env.mgmt.pair_counter(s, d, 1, value);
        expected = env.model.stat_tlps[s][d];
        if (value != expected) begin
          kntb_error($sformatf("tlps from %0d to %0d: counter %0d, model %0d", s, d, value, expected));
        end
        env.mgmt.pair_counter(s, d, 2, value);
        if (d == OPEN_HOST && value != 0) begin
          kntb_error($sformatf("credit-stall cycles from %0d to host %0d with infinite credits: %0d", s, d, value));
        end
        if (d == SLOW_HOST && s != d && value == 0) begin
          kntb_error($sformatf("no credit-stall cycles from %0d to host %0d that withheld posted credits", s, d));
        end
        $display("pair %0d to %0d: %0d bytes, %0d tlps, %0d credit-stall cycles", s, d, env.model.stat_bytes[s][d],
                 env.model.stat_tlps[s][d], value);
      end
    end
  endtask
endclass
