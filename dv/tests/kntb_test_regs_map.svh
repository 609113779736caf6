// layout of bar0 pages 3 and 4
class kntb_test_regs_map extends kntb_test_doorbell_base;
  localparam int unsigned VECTORS_PER_HOST = 10;

  // expected value of every register the test wrote, per host bar0 offset
  logic [31:0] expected[NUM_PORTS][int unsigned];

  function new();
    super.new();
    watchdog_cycles = 400000;
  endfunction

  static function logic [31:0] field_mask(int unsigned offset);
    if (offset < 'h3200) begin
      case (offset % 16)
        0: return 32'hFFFF_FFFC;
        12: return 32'h0000_0001;
        default: return 32'hFFFF_FFFF;
      endcase
    end
    case ((offset - PEER_BLOCKS) % 'h80)
      DB_VECTOR: return 32'h001F_1F1F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // one write from the host or, with random byte enables, from management
  task automatic write_register(int host, int unsigned offset, logic [31:0] value);
    logic [3:0] strobes;
    logic [31:0] lanes;
    logic [31:0] old_value;
    int shared_host;
    int unsigned shared_offset;
    old_value = expected[host].exists(offset) ? expected[host][offset] : register_reset(offset);

    // a scratchpad is one register of the host pair, so the peer's earlier writes stand in its old value
    shared_host = -1;
    if (offset >= PEER_BLOCKS && (offset - PEER_BLOCKS) % 'h80 >= SPAD && (offset - PEER_BLOCKS) % 'h80 < SPAD + 32)
    begin
      shared_host = (offset - PEER_BLOCKS) / 'h80;
      shared_offset = peer(host, (offset - PEER_BLOCKS) % 'h80);
      if (!expected[host].exists(offset) && expected[shared_host].exists(shared_offset)) begin
        old_value = expected[shared_host][shared_offset];
      end
    end
    if (kntb_controller::percent(30)) begin
      // the host's own writes go first, because management and the host are two requesters
      reg_sync(host);
      strobes = 4'($urandom_range(15, 1));
      env.mgmt.write(kntb_mgmt::port_address(host, offset), value, strobes);
    end else begin
      strobes = 4'hF;
      reg_post(host, offset, value);
    end
    lanes = kntb_model_regs::byte_mask(strobes) & field_mask(offset);
    expected[host][offset] = (old_value & ~lanes) | (value & lanes);
    if (shared_host >= 0) begin
      expected[shared_host][shared_offset] = expected[host][offset];
    end
  endtask

  function logic [31:0] register_reset(int unsigned offset);
    if (offset < 'h3200) begin
      return (offset % 16 == 12) ? 32'h1 : 32'h0;
    end
    if ((offset - PEER_BLOCKS) % 'h80 == DB_VECTOR) begin
      return kntb_test_regs_reset::default_vectors((offset - PEER_BLOCKS) / 'h80);
    end
    return 32'h0;
  endfunction

  task automatic check_written(int host);
    int unsigned offset;
    logic [31:0] value;
    logic [31:0] pair[$];
    kntb_read entry;
    if (!expected[host].first(offset)) begin
      return;
    end
    do begin
      env.mgmt.read_expect(kntb_mgmt::port_address(host, offset), expected[host][offset], '1,
                           $sformatf("port %0d offset %h through management", host, offset));
      if (offset % 8 == 0 && expected[host].exists(offset + 4) && kntb_controller::percent(50)) begin
        pair = {expected[host][offset], expected[host][offset+4]};
        bar0_read_expect(host, offset, pair, entry);
        wait_read(entry, 5000);
        expect_read(entry, CPL_SC, "two-dw read of pages 3 and 4");
      end else begin
        reg_expect(host, offset, expected[host][offset], $sformatf("port %0d offset %h", host, offset));
      end
    end while (expected[host].next(offset));
  endtask

  task automatic check_unmapped(int host, int unsigned offset);
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] data;
    logic [1:0] response;
    env.mgmt.error_count(host, ERR_BAR0_ACCESS, count_before);
    reg_post(host, offset, $urandom());
    reg_expect(host, offset, 32'h0, $sformatf("unmapped offset %h", offset));
    env.mgmt.error_count(host, ERR_BAR0_ACCESS, count_after);
    if (count_after != count_before + 2) begin
      kntb_error($sformatf("host %0d write and read of unmapped offset %h: ERR_COUNT(%0d, %0d) went from %0d to %0d",
                           host, offset, host, ERR_BAR0_ACCESS, count_before, count_after));
    end
    env.mgmt.write_resp(kntb_mgmt::port_address(host, offset), $urandom(), 4'hF, response);
    if (response != kntb_mgmt::RESP_SLVERR) begin
      kntb_error($sformatf("management write of unmapped bar0 offset %h of port %0d: response %0d", offset, host,
                           response));
    end
    env.mgmt.read_resp(kntb_mgmt::port_address(host, offset), data, response);
    if (response != kntb_mgmt::RESP_SLVERR) begin
      kntb_error($sformatf("management read of unmapped bar0 offset %h of port %0d: response %0d", offset, host,
                           response));
    end
  endtask

  // writes to read-only registers change nothing and log nothing
  task automatic check_read_only(int host, int k);
    logic [31:0] count_before;
    logic [31:0] count_after;
    int unsigned offsets[$];
    offsets = {MSIX_PBA_LO, MSIX_PBA_LO + 4, peer(k, MSG_IN), peer(k, MSG_IN + 12)};
    env.mgmt.error_count(host, ERR_BAR0_ACCESS, count_before);
    foreach (offsets[i]) begin
      reg_post(host, offsets[i], 32'hFFFF_FFFF);
    end
    reg_post(host, peer(k, MSG_STATUS), 32'h0000_000F);
    reg_sync(host);
    foreach (offsets[i]) begin
      reg_expect(host, offsets[i], 32'h0, $sformatf("read-only offset %h after a write", offsets[i]));
    end
    reg_expect(host, peer(k, MSG_STATUS), 32'h0, "OUT_FULL after a write of ones");
    env.mgmt.error_count(host, ERR_BAR0_ACCESS, count_after);
    if (count_after != count_before) begin
      kntb_error($sformatf("writes to read-only registers of host %0d were logged: ERR_COUNT went from %0d to %0d", host,
                           count_before, count_after));
    end
  endtask

  virtual task body();
    int unsigned vector;
    int unsigned base;
    int k;

    env.program_default();
    wait_credits();
    for (int host = 0; host < NUM_PORTS; host++) begin
      // msi-x table, vectors 0 and 31 and some between
      for (int n = 0; n < VECTORS_PER_HOST; n++) begin
        vector = (n == 0) ? 0 : (n == 1) ? 31 : $urandom_range(30, 1);
        base = MSIX_TABLE + 16 * vector;
        for (int word = 0; word < 4; word++) begin
          write_register(host, base + 4 * word, $urandom());
        end
      end

      // doorbell masks, vector maps and scratchpads toward every peer
      for (k = 0; k < NUM_PORTS; k++) begin
        if (k == host) begin
          continue;
        end
        write_register(host, peer(k, DB_MASK), $urandom());
        write_register(host, peer(k, DB_VECTOR), $urandom());
        write_register(host, peer(k, SPAD + 4 * $urandom_range(7)), $urandom());
      end
      reg_sync(host);
      check_written(host);

      k = (host + 1) % NUM_PORTS;
      check_read_only(host, k);
    end
    for (int host = 0; host < NUM_PORTS; host++) begin
      int unsigned gaps[$];
      k = (host + 1) % NUM_PORTS;
      gaps = {'h3200, 'h37FC, 'h3808, 'h3FFC, peer(host, DB_OUT), peer(host, SPAD), peer(k, 'h14), peer(k, 'h1C),
              peer(k, 'h60), peer(k, 'h7C), 'h4200, 'h4FFC};
      foreach (gaps[i]) begin
        check_unmapped(host, gaps[i]);
      end
    end
  endtask
endclass
