// drop counters of the port status block
class kntb_test_drops_base extends kntb_test_doorbell_base;
  localparam int FENCED = 2;
  localparam int unsigned STATUS_BLOCK = 'h3000;
  localparam int unsigned PURGE_DROPS = 'h04;
  localparam int unsigned BAR0_DROPS = 'h08;
  localparam int unsigned MSIX_DATA = 'h3008;
  localparam int unsigned FENCE_DROPS = 'h78;
  localparam int unsigned PURGE_LIMIT = 4 * CONTAINMENT_CYCLES;

  static function logic [AXIL_ADDR_W-1:0] status_address(int port, int unsigned offset);
    return AXIL_ADDR_W'(STATUS_BLOCK + 'h40 * port + offset);
  endfunction

  task automatic read_counters(int port, output int unsigned bar0_drops, output int unsigned msix_drops,
                            output int unsigned read_drops);
    logic [31:0] value;
    env.mgmt.read(status_address(port, BAR0_DROPS), value);
    bar0_drops = value[15:0];
    if (value[31:16] != 0) begin
      kntb_error($sformatf("BAR0_DROPS of port %0d is %h, bits 31:16 are reserved", port, value));
    end
    env.mgmt.read(status_address(port, PURGE_DROPS), value);
    msix_drops = value[15:0];
    read_drops = value[31:16];
  endtask

  // any write clears a drop counter
  task automatic clear_drops(int port);
    int unsigned bar0_drops;
    int unsigned msix_drops;
    int unsigned read_drops;
    env.mgmt.write(status_address(port, BAR0_DROPS), $urandom());
    env.mgmt.write(status_address(port, PURGE_DROPS), $urandom());
    read_counters(port, bar0_drops, msix_drops, read_drops);
    if (bar0_drops != 0 || msix_drops != 0 || read_drops != 0) begin
      kntb_error($sformatf("port %0d drop counters read %0d, %0d and %0d after a write", port, bar0_drops, msix_drops,
                           read_drops));
    end
  endtask

  task automatic contain(int port, kntb_port_event_e kind);
    longint seen_cycle;
    env.port_event(port, kind);
    env.wait_purge_done(port, PURGE_LIMIT, seen_cycle);
    if (seen_cycle < 0) begin
      kntb_error($sformatf("port %0d did not report contained", port));
    end
  endtask

  task automatic wait_sent(int port);
    while (env.controller[port].pending_count() != 0) begin
      wait_cycles(1);
    end
  endtask

  task automatic crowd_host(int host, int unsigned count);
    for (int n = 0; n < count; n++) begin
      throttle(host, 16);
      reg_post(host, MSIX_DATA + 16 * (n % 32), $urandom());
    end
  endtask

  // register writes of the other hosts, so that the fenced host's accesses wait their turn
  task automatic crowd(int unsigned count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != FENCED) begin
        fork
          automatic int host = p;
          crowd_host(host, count);
        join_none
      end
    end
    wait fork;
  endtask
endclass

// bar0 requests still queued when the host's port is fenced are dropped and counted once each; a host's
// accesses execute in order, so the writes that took effect are a prefix of those sent
class kntb_test_bar0_drops extends kntb_test_drops_base;
  localparam int unsigned WRITES = 32;
  localparam int unsigned READS = 24;
  localparam int unsigned CROWD = 96;

  static function logic [31:0] marker(int round, int vector);
    return 32'hD000_0000 | (32'(round) << 8) | 32'(vector);
  endfunction

  task automatic write_round(int round);
    logic [31:0] value;
    int unsigned applied;
    int unsigned first_missing;
    int unsigned bar0_drops;
    int unsigned msix_drops;
    int unsigned read_drops;
    logic [31:0] status;

    clear_drops(FENCED);
    env.mgmt.write(AXIL_ADDR_W'(kntb_mgmt::port_block(FENCED) + FENCE_DROPS), 32'h0);
    env.mgmt.error_clear(FENCED);
    fork
      crowd(CROWD);
      begin
        for (int v = 0; v < WRITES; v++) begin
          reg_post(FENCED, MSIX_DATA + 16 * v, marker(round, v));
        end
        wait_cycles(4);
        wait_sent(FENCED);
        contain(FENCED, round % 2 == 0 ? EVENT_LINK_DOWN : EVENT_FLR);
      end
    join

    applied = 0;
    first_missing = WRITES;
    for (int v = 0; v < WRITES; v++) begin
      env.mgmt.read(kntb_mgmt::port_address(FENCED, MSIX_DATA + 16 * v), value);
      if (value == marker(round, v)) begin
        applied++;
        if (first_missing < v) begin
          kntb_error($sformatf("round %0d: write %0d took effect after write %0d was dropped", round, v,
                               first_missing));
        end
      end else if (first_missing == WRITES) begin
        first_missing = v;
      end
    end
    read_counters(FENCED, bar0_drops, msix_drops, read_drops);
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(FENCED) + FENCE_DROPS), value);
    $display("bar0 drops, round %0d: %0d of %0d writes applied, BAR0_DROPS %0d, FENCE_DROPS %0d", round, applied,
             WRITES, bar0_drops, value);
    if (bar0_drops != WRITES - applied) begin
      kntb_error($sformatf("round %0d: BAR0_DROPS is %0d, %0d writes were not applied", round, bar0_drops,
                           WRITES - applied));
    end
    if (applied == WRITES) begin
      kntb_error($sformatf("round %0d: every write executed before the fence, so none was dropped", round));
    end
    if (msix_drops != 0 || read_drops != 0) begin
      kntb_error($sformatf("round %0d: PURGE_DROPS counts %0d interrupt writes and %0d read completions, none sent",
                           round, msix_drops, read_drops));
    end
    env.mgmt.error_status(FENCED, status);
    if (status[0] !== 1'b0) begin
      kntb_error($sformatf("round %0d: ERR_STATUS of port %0d is %h, the drops log nothing", round, FENCED, status));
    end
    env.release_port(FENCED);
  endtask

  // a read is dropped unexecuted, or executed and its completion either delivered or dropped by the purge
  task automatic read_round(int round);
    kntb_read entry;
    longint unsigned delivered_before;
    int unsigned delivered;
    int unsigned bar0_drops;
    int unsigned msix_drops;
    int unsigned read_drops;

    clear_drops(FENCED);
    delivered_before = env.controller[FENCED].tx_monitor.tlp_count;
    fork
      crowd(CROWD);
      begin
        for (int n = 0; n < READS; n++) begin
          entry = env.host[FENCED].read(BAR_0, 'h0000, 4);
        end
        wait_cycles(4);
        wait_sent(FENCED);
        contain(FENCED, EVENT_HOT_RESET);
      end
    join
    delivered = int'(env.controller[FENCED].tx_monitor.tlp_count - delivered_before);
    read_counters(FENCED, bar0_drops, msix_drops, read_drops);
    $display("bar0 drops, round %0d: %0d reads, %0d completions delivered, BAR0_DROPS %0d, READ_CPL %0d", round,
             READS, delivered, bar0_drops, read_drops);
    if (bar0_drops + read_drops + delivered != READS) begin
      kntb_error($sformatf("round %0d: %0d reads, but BAR0_DROPS %0d + READ_CPL %0d + %0d delivered", round, READS,
                           bar0_drops, read_drops, delivered));
    end
    if (bar0_drops == 0) begin
      kntb_error($sformatf("round %0d: no read was still queued at the fence", round));
    end
    env.release_port(FENCED);
  endtask

  virtual task body();
    env.program_default();
    wait_credits();
    for (int round = 0; round < 2; round++) begin
      write_round(round);
      wait_hosts_idle();
    end
    read_round(2);
    wait_hosts_idle();
    pair_check("after the drops");
  endtask
endclass

// interrupt writes and register-read completions toward a host that grants no posted or completion credits
// wait in the bridge until the host's link goes down, and the purge drops and counts them
class kntb_test_purge_drops extends kntb_test_drops_base;
  localparam int unsigned READS = 6;
  localparam int unsigned RAISED = 4;
  localparam int unsigned QUEUE_WAIT = 400;

  virtual function void configure();
    env.controller[FENCED].tx_hdr_capacity[CLS_P] = 0;
    env.controller[FENCED].tx_hdr_capacity[CLS_CPL] = 0;
  endfunction

  // the table is written through the management copy, because the host could not read back its own bar0
  task automatic program_table();
    msix_config(FENCED, 1'b1, 1'b0);
    env.model.allow_interrupts(FENCED, MSI_BASE, MSI_WINDOW);
    env.host[FENCED].record_writes = 1'b1;
    for (int v = 0; v < 32; v++) begin
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v, msi_address(v));
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v + 4, 32'h0);
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v + 8, msi_data(FENCED, v));
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v + 12, 32'h0);
    end
  endtask

  virtual task body();
    kntb_read entry;
    int unsigned bar0_drops;
    int unsigned msix_drops;
    int unsigned read_drops;
    int unsigned raised;

    env.program_default();
    wait_credits();
    program_table();
    clear_drops(FENCED);

    // three doorbells and a message toward the host raise four vectors
    raised = 0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (k != FENCED) begin
        reg_write(k, peer(FENCED, DB_OUT), 32'h1);
        raised++;
      end
    end
    reg_write(0, peer(FENCED, MSG_OUT), 32'h1234_5678);
    raised++;
    if (raised != RAISED) begin
      kntb_error($sformatf("%0d vectors raised, %0d intended", raised, RAISED));
    end

    // register reads of the host, whose completions cannot leave
    for (int n = 0; n < READS; n++) begin
      entry = env.host[FENCED].read(BAR_0, 'h0000, 4);
    end
    wait_sent(FENCED);
    wait_cycles(QUEUE_WAIT);
    if (env.host[FENCED].write_log.size() != 0 || env.host[FENCED].reads_completed != 0) begin
      kntb_error("the host received something without credits");
    end

    contain(FENCED, EVENT_LINK_DOWN);
    read_counters(FENCED, bar0_drops, msix_drops, read_drops);
    $display("purge drops: MSIX %0d of %0d interrupts, READ_CPL %0d and BAR0_DROPS %0d of %0d reads", msix_drops,
             RAISED, read_drops, bar0_drops, READS);
    if (msix_drops != RAISED) begin
      kntb_error($sformatf("PURGE_DROPS.MSIX is %0d, %0d interrupt writes were waiting", msix_drops, RAISED));
    end
    if (read_drops + bar0_drops != READS || read_drops == 0) begin
      kntb_error($sformatf("PURGE_DROPS.READ_CPL %0d and BAR0_DROPS %0d, %0d reads waited for their completions",
                           read_drops, bar0_drops, READS));
    end

    // a write of zero clears the counters as well
    env.mgmt.write(status_address(FENCED, PURGE_DROPS), 32'h0);
    read_counters(FENCED, bar0_drops, msix_drops, read_drops);
    if (msix_drops != 0 || read_drops != 0) begin
      kntb_error($sformatf("PURGE_DROPS reads %0d and %0d after a write of zero", msix_drops, read_drops));
    end
    env.release_port(FENCED);
  endtask
endclass
