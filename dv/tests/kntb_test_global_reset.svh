class kntb_test_global_reset extends kntb_test;
  localparam int unsigned HOLD_CYCLES = 40;
  localparam int unsigned TRAFFIC_CYCLES = 3000;

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 200000;
  endfunction

  virtual function void configure();
    // few transmit credits, granted in the first cycle after reset, which the bridge must ignore
    // because its logic is still in reset, and then granted again
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].credit_start_delay = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.controller[p].tx_hdr_capacity[c] = 8;
        env.controller[p].tx_data_capacity[c] = 128;
      end
      env.host[p].set_latency(20, 300);
    end
    throttle_all(85, 80, 5);
  endfunction

  function void forget_expected();
    for (int p = 0; p < NUM_PORTS; p++) begin
      expected_memory[p].delete();
    end
  endfunction

  // asserts reset, queues a bar0 read on every port and a management read, and releases reset
  task automatic reset_with_accesses(string what);
    kntb_read entries[NUM_PORTS];
    logic [31:0] values[$];

    env.assert_reset_async();
    env.reset_models();
    forget_expected();
    env.mgmt.valid_delay_max = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      values.delete();
      values.push_back(ID_VALUE);
      values.push_back(port_info(p));
      bar0_read_expect(p, 'h0000, values, entries[p]);
    end
    fork
      env.mgmt.read_expect(20'h00000, ID_VALUE, '1, {what, ", MGMT_ID"});
    join_none
    wait_cycles(HOLD_CYCLES);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (env.controller[p].rx_beats != 0 || env.controller[p].first_credit_cycle >= 0) begin
        kntb_error($sformatf("%s: port %0d took a tlp or returned credits in reset", what, p));
      end
    end
    env.release_reset();

    for (int p = 0; p < NUM_PORTS; p++) begin
      wait_read(entries[p], 5000);
      expect_read(entries[p], CPL_SC, {what, ", bar0 read after reset"});
    end
    wait_cycles(50);
    env.mgmt.valid_delay_max = 3;
  endtask

  virtual task body();
    // reset alone
    env.program_default();
    wait_credits();
    pair_check("after the first reset");
    wait_hosts_idle();
    wait_cycles(100);
    reset_with_accesses("reset alone");
    env.program_default();
    pair_check("after a reset alone");
    wait_hosts_idle();

    // reset in mid-traffic
    fork
      begin
        fork
          random_requests(0, 100000, 4'hF);
          random_requests(1, 100000, 4'hF);
          random_requests(2, 100000, 4'hF);
          random_requests(3, 100000, 4'hF);
        join_none
        wait_cycles(TRAFFIC_CYCLES);
        disable fork;
      end
    join
    reset_with_accesses("reset in mid-traffic");
    env.program_default();
    pair_check("after a reset in mid-traffic");
  endtask
endclass
