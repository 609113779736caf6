class kntb_env;
  localparam int unsigned FIRST_CREDIT_LIMIT = 1024;
  localparam int unsigned SEGMENTS_PROGRAMMED = 16;

  virtual kntb_sys_if sys;
  virtual kntb_port_if port_vif[NUM_PORTS];
  kntb_controller controller[NUM_PORTS];
  kntb_host host[NUM_PORTS];
  kntb_beat_monitor rx_monitor[NUM_PORTS];
  kntb_mgmt mgmt;
  kntb_ref_model model;

  longint cycle;
  longint release_cycle;
  process run_process;
  bit credit_late_reported[NUM_PORTS];
  bit trace;
  // tlps each port received, kept while the test asks for them
  bit log_rx[NUM_PORTS];
  kntb_tlp rx_log[NUM_PORTS][$];

  // address plan
  int unsigned bar2_slot_log2;
  int unsigned bar4_segment_log2;

  function new(virtual kntb_sys_if sys, virtual kntb_port_if port_vif[NUM_PORTS], virtual kntb_mgmt_if mgmt_vif);
    this.sys = sys;
    this.port_vif = port_vif;
    for (int p = 0; p < NUM_PORTS; p++) begin
      controller[p] = new(port_vif[p], p);
      host[p] = new(p, controller[p]);
      rx_monitor[p] = new($sformatf("port %0d receive", p), p);
    end
    mgmt = new(mgmt_vif);
    cycle = 0;
    release_cycle = -1;
    run_process = null;
    trace = $test$plusargs("TRACE");
    bar2_slot_log2 = 20;
    bar4_segment_log2 = 12;
    new_model();
  endfunction

  function void new_model();
    model = new();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model.host[p] = host[p];
    end
    mgmt.model = model;
  endfunction

  function void send_port_cfg();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model.port_cfg(p, controller[p].cfg);
    end
  endfunction

  function void set_port_cfg(int port, kntb_port_cfg_t cfg);
    controller[port].cfg = cfg;
    model.port_cfg(port, cfg);
  endfunction

  // every model starts from reset together with the bridge
  function void reset_models();
    for (int p = 0; p < NUM_PORTS; p++) begin
      controller[p].reset_state();
      host[p].reset_state();
      host[p].clear_memory();
      rx_monitor[p].reset();
      credit_late_reported[p] = 1'b0;
    end
    // the first credits are timed from the coming release, not from an earlier one
    release_cycle = -1;
    new_model();
    send_port_cfg();
  endfunction

  task automatic start();
    mgmt.idle_signals();
    for (int p = 0; p < NUM_PORTS; p++) begin
      drive_idle(p);
      credit_late_reported[p] = 1'b0;
    end
    send_port_cfg();
    fork
      run();
    join_none
  endtask

  function void drive_idle(int p);
    port_vif[p].rx_valid = 1'b0;
    port_vif[p].rx_data = '0;
    port_vif[p].rx_sop = '0;
    port_vif[p].rx_hdr = '0;
    port_vif[p].rx_bar_hit = '0;
    port_vif[p].tx_ready = 1'b0;
    port_vif[p].tx_credit = '0;
    port_vif[p].tx_credit_infinite = '0;
    port_vif[p].port_cfg = controller[p].cfg;
    port_vif[p].link_up = 1'b1;
    port_vif[p].hot_reset = 1'b0;
    port_vif[p].flr = 1'b0;
  endfunction

  task automatic reset_for(int unsigned cycles);
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    wait_cycles(cycles);
    release_reset();
  endtask

  // released just after a falling edge, so the cycle loop sees the release one cycle later in every
  // simulator; the first rising edge after that is the second edge with rst_n high
  task automatic release_reset();
    @(negedge sys.clk);
    #(0.1ns);
    sys.rst_n = 1'b1;
  endtask

  // rst_n is asserted at an arbitrary point inside a cycle, because it is asynchronous
  task automatic assert_reset_async();
    int unsigned skew;
    skew = $urandom_range(1600, 100);
    @(posedge sys.clk);
    #(skew * 1ps);
    sys.rst_n = 1'b0;
  endtask

  task automatic wait_cycles(longint unsigned count);
    repeat (count) begin
      @(negedge sys.clk);
    end
  endtask

  task automatic settle();
    #(0.2ns);
  endtask

  task automatic run();
    kntb_tlp done[$];
    kntb_tlp consumed[$];
    bit was_in_reset;
    was_in_reset = 1'b1;
    run_process = process::self();
    forever begin
      @(negedge sys.clk);
      cycle++;
      model.set_cycle(cycle);

      // reset edges seen by the models
      if (sys.rst_n === 1'b1 && was_in_reset) begin
        release_cycle = cycle;
        for (int p = 0; p < NUM_PORTS; p++) begin
          controller[p].reset_release_cycle = cycle;
        end
      end
      was_in_reset = (sys.rst_n !== 1'b1);

      // drive
      for (int p = 0; p < NUM_PORTS; p++) begin
        host[p].step(cycle);
        controller[p].drive_rx(cycle);
        controller[p].drive_tx(cycle);
      end
      settle();

      // sample what the next rising edge transfers, transmit side first
      for (int p = 0; p < NUM_PORTS; p++) begin
        done.delete();
        controller[p].sample_tx(cycle, done);
        foreach (done[i]) begin
          if (trace) begin
            $display("transmit %s", done[i].sprint());
          end
          model.observe_tx(done[i]);
          host[p].receive(done[i]);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        sample_rx(p);
        controller[p].sample_rx_credit(cycle);
        consumed.delete();
        controller[p].consume(consumed);
        check_first_credit(p);
      end
      mgmt.check_cycle(cycle);
    end
  endtask

  function void sample_rx(int p);
    kntb_tlp done[$];
    if (port_vif[p].rx_valid !== 1'b1 || sys.rst_n !== 1'b1) begin
      return;
    end
    rx_monitor[p].take_beat(port_vif[p].rx_data, port_vif[p].rx_sop, port_vif[p].rx_hdr, port_vif[p].rx_bar_hit,
                            cycle, done);
    foreach (done[i]) begin
      if (trace) begin
        $display("receive %s", done[i].sprint());
      end
      if (log_rx[p]) begin
        rx_log[p].push_back(done[i]);
      end
      model.observe_rx(done[i]);
    end
  endfunction

  function void check_first_credit(int p);
    if (sys.rst_n !== 1'b1 || release_cycle < 0 || credit_late_reported[p]) begin
      return;
    end
    if (controller[p].first_credit_cycle < 0 && cycle - release_cycle > FIRST_CREDIT_LIMIT) begin
      credit_late_reported[p] = 1'b1;
      kntb_error($sformatf("port %0d: no receive credits %0d cycles after the release at cycle %0d",
                           p, FIRST_CREDIT_LIMIT, release_cycle));
    end
  endfunction

  // address plan: source s reaches peer d through bar2 slot d and through bar4 segments
  function longint unsigned bar2_offset(int destination, longint unsigned offset);
    return (longint'(destination) << bar2_slot_log2) + offset;
  endfunction

  static function longint unsigned bar2_target(int source, int destination);
    return 64'h0000_0001_0000_0000 + longint'(source) * 64'h1000_0000 + longint'(destination) * 64'h0400_0000;
  endfunction

  function longint unsigned bar4_offset(int segment, longint unsigned offset);
    return (longint'(segment) << bar4_segment_log2) + offset;
  endfunction

  static function int bar4_peer(int source, int segment);
    return (source + 1 + segment % (NUM_PORTS - 1)) % NUM_PORTS;
  endfunction

  function longint unsigned bar4_target(int source, int segment);
    return 64'h0000_0002_0000_0000 + longint'(source) * 64'h1000_0000 + (longint'(segment) << bar4_segment_log2);
  endfunction

  // segment of source s that leads to peer d, the n-th of them
  function int bar4_segment_to(int source, int destination, int n);
    int found;
    found = 0;
    for (int segment = 0; segment < SEGMENTS_PROGRAMMED; segment++) begin
      if (bar4_peer(source, segment) == destination) begin
        if (found == n) begin
          return segment;
        end
        found++;
      end
    end
    return -1;
  endfunction

  // partitions open, bar2 windows to every peer and the first bar4 segments of every port
  task automatic program_default(logic [NUM_PORTS-1:0] partition_mask[NUM_PORTS] = '{default: 4'hF});
    for (int s = 0; s < NUM_PORTS; s++) begin
      mgmt.partition(s, partition_mask[s] & ~(4'b1 << s));
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (bar2_slot_log2 != 20) begin
        mgmt.bar2_slot_log2(s, bar2_slot_log2);
      end
      if (bar4_segment_log2 != 12) begin
        mgmt.bar4_segment_log2(s, bar4_segment_log2);
      end
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (d != s) begin
          mgmt.bar2_window(s, d, bar2_target(s, d));
        end
      end
      mgmt.bar2_enable(s, ~(4'b1 << s));
      for (int i = 0; i < SEGMENTS_PROGRAMMED; i++) begin
        mgmt.segment(s, i, bar4_peer(s, i), bar4_target(s, i));
      end
    end
  endtask

  // a link down, hot reset or function-level reset of one port; its host forgets every request
  task automatic port_event(int port, kntb_port_event_e kind);
    controller[port].drop_pending();
    controller[port].restart_rx();
    if (!controller[port].keep_credits) begin
      rx_monitor[port].reset();
    end
    host[port].reset_state();
    host[port].contained = 1'b1;
    model.port_event(port);
    case (kind)
      EVENT_LINK_DOWN: controller[port].link_up = 1'b0;
      EVENT_HOT_RESET: controller[port].hot_reset = 1'b1;
      default: controller[port].flr_pulse = 1'b1;
    endcase
    wait_cycles(1);
    if (kind == EVENT_HOT_RESET) begin
      wait_cycles(20);
      controller[port].hot_reset = 1'b0;
    end
  endtask

  // management readmits the port; the link is up again before that
  task automatic release_port(int port);
    controller[port].link_up = 1'b1;
    wait_cycles(2);
    controller[port].readmit_rx();
    mgmt.contain_release(port);
    model.port_release(port);
    host[port].contained = 1'b0;
  endtask

  // cycle of the first read of CONTAIN_STATUS that shows the purge of port done, -1 if none within limit
  task automatic wait_purge_done(int port, longint unsigned limit, output longint seen_cycle);
    logic [31:0] status;
    longint start;
    start = cycle;
    seen_cycle = -1;
    while (cycle - start < limit) begin
      mgmt.contain_status(port, status);
      if (status[kntb_mgmt::CONTAIN_PURGE_DONE_BIT] === 1'b1) begin
        seen_cycle = cycle;
        break;
      end
    end
  endtask

  // a random configuration header within the ranges of the interface specification
  function void randomize_port_cfg(int port);
    kntb_port_cfg_t cfg;
    cfg = controller[port].cfg;
    cfg.max_payload = 3'($urandom_range(2));
    cfg.max_read_request = 3'($urandom_range(5));
    cfg.rcb_128 = 1'($urandom_range(1));
    set_port_cfg(port, cfg);
  endfunction

  // the process that drives the models, reseeded to repeat their random choices
  function void reseed(int unsigned seed);
    if (run_process != null) begin
      run_process.srandom(seed);
    end
  endfunction

  function bit traffic_idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (controller[p].pending_count() != 0 || !host[p].idle() || controller[p].tx_monitor.busy()) begin
        return 1'b0;
      end
    end
    return model.idle();
  endfunction

  // waits until no host expects anything; returns 0 if that did not happen in time
  task automatic wait_idle(longint unsigned limit, output bit reached);
    longint unsigned waited;
    waited = 0;
    reached = 1'b0;
    while (waited < limit) begin
      if (traffic_idle()) begin
        reached = 1'b1;
        break;
      end
      wait_cycles(1);
      waited++;
    end
  endtask

  function void report_stuck();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (controller[p].pending_count() != 0) begin
        kntb_error($sformatf("port %0d: %0d tlps never sent, receive credits P %0d/%0d NP %0d/%0d CPL %0d/%0d", p,
                             controller[p].pending_count(), controller[p].rx_hdr_avail[CLS_P],
                             controller[p].rx_data_avail[CLS_P], controller[p].rx_hdr_avail[CLS_NP],
                             controller[p].rx_data_avail[CLS_NP], controller[p].rx_hdr_avail[CLS_CPL],
                             controller[p].rx_data_avail[CLS_CPL]));
      end
      if (host[p].outstanding_reads() != 0) begin
        foreach (host[p].outstanding[tag]) begin
          kntb_error($sformatf("host %0d: read tag %0d of %0d bytes at %h issued at cycle %0d never completed, %0d due",
                               p, tag, host[p].outstanding[tag].size, host[p].outstanding[tag].addr,
                               host[p].outstanding[tag].issue_cycle, host[p].outstanding[tag].remaining));
          break;
        end
        foreach (host[p].other_id[tag]) begin
          kntb_error($sformatf("host %0d: read tag %0d of requester %h issued at cycle %0d never completed, %0d due",
                               p, tag, host[p].other_id[tag].request.hdr.requester_id,
                               host[p].other_id[tag].issue_cycle, host[p].other_id[tag].remaining));
        end
      end
      if (host[p].jobs.size() != 0) begin
        kntb_error($sformatf("host %0d: %0d reads never answered", p, host[p].jobs.size()));
      end
      if (controller[p].tx_monitor.busy()) begin
        kntb_error($sformatf("port %0d: transmit stopped inside a tlp", p));
      end
      $display($sformatf({"port %0d transmit: bridge holds credits P %0d/%0d NP %0d/%0d CPL %0d/%0d, ",
                           "%0d/%0d/%0d tlps not consumed, last beat at cycle %0d"},
                          p, controller[p].bridge_hdr_avail[CLS_P], controller[p].bridge_data_avail[CLS_P],
                          controller[p].bridge_hdr_avail[CLS_NP], controller[p].bridge_data_avail[CLS_NP],
                          controller[p].bridge_hdr_avail[CLS_CPL], controller[p].bridge_data_avail[CLS_CPL],
                          controller[p].sink[CLS_P].size(), controller[p].sink[CLS_NP].size(),
                          controller[p].sink[CLS_CPL].size(), controller[p].last_tx_cycle));
    end
  endfunction

  task automatic finish(longint unsigned idle_limit = 20000);
    bit reached;
    wait_idle(idle_limit, reached);
    if (!reached) begin
      kntb_error($sformatf("traffic did not drain within %0d cycles", idle_limit));
      report_stuck();
    end
    wait_cycles(100);
    model.final_check();
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display($sformatf({"port %0d: sent %0d tlps in %0d beats (%0d with two starts), ",
                           "received %0d tlps in %0d beats, %0d reads completed"}, p, rx_monitor[p].tlp_count, controller[p].rx_beats, controller[p].rx_two_start_beats,
                          controller[p].tx_monitor.tlp_count, controller[p].tx_beats, host[p].reads_completed));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display($sformatf("port %0d: cycles waiting for receive credits P %0d NP %0d CPL %0d", p,
                          controller[p].rx_credit_wait[CLS_P], controller[p].rx_credit_wait[CLS_NP],
                          controller[p].rx_credit_wait[CLS_CPL]));
    end
    $display($sformatf("management: %0d writes, %0d reads", mgmt.writes, mgmt.reads));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (controller[p].tx_monitor.fill_violations > 1) begin
        $display($sformatf("port %0d transmit: %0d beats in all had unused bytes that were not zero", p,
                            controller[p].tx_monitor.fill_violations));
      end
    end
  endtask
endclass
