// pair counters after traffic that is never split, so that the test counts its pieces itself
class kntb_test_stats_counters extends kntb_test;
  localparam int unsigned REQUESTS = 150;
  localparam int unsigned MAX_BYTES = 512;
  localparam int SLOW_HOST = 3;
  localparam int QUIET_SOURCE = 0;
  localparam int QUIET_DESTINATION = 1;
  localparam int COUNTER_BYTES = 0;
  localparam int COUNTER_TLPS = 1;
  localparam int COUNTER_STALLS = 2;

  longint unsigned tlps[NUM_PORTS][NUM_PORTS];
  longint unsigned bytes[NUM_PORTS][NUM_PORTS];
  bit traffic_done;

  function new();
    super.new();
    watchdog_cycles = 300000;
    track_memory = 1'b1;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].split_percent = 0;
    end

    // the slow host keeps its peers waiting for its credits
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[SLOW_HOST].consume_percent[c] = 10;
      env.controller[SLOW_HOST].tx_hdr_capacity[c] = 4;
      env.controller[SLOW_HOST].tx_data_capacity[c] = 64;
    end
  endfunction

  function void count(int source, int destination, int unsigned payload);
    tlps[source][destination]++;
    bytes[source][destination] += payload;
  endfunction

  // no traffic at all on the quiet pair, so its stall counter must stay zero as well
  function int pick_destination(int source);
    int destination;
    do begin
      destination = $urandom_range(NUM_PORTS - 1);
    end while (destination == source || (source == QUIET_SOURCE && destination == QUIET_DESTINATION));
    return destination;
  endfunction

  task automatic traffic(int source);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    int destination;
    int unsigned size;
    longint unsigned offset;
    int choice;

    for (int n = 0; n < REQUESTS; n++) begin
      throttle(source, queue_depth);
      destination = pick_destination(source);
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      size = 4 * $urandom_range(MAX_BYTES / 4, 1);
      offset = random_offset(source, destination, bar, size) & ~longint'(3);
      choice = $urandom_range(99);
      if (choice < 55) begin
        random_bytes(size, data);
        void'(write_tracked(source, bar, offset, data));
        count(source, destination, size);
      end else if (choice < 90 && !(destination == QUIET_SOURCE && source == QUIET_DESTINATION)) begin
        read(source, bar, offset, size, entry);
        count(source, destination, 0);
        count(destination, source, size);
      end else if (choice < 96) begin
        size = $urandom_range(2, 1);
        read(source, BAR_0, 'h0000, 4 * size, entry);
        count(source, source, 4 * size);
      end else begin
        // a read through the own bar2 slot misses and is answered with unsupported request
        read(source, BAR_2, env.bar2_offset(source, 'h100), 16, entry);
        entry.expect_status = CPL_UR;
        count(source, source, 0);
      end
    end
  endtask

  // a counter read as low then high word never goes backwards while traffic runs
  task automatic watch_counter(int source, int destination, int counter);
    longint unsigned previous;
    longint unsigned value;
    previous = 0;
    while (!traffic_done) begin
      env.mgmt.stats_read(source, destination, counter, value);
      if (value < previous) begin
        kntb_error($sformatf("counter %0d of pair %0d to %0d went back from %0d to %0d", counter, source,
                             destination, previous, value));
      end
      previous = value;
      wait_cycles($urandom_range(50, 5));
    end
  endtask

  virtual task body();
    longint unsigned value;
    longint unsigned start_cycle;
    longint unsigned stalls_to_slow;
    logic [1:0] response;

    env.program_default();
    wait_credits();
    start_cycle = env.cycle;
    traffic_done = 1'b0;
    fork
      begin
        fork
          traffic(0);
          traffic(1);
          traffic(2);
          traffic(3);
        join
        wait_hosts_idle();
        traffic_done = 1'b1;
      end
      watch_counter(1, SLOW_HOST, COUNTER_BYTES);
      watch_counter(2, SLOW_HOST, COUNTER_STALLS);
    join
    wait_cycles(20);

    stalls_to_slow = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        env.mgmt.stats_read(s, d, COUNTER_BYTES, value);
        if (value != bytes[s][d]) begin
          kntb_error($sformatf("payload bytes of pair %0d to %0d: %0d, expected %0d", s, d, value, bytes[s][d]));
        end
        env.mgmt.stats_read(s, d, COUNTER_TLPS, value);
        if (value != tlps[s][d]) begin
          kntb_error($sformatf("tlps of pair %0d to %0d: %0d, expected %0d", s, d, value, tlps[s][d]));
        end
        env.mgmt.stats_read(s, d, COUNTER_STALLS, value);
        if (value > env.cycle - start_cycle) begin
          kntb_error($sformatf("credit-stall cycles of pair %0d to %0d: %0d, more than the %0d cycles of traffic", s,
                               d, value, env.cycle - start_cycle));
        end
        if (tlps[s][d] == 0 && value != 0) begin
          kntb_error($sformatf("credit-stall cycles of pair %0d to %0d: %0d on a pair that carried nothing", s, d,
                               value));
        end
        if (d == SLOW_HOST && s != d) begin
          stalls_to_slow += value;
        end
      end
    end
    if (stalls_to_slow == 0) begin
      kntb_error($sformatf("no credit-stall cycle counted toward host %0d, which returns its credits slowly",
                           SLOW_HOST));
    end

    // the counters take no writes, and the gap after each pair's counters answers with an error
    env.mgmt.write_resp(kntb_mgmt::stats_address(2, 0, COUNTER_TLPS), 32'hFFFF_FFFF, 4'hF, response);
    env.mgmt.stats_read(2, 0, COUNTER_TLPS, value);
    if (value != tlps[2][0]) begin
      kntb_error($sformatf("tlps of pair 2 to 0 changed by a write: %0d, expected %0d", value, tlps[2][0]));
    end
    env.mgmt.read_check(kntb_mgmt::stats_address(1, 2, 3), "counter 3, which does not exist");
  endtask
endclass
