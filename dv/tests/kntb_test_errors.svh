class kntb_test_errors extends kntb_test;
  localparam int SOURCE = 0;
  localparam int unsigned UNPROGRAMMED_SEGMENT = 200;
  localparam int unsigned WAIT_CYCLES = 400;

  function new();
    super.new();
    watchdog_cycles = 200000;
  endfunction

  static function logic [31:0] header_word(kntb_tlp_hdr_t hdr, int index);
    case (index)
      0: return 32'(hdr.tlp_type) | (32'(hdr.length) << 4) | (32'(hdr.first_be) << 14) | (32'(hdr.last_be) << 18) |
                (32'(hdr.tc) << 22) | (32'(hdr.attr.ns) << 25) | (32'(hdr.attr.ro) << 26) |
                (32'(hdr.attr.ido) << 27) | (32'(hdr.poisoned) << 28) | (32'(hdr.cpl_status) << 29);
      1: return 32'(hdr.requester_id) | (32'(hdr.tag) << 16);
      2: return hdr.addr[31:0];
      3: return hdr.addr[63:32];
      4: return 32'(hdr.completer_id);
      default: return 32'(hdr.byte_count) | (32'(hdr.lower_addr) << 16);
    endcase
  endfunction

  static function int irq_class(int code);
    case (code)
      1: return 0;
      2: return 1;
      3: return 2;
      4: return 3;
      5: return 4;
      9: return 5;
      10: return 6;
      default: return -1;
    endcase
  endfunction

  task automatic counts(int port, output logic [31:0] values[13]);
    for (int code = 1; code <= 12; code++) begin
      env.mgmt.error_count(port, code, values[code]);
    end
  endtask

  // first error captured with its header, its counter stepped by the given amount, and its interrupt
  task automatic expect_capture(int port, int code, kntb_tlp_hdr_t hdr, logic [31:0] previous[13], int unsigned step,
                                string what);
    logic [31:0] status;
    logic [31:0] words[6];
    logic [31:0] after[13];
    logic [31:0] irq;
    int unsigned irq_bit;

    env.mgmt.error_status(port, status);
    if (status[0] !== 1'b1 || status[7:4] != 4'(code)) begin
      kntb_error($sformatf("%s: ERR_STATUS of port %0d is %h, expected code %0d captured", what, port, status, code));
    end
    env.mgmt.error_header(port, words);
    for (int i = 0; i < 6; i++) begin
      if (words[i] != header_word(hdr, i)) begin
        kntb_error($sformatf("%s: ERR_HDR%0d of port %0d is %h, expected %h", what, i, port, words[i],
                             header_word(hdr, i)));
      end
    end
    env.mgmt.read_expect(kntb_mgmt::port_address(port, 'h0008), (32'h1 << 8) | (32'(code) << 12), 32'h0000_F100,
                         {what, ", BAR0_PORT_STATUS"});
    env.mgmt.read_expect(kntb_mgmt::port_address(port, 'h000C), 32'(hdr.requester_id) | (32'(hdr.tag) << 16),
                         32'h03FF_FFFF, {what, ", BAR0_ERR_ID"});
    counts(port, after);
    for (int c = 1; c <= 12; c++) begin
      if (after[c] != previous[c] + ((c == code) ? step : 0)) begin
        kntb_error($sformatf("%s: ERR_COUNT(%0d, %0d) went from %0d to %0d", what, port, c, previous[c], after[c]));
      end
    end

    // interrupt status by class, then clear everything for the next case
    env.mgmt.read(20'h00020, irq);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 7; k++) begin
        irq_bit = 8 * p + k;
        if (irq[irq_bit] !== (p == port && k == irq_class(code))) begin
          kntb_error($sformatf("%s: IRQ_STATUS is %h", what, irq));
          break;
        end
      end
    end
    env.mgmt.write(20'h00020, 32'hFFFF_FFFF);
    env.mgmt.read_expect(20'h00020, 32'h0, '1, {what, ", IRQ_STATUS after clear"});
    env.mgmt.error_clear(port);
    env.mgmt.read_expect(AXIL_ADDR_W'(kntb_mgmt::port_block(port) + 'h50), 32'h0, 32'h1,
                         {what, ", ERR_STATUS after clear"});
  endtask

  task automatic expect_no_capture(int port, string what);
    logic [31:0] status;
    env.mgmt.error_status(port, status);
    if (status[0] !== 1'b0) begin
      kntb_error($sformatf("%s: port %0d captured an error, ERR_STATUS %h", what, port, status));
      env.mgmt.error_clear(port);
    end
  endtask

  // a request whose outcome is an error completion or a drop
  task automatic rejected_read(int port, kntb_tlp tlp, kntb_cpl_status_e status, int code, string what);
    logic [31:0] previous[13];
    kntb_read entry;
    counts(port, previous);
    entry = env.host[port].issue(tlp);
    entry.expect_status = status;
    wait_read(entry, 5000);
    expect_read(entry, status, what);
    wait_cycles(20);
    expect_capture(port, code, tlp.hdr, previous, 1, what);
  endtask

  task automatic dropped(int port, kntb_tlp tlp, int code, string what);
    logic [31:0] previous[13];
    counts(port, previous);
    env.controller[port].send(tlp);
    wait_cycles(WAIT_CYCLES);
    expect_capture(port, code, tlp.hdr, previous, 1, what);
  endtask

  function kntb_tlp request(kntb_tlp_type_e tlp_type, kntb_bar_e bar, longint unsigned offset, int unsigned size,
                            logic [15:0] requester_id = 16'h0);
    kntb_tlp tlp;
    byte unsigned data[$];
    if (tlp_type == TLP_MWR) begin
      random_bytes(size, data);
      tlp = env.host[SOURCE].make_write(bar, offset, data);
    end else begin
      tlp = new();
      tlp.hdr = kntb_host::request_header(tlp_type, bar_base(bar) + offset, size, env.host[SOURCE].requester_id);
      tlp.bar_hit = bar_hit_of(bar);
      if (tlp_type inside {TLP_IORD, TLP_CFGRD}) begin
        tlp.hdr.addr = offset;
      end
      if (tlp.has_data()) begin
        random_bytes(tlp.wire_bytes(), data);
        tlp.payload = data;
      end
    end
    if (requester_id != 0) begin
      tlp.hdr.requester_id = requester_id;
    end
    return tlp;
  endfunction

  task automatic passes(kntb_tlp tlp, string what);
    kntb_read entry;
    entry = env.host[SOURCE].issue(tlp);
    wait_read(entry, 5000);
    expect_read(entry, CPL_SC, what);
    expect_no_capture(SOURCE, what);
  endtask

  virtual task body();
    kntb_tlp tlp;
    kntb_tlp second;
    logic [31:0] previous[13];
    logic [31:0] value;
    int segment;
    longint unsigned slot_bytes;
    kntb_tlp_hdr_t logged;

    env.program_default();
    wait_credits();
    slot_bytes = longint'(1) << env.bar2_slot_log2;
    segment = env.bar4_segment_to(SOURCE, 1, 0);

    // translation misses
    rejected_read(SOURCE, request(TLP_MRD, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT, 'h40), 64), CPL_UR, 1,
                  "read of an invalid segment");
    dropped(SOURCE, request(TLP_MWR, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT, 'h40), 64), 1,
            "write to an invalid segment");
    rejected_read(SOURCE, request(TLP_MRD, BAR_2, env.bar2_offset(SOURCE, 'h100), 16), CPL_UR, 1,
                  "read through the own bar2 slot");
    rejected_read(SOURCE, request(TLP_MRD, BAR_2, env.bar2_offset(1, slot_bytes - 8), 16), CPL_UR, 1,
                  "read across two bar2 slots");
    rejected_read(SOURCE, request(TLP_MRD, BAR_4, env.bar4_offset(segment, PAGE_BYTES - 8), 16), CPL_UR, 1,
                  "read across two bar4 segments");

    // first error stays captured while the second is only counted
    counts(SOURCE, previous);
    tlp = request(TLP_MWR, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT, 0), 8);
    second = request(TLP_MWR, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT + 1, 0), 8);
    env.controller[SOURCE].send(tlp);
    env.controller[SOURCE].send(second);
    wait_cycles(WAIT_CYCLES);
    expect_capture(SOURCE, 1, tlp.hdr, previous, 2, "two misses in a row");

    // partition
    env.mgmt.partition(SOURCE, 4'b1010);
    rejected_read(SOURCE, request(TLP_MRD, BAR_2, env.bar2_offset(2, 'h200), 32), CPL_UR, 2,
                  "read outside the partition");
    dropped(SOURCE, request(TLP_MWR, BAR_2, env.bar2_offset(2, 'h200), 32), 2, "write outside the partition");
    env.mgmt.partition(SOURCE, 4'b1110);

    // aperture of host 1 reduced to the first page of the window of host 0
    env.mgmt.aperture(1, kntb_env::bar2_target(SOURCE, 1), kntb_env::bar2_target(SOURCE, 1));
    passes(request(TLP_MRD, BAR_2, env.bar2_offset(1, 'h0F00), 256), "read inside the aperture");
    rejected_read(SOURCE, request(TLP_MRD, BAR_2, env.bar2_offset(1, 'h1000), 64), CPL_UR, 3,
                  "read above the aperture");
    dropped(SOURCE, request(TLP_MWR, BAR_2, env.bar2_offset(1, 'h1000), 64), 3, "write above the aperture");
    env.mgmt.aperture(1, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF);

    // firewall with one id entry and one bus range
    env.mgmt.firewall_entry(SOURCE, 0, FW_ID, env.host[SOURCE].requester_id);
    env.mgmt.firewall_entry(SOURCE, 5, FW_BUS, 16'h2000, 8'h2F);
    env.mgmt.firewall_enable(SOURCE, 1'b1);
    passes(request(TLP_MRD, BAR_2, env.bar2_offset(1, 'h300), 16), "read from an allowed id");
    passes(request(TLP_MRD, BAR_2, env.bar2_offset(1, 'h300), 16, 16'h2512), "read from an allowed bus");
    rejected_read(SOURCE, request(TLP_MRD, BAR_2, env.bar2_offset(1, 'h300), 16, 16'h0108), CPL_UR, 4,
                  "read from a blocked id");
    rejected_read(SOURCE, request(TLP_MRD, BAR_2, env.bar2_offset(1, 'h300), 16, 16'h3000), CPL_UR, 4,
                  "read from a bus above the range");
    dropped(SOURCE, request(TLP_MWR, BAR_2, env.bar2_offset(1, 'h300), 16, 16'h1F00), 4,
            "write from a bus below the range");
    env.mgmt.firewall_enable(SOURCE, 1'b0);

    // a completion that no read asked for
    tlp = new();
    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.requester_id = env.controller[1].cfg.bdf;
    tlp.hdr.tag = 10'h3FF;
    tlp.hdr.completer_id = env.host[1].completer_id;
    tlp.hdr.length = 1;
    tlp.hdr.byte_count = 4;
    random_bytes(4, tlp.payload);
    dropped(1, tlp, 5, "unexpected completion");

    // bar0 lengths
    rejected_read(SOURCE, request(TLP_MRD, BAR_0, 'h0000, 12), CPL_CA, 11, "bar0 read of three dws");
    dropped(SOURCE, request(TLP_MWR, BAR_0, 'h2000, 16), 11, "bar0 write of four dws");

    // unmapped bar0 offset reads as zero, and a locked page ignores the host
    counts(SOURCE, previous);
    tlp = request(TLP_MRD, BAR_0, 'h5000, 4);
    begin
      kntb_read entry;
      logic [31:0] zero[$];
      zero.push_back(32'h0);
      bar0_read_expect(SOURCE, 'h5000, zero, entry);
      wait_read(entry, 5000);
      expect_read(entry, CPL_SC, "unmapped bar0 read");
    end
    logged = '0;
    logged.tlp_type = TLP_MRD;
    logged.addr = 'h5000;
    logged.length = 1;
    logged.first_be = 4'hF;
    wait_cycles(20);
    expect_capture(SOURCE, 11, logged, previous, 1, "unmapped bar0 read");

    env.mgmt.set_lock(SOURCE, 2'b01);
    counts(SOURCE, previous);
    void'(env.host[SOURCE].write_dw(BAR_0, 'h1820, 24));
    wait_cycles(WAIT_CYCLES);
    logged.tlp_type = TLP_MWR;
    logged.addr = 'h1820;
    expect_capture(SOURCE, 11, logged, previous, 1, "write into a locked page");
    env.mgmt.read_expect(kntb_mgmt::port_address(SOURCE, 'h1820), 32'd20, '1, "BAR2_SLOT_LOG2 behind the lock");
    env.mgmt.set_lock(SOURCE, 2'b00);

    // requests the bridge does not support
    rejected_read(SOURCE, request(TLP_MRD, BAR_NONE, 'h100, 8), CPL_UR, 6, "read with no bar hit");
    dropped(SOURCE, request(TLP_MWR, BAR_NONE, 'h100, 8), 6, "write with no bar hit");
    rejected_read(SOURCE, request(TLP_IORD, BAR_NONE, 'h0, 4), CPL_UR, 6, "i/o read");
    rejected_read(SOURCE, request(TLP_CFGRD, BAR_NONE, 'h0, 4), CPL_UR, 6, "configuration read");
    rejected_read(SOURCE, request(TLP_MRDLK, BAR_2, env.bar2_offset(1, 'h40), 4), CPL_UR, 6, "locked read");
    tlp = new();
    tlp.hdr.tlp_type = TLP_MSG;
    tlp.hdr.requester_id = env.host[SOURCE].requester_id;
    dropped(SOURCE, tlp, 6, "message");

    // the management interrupt follows status and enable
    env.mgmt.write(20'h00024, 32'(1) << (8 * SOURCE));
    dropped(SOURCE, request(TLP_MWR, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT, 0), 8), 1, "miss with interrupt");
    env.mgmt.read(20'h00020, value);
    if (env.mgmt.vif.irq !== 1'b0) begin
      kntb_error("ntb_mgmt_irq high after its status was cleared");
    end
    counts(SOURCE, previous);
    env.controller[SOURCE].send(request(TLP_MWR, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT, 0), 8));
    wait_cycles(WAIT_CYCLES);
    if (env.mgmt.vif.irq !== 1'b1) begin
      kntb_error("ntb_mgmt_irq low with an enabled status bit set");
    end
    env.mgmt.write(20'h00020, 32'hFFFF_FFFF);
    env.mgmt.write(20'h00024, 32'h0);
    env.mgmt.error_clear(SOURCE);
  endtask
endclass
