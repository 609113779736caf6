// containment events under traffic of all four hosts, each measured against the reset-containment target
class kntb_test_contain_measure extends kntb_test_containment;
  localparam int unsigned PEER_BLOCKS = 'h4000;
  localparam int unsigned DB_OUT = 'h00;
  localparam int unsigned MSIX_TABLE = 'h3000;
  localparam longint unsigned MSI_BASE = 64'h0000_0000_FEE0_0000;
  localparam int unsigned MSI_WINDOW = 'h200;
  localparam int unsigned EVENT_KINDS = 3;
  localparam int unsigned SPLIT_POOL_CELLS = 64;
  // the shortest completion timeout, 50 us, after which entries that a containment left in quarantine are free
  // even when the reset completer never sends their bytes
  localparam int unsigned SHORT_TIMEOUT = 28750;

  longint worst[EVENT_KINDS];
  int unsigned measured_events[EVENT_KINDS];
  int unsigned doorbell_percent;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 300000;
    doorbell_percent = 0;
    quarantine_wait = SHORT_TIMEOUT + SHORT_TIMEOUT / 2;
    for (int k = 0; k < EVENT_KINDS; k++) begin
      worst[k] = 0;
      measured_events[k] = 0;
    end
  endfunction

  // slow hosts keep the queues toward every port deep, so that purges take long
  virtual function void configure();
    throttle_all(80, 50, 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(600, 1600);
      env.host[p].cpl_interleave_window = 16;
      env.host[p].split_percent = 60;
    end
  endfunction

  // the same writes and reads as keep_sending, with reads up to the host's own max read request size so that
  // smaller peers split them, and a doorbell now and then
  task automatic keep_sending_mixed(int source);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    int unsigned write_limit;
    int unsigned read_limit;
    int destination;
    while (sending[source]) begin
      throttle(source, 6);
      if (!sending[source]) begin
        break;
      end
      write_limit = max_payload_bytes(env.controller[source].cfg.max_payload);
      read_limit = max_read_bytes(env.controller[source].cfg.max_read_request);
      destination = random_destination(source, reachable);
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      if (kntb_controller::percent(doorbell_percent)) begin
        void'(env.host[source].write_dw(BAR_0, PEER_BLOCKS + 'h80 * destination + DB_OUT, $urandom() | 32'h1));
      end else if (kntb_controller::percent(50)) begin
        size = random_size(write_limit);
        offset = random_offset(source, destination, bar, size);
        random_bytes(fit_dws(offset, size, write_limit), data);
        void'(env.host[source].write(bar, offset, data));
      end else begin
        size = random_size(read_limit);
        offset = random_offset(source, destination, bar, size);
        entry = env.host[source].read(bar, offset, fit_dws(offset, size, read_limit));
        if (entry == null) begin
          wait_cycles(1);
          continue;
        end
        toward[destination].push_back(entry);
        if (unavailable[destination]) begin
          entry.status_free = 1'b1;
        end
      end
    end
  endtask

  function void start_mixed(logic [NUM_PORTS-1:0] sources);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sources[p] && !sending[p]) begin
        sending[p] = 1'b1;
        fork
          automatic int source = p;
          keep_sending_mixed(source);
        join_none
      end
    end
  endfunction

  // every vector of every host unmasked, so that each doorbell sends an interrupt write
  task automatic program_interrupts();
    kntb_port_cfg_t cfg;
    for (int h = 0; h < NUM_PORTS; h++) begin
      cfg = env.controller[h].cfg;
      cfg.msix_enable = 1'b1;
      cfg.msix_function_mask = 1'b0;
      env.set_port_cfg(h, cfg);
      env.model.allow_interrupts(h, MSI_BASE, MSI_WINDOW);
      for (int v = 0; v < 32; v++) begin
        throttle(h, 16);
        void'(env.host[h].write_dw(BAR_0, MSIX_TABLE + 16 * v, 32'(MSI_BASE + 16 * v)));
        void'(env.host[h].write_dw(BAR_0, MSIX_TABLE + 16 * v + 4, 32'h0));
        void'(env.host[h].write_dw(BAR_0, MSIX_TABLE + 16 * v + 8, 32'h00A0_0000 | (32'(h) << 8) | 32'(v)));
        void'(env.host[h].write_dw(BAR_0, MSIX_TABLE + 16 * v + 12, 32'h0));
      end
    end
    wait_hosts_idle();
  endtask

  // sizes that make peers split writes, reads and completions. Every host has the same read completion boundary,
  // because the host model checks that boundary on every piece but the last and knows nothing of held tails.
  function void random_sizes();
    kntb_port_cfg_t cfg;
    bit rcb_128;
    rcb_128 = 1'($urandom_range(1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg = env.controller[p].cfg;
      cfg.max_payload = 3'($urandom_range(2));
      cfg.max_read_request = 3'($urandom_range(3, 1));
      cfg.rcb_128 = rcb_128;
      env.set_port_cfg(p, cfg);
    end
  endfunction

  task automatic measure(int port, kntb_port_event_e kind, int unsigned flr_before, string what);
    measure_containment(port, kind, flr_before, what);
    expect_fenced(port, what);
    if (figure[port] > worst[kind]) begin
      worst[kind] = figure[port];
    end
    measured_events[kind]++;
  endtask

  // events on the listed ports, the first at once and each later one after its delay, every one measured
  task automatic events(int ports[$], kntb_port_event_e kinds[$], int unsigned delays[$], string what);
    int unsigned flr_before[NUM_PORTS];
    for (int i = 0; i < ports.size(); i++) begin
      flr_before[ports[i]] = env.controller[ports[i]].flr_done_count;
    end
    fork
      begin
        for (int i = 0; i < ports.size(); i++) begin
          automatic int n = i;
          fork
            begin
              wait_cycles(delays[n]);
              contain(ports[n], kinds[n]);
            end
          join_none
        end
        wait fork;
      end
    join
    fork
      begin
        for (int i = 0; i < ports.size(); i++) begin
          automatic int n = i;
          fork
            measure(ports[n], kinds[n], flr_before[ports[n]],
                    $sformatf("%s, %s of port %0d", what, kinds[n].name(), ports[n]));
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic readmit_all(int ports[$]);
    foreach (ports[i]) begin
      readmit(ports[i]);
      start_mixed(NUM_PORTS'(1) << ports[i]);
    end
  endtask

  function void report_worst();
    kntb_port_event_e kind;
    for (int k = 0; k < EVENT_KINDS; k++) begin
      kind = kntb_port_event_e'(k);
      if (measured_events[k] > 0) begin
        $display("worst containment figure, %s: %0d cycles over %0d events (limit %0d)", kind.name(), worst[k],
                 measured_events[k], CONTAINMENT_CYCLES);
      end
    end
  endfunction

  task automatic start_traffic();
    random_sizes();
    env.program_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.split_pool(p, SPLIT_POOL_CELLS);
      env.mgmt.timeout_cycles(p, SHORT_TIMEOUT);
    end
    wait_credits();
    reachable = '1;
  endtask

  task automatic stop_traffic(string what);
    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
    end
    wait_hosts_idle();
    pair_check({"after ", what});
    report_worst();
  endtask
endclass

// link down, hot reset and function-level reset at random times on random ports: one port, two ports in one
// cycle, an event during another port's purge and a second event on a port not yet released, each port
// released under the traffic of the others
class kntb_test_contain_random extends kntb_test_contain_measure;
  localparam int unsigned ROUNDS = 6;

  function new();
    super.new();
    doorbell_percent = 4;
  endfunction

  static function kntb_port_event_e random_kind();
    return kntb_port_event_e'($urandom_range(2));
  endfunction

  // a cause that is an event on a port whose own event left the pins in their event state
  static function kntb_port_event_e other_kind(kntb_port_event_e kind);
    return (kind == EVENT_HOT_RESET) ? EVENT_LINK_DOWN : EVENT_HOT_RESET;
  endfunction

  virtual task body();
    int ports[$];
    kntb_port_event_e kinds[$];
    int unsigned delays[$];
    int first;
    int second;
    int unsigned scenario;
    int unsigned later;
    string what;

    start_traffic();
    program_interrupts();
    start_mixed('1);
    for (int round = 0; round < ROUNDS; round++) begin
      wait_cycles($urandom_range(1500, 300));
      first = $urandom_range(NUM_PORTS - 1);
      second = (first + $urandom_range(NUM_PORTS - 1, 1)) % NUM_PORTS;
      scenario = $urandom_range(3);
      ports.delete();
      kinds.delete();
      delays.delete();
      ports.push_back(first);
      kinds.push_back(random_kind());
      delays.push_back(0);
      case (scenario)
        0: what = $sformatf("round %0d, one port", round);
        1: begin
          what = $sformatf("round %0d, two ports in one cycle", round);
          ports.push_back(second);
          kinds.push_back(random_kind());
          delays.push_back(0);
        end
        2: begin
          what = $sformatf("round %0d, an event during the purge of another port", round);
          ports.push_back(second);
          kinds.push_back(random_kind());
          delays.push_back($urandom_range(400, 40));
        end
        default: what = $sformatf("round %0d, a second event on a port not yet released", round);
      endcase
      $display("cycle %0d: %s", env.cycle, what);
      if (scenario == 3) begin
        later = $urandom_range(1500, 30);
        fork
          events(ports, kinds, delays, what);
          begin
            wait_cycles(later);
            raise_event(first, other_kind(kinds[0]));
          end
        join
      end else begin
        events(ports, kinds, delays, what);
      end
      wait_cycles($urandom_range(200));
      readmit_all(ports);
    end
    stop_traffic("random containment events");
  endtask
endclass

// two ports reset in one cycle, once for every event type and twice with each, so that the rotating start of the
// purges puts each port of a pair second
class kntb_test_contain_two_ports extends kntb_test_contain_measure;
  virtual task body();
    int ports[$];
    kntb_port_event_e kinds[$];
    int unsigned delays[$];
    kntb_port_event_e kind;
    string what;

    start_traffic();
    start_mixed('1);
    for (int round = 0; round < 2 * EVENT_KINDS; round++) begin
      kind = kntb_port_event_e'(round % EVENT_KINDS);
      wait_cycles(1500);
      ports = '{round % NUM_PORTS, (round + 2) % NUM_PORTS};
      kinds = '{kind, kind};
      delays = '{0, 0};
      what = $sformatf("%s of ports %0d and %0d in one cycle", kind.name(), ports[0], ports[1]);
      events(ports, kinds, delays, what);
      readmit_all(ports);
    end
    stop_traffic("events on two ports in one cycle");
  endtask
endclass

// an event on a second port while the purge of the first is running, once with every event type on both
class kntb_test_contain_during_purge extends kntb_test_contain_measure;
  localparam int unsigned PURGE_START = 18;

  virtual task body();
    int ports[$];
    kntb_port_event_e kinds[$];
    int unsigned delays[$];
    kntb_port_event_e kind;
    string what;

    start_traffic();
    start_mixed('1);
    for (int round = 0; round < 2 * EVENT_KINDS; round++) begin
      kind = kntb_port_event_e'(round % EVENT_KINDS);
      wait_cycles(1500);
      ports = '{(round + 1) % NUM_PORTS, (round + 3) % NUM_PORTS};
      kinds = '{kind, kind};
      delays = '{0, PURGE_START + $urandom_range(120, 20)};
      what = $sformatf("%s of port %0d during the purge of port %0d", kind.name(), ports[1], ports[0]);
      events(ports, kinds, delays, what);
      readmit_all(ports);
    end
    stop_traffic("events during the purge of another port");
  endtask
endclass
