class kntb_test_containment extends kntb_test;
  localparam int unsigned FENCE_MARGIN = 16;

  kntb_read toward[NUM_PORTS][$];
  longint unsigned credits_at_fence[NUM_PORTS];
  int unsigned transmitted_at_fence[NUM_PORTS];

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 200000;
  endfunction

  // a read whose destination the test remembers
  task automatic tracked_read(int source, kntb_bar_e bar, longint unsigned offset, int unsigned size,
                              output kntb_read entry);
    int destination;
    longint unsigned addr;
    translate(source, bar, offset, destination, addr);
    read(source, bar, offset, size, entry);
    toward[destination].push_back(entry);
  endtask

  task automatic traffic_toward(int source, int destination, int count);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    for (int n = 0; n < count; n++) begin
      bar = (n % 2 == 0) ? BAR_2 : BAR_4;
      size = random_size(256);
      offset = random_offset(source, destination, bar, size);
      if (n % 3 == 0) begin
        random_bytes(size, data);
        void'(write_tracked(source, bar, offset, data));
      end else begin
        tracked_read(source, bar, offset, size, entry);
      end
    end
  endtask

  // reads toward the contained port may still finish with data that was queued before the event
  function void release_expectations(int port);
    for (int i = 0; i < toward[port].size(); i++) begin
      toward[port][i].status_free = 1'b1;
    end
    skip_memory[port] = 1'b1;
  endfunction

  task automatic contain(int port, kntb_port_event_e kind);
    release_expectations(port);
    env.port_event(port, kind);
    wait_cycles(FENCE_MARGIN);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credits_at_fence[port] += env.controller[port].rx_hdr_total[c] + env.controller[port].rx_data_total[c];
    end
    transmitted_at_fence[port] = env.controller[port].tx_monitor.tlp_count;
  endtask

  // every read toward the port answered, exactly once, within the containment time
  task automatic expect_answered(int port, longint event_cycle, string what);
    longint unsigned deadline;
    deadline = event_cycle + CONTAINMENT_CYCLES;
    for (int i = 0; i < toward[port].size(); i++) begin
      while (!toward[port][i].done && env.cycle < deadline) begin
        wait_cycles(1);
      end
      if (!toward[port][i].done) begin
        kntb_error($sformatf("%s: read of host %0d toward host %0d (%0d bytes, tag %0d) not answered within %0d cycles",
                             what, toward[port][i].port, port, toward[port][i].size, toward[port][i].tag,
                             CONTAINMENT_CYCLES));
      end else if (!(toward[port][i].status inside {CPL_SC, CPL_CA})) begin
        kntb_error($sformatf("%s: read toward host %0d ended with %s", what, port, toward[port][i].status.name()));
      end
    end
  endtask

  function void expect_fenced(int port, string what);
    longint unsigned credits;
    credits = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      credits += env.controller[port].rx_hdr_total[c] + env.controller[port].rx_data_total[c];
    end
    if (credits != credits_at_fence[port]) begin
      kntb_error($sformatf("%s: port %0d returned receive credits after it was contained", what, port));
    end
    if (env.controller[port].tx_monitor.tlp_count > transmitted_at_fence[port]) begin
      kntb_error($sformatf("%s: port %0d sent %0d tlps to its host after it was contained", what, port,
                           env.controller[port].tx_monitor.tlp_count - transmitted_at_fence[port]));
    end
  endfunction
endclass

// a link down, a hot reset and a function-level reset, each on its own port, under traffic
class kntb_test_reset_containment extends kntb_test_containment;
  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(1000, 1600);
    end
  endfunction

  virtual task body();
    int ports[3] = '{3, 2, 1};
    kntb_port_event_e kinds[3] = '{EVENT_FLR, EVENT_HOT_RESET, EVENT_LINK_DOWN};
    logic [NUM_PORTS-1:0] alive;
    longint event_cycle;
    int unsigned flr_before;
    string what;
    int x;

    env.program_default();
    wait_credits();
    alive = '1;
    for (int n = 0; n < 3; n++) begin
      x = ports[n];
      what = $sformatf("%s of port %0d", kinds[n].name(), x);

      // reads toward x and from x are outstanding when it resets
      fork
        begin
          for (int s = 0; s < NUM_PORTS; s++) begin
            if (!alive[s]) begin
              continue;
            end
            for (int d = 0; d < NUM_PORTS; d++) begin
              if (d == s || !alive[d]) begin
                continue;
              end
              fork
                automatic int source = s;
                automatic int destination = d;
                traffic_toward(source, destination, (destination == x) ? 12 : 3);
              join_none
            end
          end
          wait fork;
        end
      join
      wait_cycles(600);

      flr_before = env.controller[x].flr_done_count;
      event_cycle = env.cycle;
      contain(x, kinds[n]);
      expect_answered(x, event_cycle, what);
      if (kinds[n] == EVENT_FLR && env.controller[x].flr_done_count != flr_before + 1) begin
        kntb_error($sformatf("%s: %0d flr done pulses", what, env.controller[x].flr_done_count - flr_before));
      end
      alive[x] = 1'b0;
      wait_hosts_idle();
      pair_check({"after ", what}, alive);
      expect_fenced(x, what);
    end
  endtask
endclass

// the target of a split read resets after answering its first sub-request
class kntb_test_containment_split_read extends kntb_test_containment;
  localparam int SOURCE = 0;
  localparam int TARGET = 3;
  localparam int unsigned READ_BYTES = 2048;

  virtual function void configure();
    allow_4k_reads(SOURCE);
    env.host[TARGET].set_latency(50, 50);
    env.host[TARGET].ignore_from = kntb_env::bar2_target(SOURCE, TARGET) + 512;
  endfunction

  virtual task body();
    kntb_read entry;
    longint event_cycle;
    env.program_default();
    env.mgmt.split_pool(TARGET, 64);
    wait_credits();
    tracked_read(SOURCE, BAR_2, env.bar2_offset(TARGET, 0), READ_BYTES, entry);
    for (int waited = 0; waited < 5000 && entry.data.size() < 512; waited++) begin
      wait_cycles(1);
    end
    if (entry.data.size() != 512) begin
      kntb_error($sformatf("the first sub-request delivered %0d bytes", entry.data.size()));
    end
    entry.expect_status = CPL_CA;
    entry.partial_ok = 1'b1;
    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    entry.status_free = 1'b0;
    expect_answered(TARGET, event_cycle, "split read toward a reset port");
    expect_read(entry, CPL_CA, "split read toward a reset port");
    expect_fenced(TARGET, "split read toward a reset port");
  endtask
endclass

// a completion held behind posted writes of the reset port must not be delivered as a success
class kntb_test_containment_stale_completion extends kntb_test_containment;
  localparam int REQUESTER = 0;
  localparam int TARGET = 3;

  virtual function void configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_P] = 4;
    env.host[TARGET].set_latency(20, 20);
  endfunction

  virtual task body();
    byte unsigned data[$];
    kntb_read entry;
    longint event_cycle;
    env.program_default();
    wait_credits();
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < 8; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    wait_cycles(200);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), 64, entry);
    wait_cycles(400);
    if (entry.done) begin
      kntb_error("the read completed ahead of the posted writes it was queued behind");
    end
    entry.expect_status = CPL_CA;
    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    entry.status_free = 1'b0;
    skip_memory[REQUESTER] = 1'b1;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, "completion behind purged writes");
    expect_read(entry, CPL_CA, "completion behind purged writes");
  endtask
endclass
