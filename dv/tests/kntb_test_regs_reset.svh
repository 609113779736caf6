// register accesses in the first cycle after the global reset
class kntb_test_regs_reset extends kntb_test_doorbell_base;
  localparam int unsigned HOLD_CYCLES = 30;
  localparam int unsigned TRAFFIC_CYCLES = 2500;
  localparam int unsigned RESPONSE_LIMIT = 2000;
  localparam logic [31:0] FIRST_PARTITION = 32'h0000_000D;

  function new();
    super.new();
    watchdog_cycles = 300000;
  endfunction

  static function int next_peer(int host);
    return (host + 1) % NUM_PORTS;
  endfunction

  static function logic [31:0] default_vectors(int k);
    return 32'(k) | (32'(4 + k) << 8) | (32'(8 + k) << 16);
  endfunction

  // page 3 and 4 state away from its reset values on every host
  task automatic dirty_registers();
    for (int h = 0; h < NUM_PORTS; h++) begin
      reg_post(h, peer(next_peer(h), SPAD + 4 * h), 32'hA5A5_0000 | 32'(h));
      reg_post(h, peer(next_peer(h), DB_OUT), 32'h8000_0001 << h);
      reg_post(h, peer(next_peer(h), DB_MASK), 32'hFFFF_0000);
      reg_post(h, peer(next_peer(h), DB_VECTOR), 32'h001F_1F1F);
      reg_post(h, peer(next_peer(h), MSG_OUT), 32'h1234_5678);
      reg_post(h, MSIX_TABLE + 12, 32'h0);
      reg_post(h, MSIX_TABLE + 8, 32'hFFFF_FFFF);
    end
    for (int h = 0; h < NUM_PORTS; h++) begin
      reg_sync(h);
    end
  endtask

  // the first access of each host reads two dws; the rest follow it on the link
  task automatic queue_host_reads(ref kntb_read entries[$]);
    kntb_read entry;
    logic [31:0] values[$];
    int k;
    entries.delete();
    for (int h = 0; h < NUM_PORTS; h++) begin
      k = (h + NUM_PORTS - 1) % NUM_PORTS;
      values = {32'h0, 32'h0};
      bar0_read_expect(h, peer(k, DB_IN), values, entry);
      entries.push_back(entry);
      values = {default_vectors(next_peer(h))};
      bar0_read_expect(h, peer(next_peer(h), DB_VECTOR), values, entry);
      entries.push_back(entry);
      values = {32'h0};
      bar0_read_expect(h, peer(next_peer(h), MSG_STATUS), values, entry);
      entries.push_back(entry);
      values = {32'h0};
      bar0_read_expect(h, peer(next_peer(h), SPAD + 4 * h), values, entry);
      entries.push_back(entry);
      values = {32'h0, 32'h1};
      bar0_read_expect(h, MSIX_TABLE + 8, values, entry);
      entries.push_back(entry);
      values = {32'h0};
      bar0_read_expect(h, MSIX_PBA_LO, values, entry);
      entries.push_back(entry);
    end
  endtask

  // a write and a read held on the management port from inside the reset; neither may be taken on the
  // first two rising edges after the release, and both must complete
  task automatic first_cycle_management(string what);
    virtual kntb_mgmt_if vif;
    int unsigned edges;
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    logic [31:0] read_data;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    logic [AXIL_ADDR_W-1:0] read_addr;

    vif = env.mgmt.vif;
    read_addr = kntb_mgmt::port_address(2, peer(1, DB_VECTOR));
    env.mgmt.lock.get();
    env.mgmt.write_open = 1'b1;
    env.mgmt.read_open = 1'b1;
    @(negedge vif.clk);
    vif.awvalid = 1'b1;
    vif.awaddr = AXIL_ADDR_W'(32'h10 + 4 * 1);
    vif.wvalid = 1'b1;
    vif.wdata = FIRST_PARTITION;
    vif.wstrb = 4'hF;
    vif.bready = 1'b1;
    vif.arvalid = 1'b1;
    vif.araddr = read_addr;
    vif.rready = 1'b1;
    wait_cycles(HOLD_CYCLES);
    env.release_reset();

    // edge 1 samples what is driven now, edge n + 1 what is driven after the n-th falling edge
    aw_done = 1'b0;
    w_done = 1'b0;
    ar_done = 1'b0;
    b_done = 1'b0;
    r_done = 1'b0;
    edges = 1;
    env.settle();
    while (!(b_done && r_done) && edges < RESPONSE_LIMIT) begin
      if (edges <= 2 && (vif.awready === 1'b1 || vif.wready === 1'b1 || vif.arready === 1'b1)) begin
        kntb_error($sformatf("%s: a management ready is high at rising edge %0d after the release", what, edges));
      end
      if (vif.bvalid === 1'b1 && aw_done && w_done) begin
        write_resp = vif.bresp;
        b_done = 1'b1;
      end
      if (vif.rvalid === 1'b1 && ar_done) begin
        read_resp = vif.rresp;
        read_data = vif.rdata;
        r_done = 1'b1;
      end
      aw_done |= vif.awvalid && vif.awready === 1'b1;
      w_done |= vif.wvalid && vif.wready === 1'b1;
      ar_done |= vif.arvalid && vif.arready === 1'b1;
      @(negedge vif.clk);
      edges++;
      vif.awvalid = !aw_done;
      vif.wvalid = !w_done;
      vif.arvalid = !ar_done;
      vif.bready = !b_done;
      vif.rready = !r_done;
      env.settle();
    end
    env.mgmt.idle_signals();
    env.mgmt.write_open = 1'b0;
    env.mgmt.read_open = 1'b0;
    env.mgmt.lock.put();

    if (!(b_done && r_done)) begin
      kntb_error($sformatf("%s: management write or read held from the reset not answered after %0d cycles", what,
                           RESPONSE_LIMIT));
      return;
    end
    if (write_resp != kntb_mgmt::RESP_OKAY || read_resp != kntb_mgmt::RESP_OKAY) begin
      kntb_error($sformatf("%s: first-cycle responses %0d (write) and %0d (read)", what, write_resp, read_resp));
    end
    if (read_data != default_vectors(1)) begin
      kntb_error($sformatf("%s: first-cycle read of DB_VECTOR of port 2 returned %h, expected the reset value %h", what,
                           read_data, default_vectors(1)));
    end
    env.mgmt.model.reg_write(-1, 32'h10 + 4 * 1, FIRST_PARTITION, 4'hF);
    env.mgmt.read_check(AXIL_ADDR_W'(32'h10 + 4 * 1), {what, ", partition written in the first cycle"});
  endtask

  task automatic reset_round(string what);
    kntb_read entries[$];
    env.assert_reset_async();
    env.reset_models();
    for (int p = 0; p < NUM_PORTS; p++) begin
      expected_memory[p].delete();
    end
    queue_host_reads(entries);
    first_cycle_management(what);
    foreach (entries[i]) begin
      wait_read(entries[i], 5000);
      expect_read(entries[i], CPL_SC, {what, ", host read after the reset"});
    end

    // the rest of the management space is back at its reset values
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int offset = 0; offset < 'h4C; offset += 4) begin
        env.mgmt.read_check(AXIL_ADDR_W'(kntb_mgmt::port_block(p) + offset), {what, ", port block"});
      end
      env.mgmt.read_check(AXIL_ADDR_W'(kntb_mgmt::port_block(p) + 'h50), {what, ", ERR_STATUS"});
    end
    env.mgmt.read_expect(AXIL_ADDR_W'(kntb_mgmt::IRQ_STATUS), 32'h0, '1, {what, ", IRQ_STATUS"});
    env.mgmt.read_check(AXIL_ADDR_W'(kntb_mgmt::IRQ_ENABLE), {what, ", IRQ_ENABLE"});
  endtask

  virtual task body();
    env.program_default();
    wait_credits();

    // reset alone
    dirty_registers();
    wait_hosts_idle();
    reset_round("reset alone");
    env.program_default();
    pair_check("after a reset alone");
    wait_hosts_idle();

    // reset in mid-traffic, with register writes among the requests
    dirty_registers();
    fork
      begin
        fork
          random_requests(0, 100000, 4'hF);
          random_requests(1, 100000, 4'hF);
          random_requests(2, 100000, 4'hF);
          random_requests(3, 100000, 4'hF);
          forever begin
            wait_cycles($urandom_range(40, 5));
            reg_post($urandom_range(NUM_PORTS - 1), MSIX_TABLE + 16 * $urandom_range(31) + 8, $urandom());
          end
        join_none
        wait_cycles(TRAFFIC_CYCLES);
        disable fork;
      end
    join
    reset_round("reset in mid-traffic");
    env.program_default();
    pair_check("after a reset in mid-traffic");
  endtask
endclass

// every mapped register at its reset value after a reset from a random state, before any programming
class kntb_test_regs_reset_values extends kntb_test_doorbell_base;
  function new();
    super.new();
    watchdog_cycles = 400000;
  endfunction

  task automatic expect_zero(logic [AXIL_ADDR_W-1:0] address, string what);
    env.mgmt.read_expect(address, 32'h0, '1, what);
  endtask

  virtual task body();
    int unsigned offset;
    int unsigned block;
    logic [31:0] values[$];
    kntb_read entry;

    wait_credits();

    // global space
    for (offset = 0; offset < 'h28; offset += 4) begin
      if (offset != 'hC) begin
        env.mgmt.read_check(AXIL_ADDR_W'(offset), "global register");
      end
    end
    expect_zero(AXIL_ADDR_W'(kntb_mgmt::IRQ_STATUS), "IRQ_STATUS");
    for (int p = 0; p < NUM_PORTS; p++) begin
      block = kntb_mgmt::port_block(p);
      for (offset = 0; offset < 'h4C; offset += 4) begin
        env.mgmt.read_check(AXIL_ADDR_W'(block + offset), "port block");
      end
      for (offset = 'h50; offset < 'h80; offset += 4) begin
        if (offset != 'h6C) begin
          expect_zero(AXIL_ADDR_W'(block + offset), "error log and containment registers");
        end
      end
      for (int code = 1; code <= 13; code++) begin
        expect_zero(AXIL_ADDR_W'(32'h1000 + 32'h40 * p + 4 * code), "ERR_COUNT");
      end
      for (int d = 0; d < NUM_PORTS; d++) begin
        for (int c = 0; c < 3; c++) begin
          expect_zero(kntb_mgmt::stats_address(p, d, c), "STATS_LO");
          expect_zero(kntb_mgmt::stats_address(p, d, c) + 4, "STATS_HI");
        end
      end
    end

    // bar0 of every port through management, every segment word included
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (offset = 0; offset < 'h10; offset += 4) begin
        env.mgmt.read_check(kntb_mgmt::port_address(p, offset), "page 0");
      end
      for (offset = 'h1000; offset < 'h1834; offset += 4) begin
        if (offset < 'h1820 || offset == 'h1820 || offset == 'h1824 || offset == 'h1828 || offset == 'h1830) begin
          env.mgmt.read_check(kntb_mgmt::port_address(p, offset), "page 1");
        end
      end
      for (offset = 'h1900; offset < 'h1980; offset += 4) begin
        env.mgmt.read_check(kntb_mgmt::port_address(p, offset), "firewall entry");
      end
      for (offset = 'h2000; offset < 'h2030; offset += 4) begin
        env.mgmt.read_check(kntb_mgmt::port_address(p, offset), "page 2");
      end
      for (offset = MSIX_TABLE; offset < 'h3200; offset += 4) begin
        env.mgmt.read_check(kntb_mgmt::port_address(p, offset), "msi-x table");
      end
      expect_zero(kntb_mgmt::port_address(p, MSIX_PBA_LO), "MSIX_PBA_LO");
      expect_zero(kntb_mgmt::port_address(p, MSIX_PBA_LO + 4), "MSIX_PBA_HI");
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (k == p) begin
          continue;
        end
        env.mgmt.read_check(kntb_mgmt::port_address(p, peer(k, DB_MASK)), "DB_MASK");
        env.mgmt.read_check(kntb_mgmt::port_address(p, peer(k, DB_VECTOR)), "DB_VECTOR");
        expect_zero(kntb_mgmt::port_address(p, peer(k, DB_OUT)), "DB_OUT");
        expect_zero(kntb_mgmt::port_address(p, peer(k, DB_IN)), "DB_IN");
        expect_zero(kntb_mgmt::port_address(p, peer(k, MSG_STATUS)), "MSG_STATUS");
        for (offset = MSG_OUT; offset < 'h60; offset += 4) begin
          expect_zero(kntb_mgmt::port_address(p, peer(k, offset)), "messages and scratchpads");
        end
      end
    end

    // the hosts see the same through their own bar0
    for (int p = 0; p < NUM_PORTS; p++) begin
      values = {32'h0, 32'h0};
      bar0_read_expect(p, 'h1000 + 8 * $urandom_range(255), values, entry);
      wait_read(entry, 5000);
      expect_read(entry, CPL_SC, "segment entry read by its host after the reset");
    end
  endtask
endclass
