class kntb_test_bar0_flood extends kntb_test;
  localparam int MSIX_WRITES = 128;
  localparam int HELD_READS = 64;
  localparam int READER = 3;
  localparam int unsigned MSIX_PAGE = 'h3000;
  localparam int unsigned WEIGHT_BASE = 'h2000;

  bit polling;

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].two_start_percent = 100;
    end
  endfunction

  task automatic flood(int source);
    byte unsigned data[$];
    kntb_read entry;
    logic [31:0] weights[$];
    for (int n = 0; n < MSIX_WRITES; n++) begin
      throttle(source, 16);
      random_bytes((n % 3 == 0) ? 8 : 4, data);
      void'(env.host[source].write(BAR_0, MSIX_PAGE + 16 * (n % 32) + 4 * (n % 2), data));
    end

    // own scheduling weights, read back through bar0
    for (int s = 0; s < NUM_PORTS; s++) begin
      void'(env.host[source].write_dw(BAR_0, WEIGHT_BASE + 4 * s, 32'(1 + (source + s) % 15)));
    end
    for (int s = 0; s < NUM_PORTS; s += 2) begin
      weights.delete();
      weights.push_back(32'(1 + (source + s) % 15));
      weights.push_back(32'(1 + (source + s + 1) % 15));
      bar0_read_expect(source, WEIGHT_BASE + 4 * s, weights, entry);
    end
  endtask

  task automatic poll();
    logic [31:0] data;
    int unsigned count;
    count = 0;
    while (polling) begin
      env.mgmt.read_expect(20'h00000, ID_VALUE, '1, "MGMT_ID");
      env.mgmt.read_expect(kntb_mgmt::port_address(count % NUM_PORTS, 'h0004), port_info(count % NUM_PORTS), '1,
                           "BAR0_PORT_INFO");
      count++;
    end
  endtask

  virtual task body();
    byte unsigned data[$];
    kntb_read entries[$];
    kntb_read entry;
    logic [31:0] values[$];
    logic [31:0] weight;

    env.program_default();
    wait_credits();

    // four hosts and management at once
    polling = 1'b1;
    fork
      poll();
      begin
        fork
          begin
            for (int p = 0; p < NUM_PORTS; p++) begin
              fork
                automatic int source = p;
                flood(source);
              join_none
            end
            wait fork;
          end
        join
        wait_hosts_idle();
        polling = 1'b0;
      end
    join
    for (int d = 0; d < NUM_PORTS; d++) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        env.mgmt.read_expect(kntb_mgmt::port_address(d, WEIGHT_BASE + 4 * s), 32'(1 + (d + s) % 15), 32'hF,
                             "SCHED_WEIGHT");
      end
    end

    // bar0 reads of one host held behind peers' posted writes to it
    env.controller[READER].consume_percent[CLS_P] = 3;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == READER) begin
        continue;
      end
      for (int n = 0; n < 24; n++) begin
        random_bytes(256, data);
        void'(write_tracked(p, BAR_2, env.bar2_offset(READER, 'h1000 * n + 'h100 * p), data));
      end
    end
    wait_cycles(50);
    for (int n = 0; n < HELD_READS; n++) begin
      values.delete();
      if (n % 2 == 0) begin
        values.push_back(ID_VALUE);
        values.push_back(port_info(READER));
        bar0_read_expect(READER, 'h0000, values, entry);
      end else begin
        values.push_back(port_info(READER));
        bar0_read_expect(READER, 'h0004, values, entry);
      end
      entries.push_back(entry);
    end
    wait_cycles(2000);
    env.controller[READER].consume_percent[CLS_P] = 100;
    foreach (entries[i]) begin
      wait_read(entries[i]);
      expect_read(entries[i], CPL_SC, "held bar0 read");
    end
  endtask
endclass
