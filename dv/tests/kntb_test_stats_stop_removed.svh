// hosts 1 to 3 write to host 0 and answer its reads with the queues toward port 0 kept full. Port 0 stops taking
// beats for a few cycles, so that granted tlps wait at the port, and then takes a function-level reset, over six
// rounds with a different stop each time. After each round has drained, every pair counter toward port 0 must equal
// the tlps and payload bytes whose first beat the controller of port 0 took
class kntb_test_stats_stop_removed extends kntb_test_transmit_watch;
  localparam int X = 0;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned STOP_CYCLES[ROUNDS] = '{0, 2, 5, 9, 17, 40};
  localparam int unsigned READY_PERCENT = 70;
  localparam int unsigned MAX_BYTES = 512;
  localparam int unsigned WRITE_DEPTH = 12;
  localparam int unsigned READ_DEPTH = 16;
  localparam int unsigned WARM_CYCLES = 1200;
  localparam int COUNTER_BYTES = 0;
  localparam int COUNTER_TLPS = 1;

  bit running;

  virtual function void configure();
    env.controller[X].ready_percent = READY_PERCENT;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        env.host[p].set_latency(20, 100);
      end
    end
  endfunction

  // dword-aligned writes of whole dwords, so that the payload bytes equal the bytes of the length field
  task automatic write_toward(int source);
    byte unsigned data[$];
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    while (running) begin
      throttle(source, WRITE_DEPTH);
      if (!running) begin
        break;
      end
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      size = 4 * $urandom_range(MAX_BYTES / 4, 1);
      offset = random_offset(source, X, bar, size) & ~longint'(3);
      random_bytes(size, data);
      void'(env.host[source].write(bar, offset, data));
    end
  endtask

  task automatic read_peers();
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    int destination;
    while (running) begin
      throttle(X, READ_DEPTH);
      if (!running) begin
        break;
      end
      if (env.host[X].contained) begin
        wait_cycles(1);
        continue;
      end
      destination = random_destination(X, '1);
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      size = 4 * $urandom_range(MAX_BYTES / 4, 1);
      offset = random_offset(X, destination, bar, size) & ~longint'(3);
      entry = watched_read(destination, bar, offset, size);
      if (entry == null) begin
        wait_cycles(1);
      end
    end
  endtask

  task automatic check_counters(string what);
    longint unsigned bytes;
    longint unsigned tlps;
    longint unsigned taken;

    // the watch itself against the transmit monitor, which counts every tlp that has ended
    taken = taken_tlps[CLS_P] + taken_tlps[CLS_NP] + taken_tlps[CLS_CPL];
    if (taken != env.controller[X].tx_monitor.tlp_count) begin
      kntb_error($sformatf("%s: %0d tlps started at port %0d and %0d ended", what, taken, X,
                           env.controller[X].tx_monitor.tlp_count));
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      env.mgmt.stats_read(s, X, COUNTER_BYTES, bytes);
      env.mgmt.stats_read(s, X, COUNTER_TLPS, tlps);
      $display("stats stop removed: %s, pair %0d to %0d counts %0d tlps and %0d bytes, port %0d took %0d and %0d", what,
               s, X, tlps, bytes, X, source_tlps[s], source_bytes[s]);
      if (tlps != source_tlps[s] || bytes != source_bytes[s]) begin
        kntb_error($sformatf("%s: pair %0d to %0d counts %0d tlps and %0d bytes, port %0d took %0d tlps and %0d bytes",
                             what, s, X, tlps, bytes, X, source_tlps[s], source_bytes[s]));
      end
    end
  endtask

  virtual task body();
    int unsigned flr_before;
    bit held_at_event;
    string what;

    env.program_default();
    wait_credits();
    start_watch(X);
    for (int round = 0; round < ROUNDS; round++) begin
      what = $sformatf("FLR of port %0d after a stop of %0d cycles, round %0d", X, STOP_CYCLES[round], round);
      running = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p != X) begin
          fork
            automatic int source = p;
            write_toward(source);
          join_none
        end
      end
      fork
        read_peers();
      join_none
      wait_cycles(WARM_CYCLES);

      // the event with granted tlps waiting at the port
      env.controller[X].ready_percent = 0;
      wait_cycles(STOP_CYCLES[round]);
      held_at_event = env.port_vif[X].tx_valid === 1'b1;
      fork
        begin
          wait_cycles(2);
          env.controller[X].ready_percent = READY_PERCENT;
        end
      join_none
      flr_before = env.controller[X].flr_done_count;
      contain(X, EVENT_FLR);
      measure_containment(X, EVENT_FLR, flr_before, what);
      running = 1'b0;
      wait_hosts_idle();
      $display("stats stop removed: %s, transmit %s at the event", what, held_at_event ? "offered and held" : "idle");
      check_counters(what);
      readmit(X);
    end
    wait_hosts_idle();
    check_counters("after the last release");
    skip_memory = '{default: 1'b1};
  endtask
endclass
