// host writes under every setting of the lock bits
class kntb_test_regs_lock extends kntb_test_doorbell_base;
  localparam int unsigned ROUNDS = 16;
  localparam int unsigned WRITES = 12;
  localparam int unsigned FIRST_SPARE_SEGMENT = 128;

  function new();
    super.new();
    watchdog_cycles = 300000;
  endfunction

  // a mapped offset of page 1 or page 2, eight-byte aligned when the access has two dws
  static function int unsigned random_offset_in(int page, bit two_dws);
    int unsigned offset;
    if (page == 1) begin
      case ($urandom_range(4))
        0: offset = 'h1000 + 8 * $urandom_range(FIRST_SPARE_SEGMENT + 63, FIRST_SPARE_SEGMENT);
        1: offset = two_dws ? 'h1800 + 8 * $urandom_range(3) : 'h1820 + 4 * $urandom_range(2);
        2: offset = two_dws ? 'h1900 + 8 * $urandom_range(15) : 'h1830;
        default: offset = 'h1900 + (two_dws ? 8 * $urandom_range(15) : 4 * $urandom_range(31));
      endcase
      if (!two_dws && offset < 'h1800) begin
        offset += 4 * $urandom_range(1);
      end
    end else begin
      offset = 'h2000 + (two_dws ? 8 * $urandom_range(5) : 4 * $urandom_range(11));
    end
    return offset;
  endfunction

  // the header that the register file logs for a bar0 access error
  static function kntb_tlp_hdr_t access_header(kntb_tlp_type_e tlp_type, int unsigned offset, int unsigned dws);
    kntb_tlp_hdr_t hdr;
    hdr = '0;
    hdr.tlp_type = tlp_type;
    hdr.addr = offset;
    hdr.length = 10'(dws);
    hdr.first_be = 4'hF;
    hdr.last_be = (dws == 2) ? 4'hF : 4'h0;
    return hdr;
  endfunction

  task automatic expect_logged(int port, kntb_tlp_hdr_t hdr, string what);
    logic [31:0] status;
    logic [31:0] words[6];
    env.mgmt.error_status(port, status);
    if (status[0] !== 1'b1 || status[7:4] != 4'(ERR_BAR0_ACCESS)) begin
      kntb_error($sformatf("%s: ERR_STATUS of port %0d is %h, expected code %0d captured", what, port, status,
                           ERR_BAR0_ACCESS));
      return;
    end
    env.mgmt.error_header(port, words);
    for (int i = 0; i < 6; i++) begin
      if (words[i] != kntb_test_errors::header_word(hdr, i)) begin
        kntb_error($sformatf("%s: ERR_HDR%0d of port %0d is %h, expected %h", what, i, port, words[i],
                             kntb_test_errors::header_word(hdr, i)));
      end
    end
  endtask

  virtual task body();
    logic [1:0] lock;
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] written;
    byte unsigned data[$];
    int unsigned offset;
    int unsigned offsets[$];
    int unsigned locked_accesses;
    int page;
    int port;
    bit two_dws;
    bit first_logged;
    kntb_tlp_hdr_t first_hdr;

    env.program_default();
    wait_credits();

    // spare entries written once, so that reads never depend on their reset values
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int index = FIRST_SPARE_SEGMENT; index < FIRST_SPARE_SEGMENT + 64; index++) begin
        env.mgmt.segment(p, index, (p + 1) % NUM_PORTS, 64'h0, 1'b0);
      end
    end
    for (int round = 0; round < ROUNDS; round++) begin
      port = round % NUM_PORTS;
      lock = 2'($urandom_range(3));
      env.mgmt.set_lock(port, lock);
      env.mgmt.error_clear(port);
      reg_expect(port, 'h0008, 32'(lock), $sformatf("round %0d, lock bits in BAR0_PORT_STATUS", round), 32'h3);
      env.mgmt.error_count(port, ERR_BAR0_ACCESS, count_before);

      // host writes, one or two dws, into both locked and open pages
      offsets.delete();
      locked_accesses = 0;
      first_logged = 1'b0;
      for (int n = 0; n < WRITES; n++) begin
        page = $urandom_range(2, 1);
        two_dws = kntb_controller::percent(30);
        offset = random_offset_in(page, two_dws);
        random_bytes(two_dws ? 8 : 4, data);
        void'(env.host[port].write(BAR_0, offset, data));
        if (env.trace) begin
          $display("host %0d writes %0d dws at %h, lock %b", port, two_dws ? 2 : 1, offset, lock);
        end
        offsets.push_back(offset);
        if (two_dws) begin
          offsets.push_back(offset + 4);
        end
        if (lock[page-1]) begin
          locked_accesses++;
          if (!first_logged) begin
            first_logged = 1'b1;
            first_hdr = access_header(TLP_MWR, offset, two_dws ? 2 : 1);
          end
        end
      end

      // a write to read-only page 0 is ignored and not logged
      reg_post(port, 'h0000, $urandom());
      reg_post(port, 'h0004, $urandom());
      reg_sync(port);

      // the register model knows which writes the locks discarded; hosts and management read back
      foreach (offsets[i]) begin
        env.mgmt.read_check(kntb_mgmt::port_address(port, offsets[i]), $sformatf("round %0d, lock %b", round, lock));
        reg_read(port, offsets[i], value);
      end
      reg_expect(port, 'h0000, ID_VALUE, "BAR0_ID count_after a host write");
      reg_expect(port, 'h0004, port_info(port), "BAR0_PORT_INFO count_after a host write");

      env.mgmt.error_count(port, ERR_BAR0_ACCESS, count_after);
      if (count_after != count_before + locked_accesses) begin
        kntb_error($sformatf("round %0d, lock %b: ERR_COUNT(%0d, %0d) went from %0d to %0d, expected %0d locked accesses",
                             round, lock, port, ERR_BAR0_ACCESS, count_before, count_after, locked_accesses));
      end
      if (first_logged) begin
        expect_logged(port, first_hdr, $sformatf("round %0d, lock %b", round, lock));
        reg_expect(port, 'h0008, (32'h1 << 8) | (32'(ERR_BAR0_ACCESS) << 12) | 32'(lock),
                   $sformatf("round %0d, BAR0_PORT_STATUS with an error", round), 32'h0000_F103);
      end else begin
        env.mgmt.error_status(port, status);
        if (status[0] !== 1'b0) begin
          kntb_error($sformatf("round %0d, lock %b: an error was captured without a locked write: %h", round, lock,
                               status));
        end
      end

      // pages 3 and 4 have no lock
      written = $urandom();
      reg_write(port, peer(next_port(port), SPAD + 4 * (round % 8)), written);
      reg_expect(next_port(port), peer(port, SPAD + 4 * (round % 8)), written, "scratchpad written under a lock");
      written = $urandom();
      reg_write(port, MSIX_TABLE + 16 * (round % 32) + 8, written);
      reg_expect(port, MSIX_TABLE + 16 * (round % 32) + 8, written, "msi-x data written under a lock");

      // management writes pass the lock
      offset = random_offset_in(1 + lock[1], 1'b0);
      env.mgmt.port_write(port, offset, $urandom());
      env.mgmt.read_check(kntb_mgmt::port_address(port, offset), "management write through a lock");

      // no interrupt class for code 11
      env.mgmt.irq_status(status);
      if (status != 0) begin
        kntb_error($sformatf("round %0d: IRQ_STATUS %h count_after bar0 access errors only", round, status));
        env.mgmt.irq_clear(status);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.set_lock(p, 2'b00);
      env.mgmt.error_clear(p);
    end
  endtask

  static function int next_port(int port);
    return (port + 1) % NUM_PORTS;
  endfunction
endclass
