// 64-bit segment entries and bar2 bases staged per requester and committed by the high word
class kntb_test_regs_staging extends kntb_test_doorbell_base;
  localparam int SOURCE = 1;
  localparam int unsigned FIRST_SEGMENT = 64;
  localparam int unsigned ROUNDS = 24;

  function new();
    super.new();
    watchdog_cycles = 300000;
  endfunction

  function longint unsigned segment_offset(int index, longint unsigned offset);
    return env.bar4_offset(index, offset);
  endfunction

  // a read and a write through a segment, whose outcome the reference model decides from the committed entry
  task automatic use_segment(int index);
    byte unsigned data[$];
    kntb_read entry;
    random_bytes(32, data);
    void'(env.host[SOURCE].write(BAR_4, segment_offset(index, 'h100), data));
    read(SOURCE, BAR_4, segment_offset(index, 'h100), 32, entry);
    entry.status_free = 1'b1;
    wait_read(entry, 5000);
  endtask

  task automatic check_entry(int port, int index, string what);
    env.mgmt.read_check(kntb_mgmt::port_address(port, 'h1000 + 8 * index), {what, ", low word"});
    env.mgmt.read_check(kntb_mgmt::port_address(port, 'h1004 + 8 * index), {what, ", high word"});
  endtask

  static function logic [31:0] random_low(int source);
    int peer_port;
    peer_port = (source + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
    return kntb_mgmt::segment_low(1'b1, peer_port, {32'h0, $urandom()} & 64'h0000_0000_3FFF_F000);
  endfunction

  virtual task body();
    int low_index;
    int high_index;
    logic [31:0] low;
    logic [3:0] strobes;
    int writer;

    env.program_default();
    wait_credits();

    // entries written once, so that reads never depend on their reset values
    for (int index = FIRST_SEGMENT; index <= FIRST_SEGMENT + 8; index++) begin
      env.mgmt.segment(SOURCE, index, (SOURCE + 1) % NUM_PORTS, 64'h0, 1'b0);
    end
    for (int round = 0; round < ROUNDS; round++) begin
      low_index = FIRST_SEGMENT + $urandom_range(7);
      high_index = kntb_controller::percent(70) ? low_index : FIRST_SEGMENT + $urandom_range(7);
      low = random_low(SOURCE);
      writer = $urandom_range(2);

      // a low word alone changes nothing that reads or translation can see
      case (writer)
        0: begin
          strobes = kntb_controller::percent(30) ? 4'($urandom_range(15, 1)) : 4'hF;
          env.mgmt.write(kntb_mgmt::port_address(SOURCE, 'h1000 + 8 * low_index), low, strobes);
        end
        default: reg_write(SOURCE, 'h1000 + 8 * low_index, low);
      endcase
      check_entry(SOURCE, low_index, $sformatf("round %0d, after the low word", round));
      use_segment(low_index);

      // another requester's complete write in between leaves this staging register alone
      if (kntb_controller::percent(50)) begin
        if (writer == 0) begin
          reg_write(SOURCE, 'h1000 + 8 * (FIRST_SEGMENT + 8), random_low(SOURCE));
          reg_write(SOURCE, 'h1004 + 8 * (FIRST_SEGMENT + 8), 32'h0);
        end else begin
          env.mgmt.segment(SOURCE, FIRST_SEGMENT + 8, (SOURCE + 1) % NUM_PORTS, 64'h0000_0000_2000_0000);
        end
        check_entry(SOURCE, FIRST_SEGMENT + 8, $sformatf("round %0d, entry of the other requester", round));
      end

      // the high word commits the whole staging register to the entry it addresses
      case (writer)
        0: env.mgmt.port_write(SOURCE, 'h1004 + 8 * high_index, 32'h0);
        default: reg_write(SOURCE, 'h1004 + 8 * high_index, 32'h0);
      endcase
      check_entry(SOURCE, high_index, $sformatf("round %0d, after the high word", round));
      use_segment(high_index);
      wait_hosts_idle();
    end
  endtask
endclass
