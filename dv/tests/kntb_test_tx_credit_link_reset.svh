// tlps whose first beat the controller of the watched port takes, by class and by the buffer they came from
class kntb_test_transmit_watch extends kntb_test_containment;
  int watched;
  longint unsigned taken_tlps[NUM_CLASSES];
  longint unsigned source_tlps[NUM_PORTS];
  longint unsigned source_bytes[NUM_PORTS];
  int unsigned unknown_source;
  // source of each read that the watched host sent, by tag, for the completions it gets back
  int tag_source[int];

  function new();
    super.new();
    track_memory = 1'b0;
    watched = 0;
  endfunction

  // the address plan puts the source in bits 31:28 of every translated address
  function int source_of(kntb_tlp_hdr_t hdr);
    if (hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) begin
      return tag_source.exists(int'(hdr.tag)) ? tag_source[int'(hdr.tag)] : -1;
    end
    if (hdr.addr[63:32] inside {32'h1, 32'h2}) begin
      return int'(hdr.addr[31:28]);
    end
    return -1;
  endfunction

  // sampled after the cycle loop has driven ready, as the controller model samples the beat
  task automatic watch_transmit();
    kntb_tlp_hdr_t hdr;
    kntb_class_e cls;
    int source;
    forever begin
      @(negedge env.sys.clk);
      #(0.3ns);
      if (env.sys.rst_n !== 1'b1 || env.port_vif[watched].tx_valid !== 1'b1 || !env.controller[watched].tx_ready_now)
      begin
        continue;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (env.port_vif[watched].tx_sop[slot] !== 1'b1) begin
          continue;
        end
        hdr = env.port_vif[watched].tx_hdr[slot];
        cls = tlp_class(hdr.tlp_type);
        taken_tlps[cls]++;
        source = source_of(hdr);
        if (source < 0 || source >= NUM_PORTS) begin
          unknown_source++;
          if (unknown_source <= 4) begin
            kntb_error($sformatf("port %0d transmit: no source known for %s tag %h addr %h", watched,
                                 hdr.tlp_type.name(), hdr.tag, hdr.addr));
          end
          continue;
        end
        source_tlps[source]++;
        source_bytes[source] += tlp_has_data(hdr.tlp_type) ? 4 * ((hdr.length == '0) ? 1024 : int'(hdr.length)) : 0;
      end
    end
  endtask

  function void start_watch(int port);
    watched = port;
    fork
      watch_transmit();
    join_none
  endfunction

  // a read of the watched host toward a peer, remembered by tag
  function kntb_read watched_read(int destination, kntb_bar_e bar, longint unsigned offset, int unsigned size);
    kntb_read entry;
    entry = env.host[watched].read(bar, offset, size);
    if (entry != null) begin
      tag_source[entry.tag] = destination;
    end
    return entry;
  endfunction
endclass

// hosts 0, 1 and 3 send writes and reads to host 2 and answer the reads of host 2, so every class flows toward
// port 2, which grants few credits. Port 2 stops taking beats for a while, so
// that granted tlps wait at the port, and then takes a link down or a hot reset, in turn over eight rounds. After
// each release every class toward port 2 must reach its rate from before the first event again, and while port 2
// then takes its tlps slowly the controller check must count no tlp sent beyond its grant
class kntb_test_tx_credit_link_reset extends kntb_test_transmit_watch;
  localparam int X = 2;
  localparam int unsigned ROUNDS = 8;
  // few credits, so that the credits alone set the rate toward port 2 and one credit lost shows in it
  localparam int unsigned HDR_CAPACITY = 4;
  localparam int unsigned POSTED_DATA_CAPACITY = 32;
  localparam int unsigned COMPLETION_DATA_CAPACITY = 32;
  localparam int unsigned READY_PERCENT = 100;
  localparam int unsigned WRITE_BYTES = 256;
  localparam int unsigned READ_BYTES = 128;
  localparam int unsigned SEND_DEPTH = 8;
  localparam int unsigned WARM_CYCLES = 1000;
  localparam int unsigned WINDOW_CYCLES = 3000;
  localparam int unsigned SETTLE_CYCLES = 600;
  localparam int unsigned HOLD_CYCLES = 24;
  localparam int unsigned SLOW_CYCLES = 2000;
  localparam int unsigned SLOW_CONSUME_PERCENT = 1;
  // data credits of a write and of a whole completion of this test
  localparam int SPENT_DATA[NUM_CLASSES] = '{16, 0, 8};
  // the slow phases must not block host 2 by its stall score
  localparam int unsigned STALL_NEVER = 'hFFFF;
  // each class after a release at no less than this share of its rate before the first event
  localparam real RATE_SHARE = 0.8;

  bit running;
  real reference_rate[NUM_CLASSES];

  virtual function void configure();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].tx_hdr_capacity[c] = HDR_CAPACITY;
    end
    env.controller[X].tx_data_capacity[CLS_P] = POSTED_DATA_CAPACITY;
    env.controller[X].tx_data_capacity[CLS_CPL] = COMPLETION_DATA_CAPACITY;
    env.controller[X].ready_percent = READY_PERCENT;
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(20, 80);
    end
  endfunction

  // a peer writes and reads toward host 2 in turn
  task automatic feed(int source);
    byte unsigned data[$];
    kntb_read entry;
    longint unsigned offset;
    int n;
    n = 0;
    while (running) begin
      throttle(source, SEND_DEPTH);
      if (!running) begin
        break;
      end
      offset = env.bar2_offset(X, 'h1000 * longint'(source) + (n % 8) * WRITE_BYTES);
      if (n % 2 == 0) begin
        random_bytes(WRITE_BYTES, data);
        void'(env.host[source].write(BAR_2, offset, data));
      end else begin
        entry = env.host[source].read(BAR_2, offset, READ_BYTES);
        if (entry == null) begin
          wait_cycles(1);
          continue;
        end
        entry.status_free = 1'b1;
        toward[X].push_back(entry);
      end
      n++;
    end
  endtask

  // host 2 reads from its peers while its port is available
  task automatic pull();
    kntb_read entry;
    int destination;
    int n;
    n = 0;
    while (running) begin
      throttle(X, SEND_DEPTH);
      if (!running) begin
        break;
      end
      if (env.host[X].contained) begin
        wait_cycles(1);
        continue;
      end
      destination = random_destination(X, '1);
      entry = watched_read(destination, BAR_2, env.bar2_offset(destination, 'h8000 + (n % 16) * READ_BYTES),
                           READ_BYTES);
      if (entry == null) begin
        wait_cycles(1);
        continue;
      end
      n++;
    end
  endtask

  // tlps of each class that port 2 took in a window, per thousand cycles
  task automatic measure_rates(output real rate[NUM_CLASSES]);
    longint unsigned start_count[NUM_CLASSES];
    start_count = taken_tlps;
    wait_cycles(WINDOW_CYCLES);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rate[c] = 1000.0 * real'(taken_tlps[c] - start_count[c]) / real'(WINDOW_CYCLES);
    end
  endtask

  // port 2 takes its tlps slowly for a while, so that the bridge spends the whole grant and a tlp sent beyond it is
  // seen by the credit check of the controller. Posted writes are slowed alone in the second half, because
  // completions of a pair cannot pass its posted writes
  task automatic spend_grant(string what);
    bit spent[NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      spent[c] = 1'b0;
    end
    for (int half = 0; half < 2; half++) begin
      env.controller[X].consume_percent[CLS_P] = (half == 1) ? SLOW_CONSUME_PERCENT : 100;
      env.controller[X].consume_percent[CLS_NP] = (half == 0) ? SLOW_CONSUME_PERCENT : 100;
      env.controller[X].consume_percent[CLS_CPL] = (half == 0) ? SLOW_CONSUME_PERCENT : 100;
      repeat (SLOW_CYCLES / 2) begin
        wait_cycles(1);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (env.controller[X].bridge_hdr_avail[c] <= 0 || env.controller[X].bridge_data_avail[c] < SPENT_DATA[c])
          begin
            spent[c] = 1'b1;
          end
        end
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].consume_percent[c] = 100;
      if (!spent[c]) begin
        kntb_error($sformatf("%s: the bridge never spent its %s credits toward port %0d, so the case was not reached",
                             what, CLASS_NAMES[c], X));
      end
    end
  endtask

  function string rate_text(real rate[NUM_CLASSES]);
    return $sformatf("posted %0.1f, non-posted %0.1f, completion %0.1f", rate[CLS_P], rate[CLS_NP], rate[CLS_CPL]);
  endfunction

  virtual task body();
    kntb_port_event_e kind;
    real rate[NUM_CLASSES];
    real worst_share;
    int unsigned violations_before;
    int unsigned flr_before;
    bit held_at_event;
    string what;

    env.program_default();
    env.mgmt.stall_threshold(X, STALL_NEVER);
    wait_credits();
    start_watch(X);
    running = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          feed(source);
        join_none
      end
    end
    fork
      pull();
    join_none
    wait_cycles(WARM_CYCLES);
    measure_rates(reference_rate);
    $display("tx credit link reset: rates toward port %0d before the first event, tlps per 1,000 cycles: %s", X,
             rate_text(reference_rate));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (reference_rate[c] == 0.0) begin
        kntb_error($sformatf("tx credit link reset: no %s tlp reached port %0d before the first event", CLASS_NAMES[c],
                             X));
      end
    end
    spend_grant("before the first event");

    worst_share = 1.0;
    for (int round = 0; round < ROUNDS; round++) begin
      kind = (round % 2 == 0) ? EVENT_LINK_DOWN : EVENT_HOT_RESET;
      what = $sformatf("%s of port %0d, round %0d", kind.name(), X, round);
      violations_before = env.controller[X].credit_violations;

      // granted tlps wait at the port when the event comes
      env.controller[X].ready_percent = 0;
      wait_cycles(HOLD_CYCLES);
      held_at_event = env.port_vif[X].tx_valid === 1'b1;
      flr_before = env.controller[X].flr_done_count;
      fork
        begin
          wait_cycles(2);
          env.controller[X].ready_percent = READY_PERCENT;
        end
      join_none
      contain(X, kind);
      measure_containment(X, kind, flr_before, what);
      expect_fenced(X, what);
      readmit(X);

      wait_cycles(SETTLE_CYCLES);
      measure_rates(rate);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (reference_rate[c] > 0.0 && rate[c] / reference_rate[c] < worst_share) begin
          worst_share = rate[c] / reference_rate[c];
        end
        if (rate[c] < RATE_SHARE * reference_rate[c]) begin
          kntb_error($sformatf("%s: %s tlps toward port %0d at %0.1f per 1,000 cycles after the release, below %0.0f%% of %0.1f",
                               what, CLASS_NAMES[c], X, rate[c], 100.0 * RATE_SHARE, reference_rate[c]));
        end
      end
      spend_grant(what);
      $display("tx credit link reset: %s, transmit %s at the event, %0d tlps sent without credits, rates after the release %s",
               what, held_at_event ? "offered and held" : "idle", env.controller[X].credit_violations -
               violations_before, rate_text(rate));
      if (env.controller[X].credit_violations != violations_before) begin
        kntb_error($sformatf("%s: the controller counted %0d tlps sent beyond its grant", what,
                             env.controller[X].credit_violations - violations_before));
      end
    end
    running = 1'b0;
    wait_hosts_idle();
    $display("tx credit link reset: %0d rounds, %0d tlps sent without credits, lowest rate after a release %0.1f%% of the rate before (bound %0.0f%%)",
             ROUNDS, env.controller[X].credit_violations, 100.0 * worst_share, 100.0 * RATE_SHARE);
    skip_memory = '{default: 1'b1};
  endtask
endclass
