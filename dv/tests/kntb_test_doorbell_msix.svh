// doorbells, messages, scratchpads and msi-x through the bar0 pages 3 and 4 of the hosts
class kntb_test_doorbell_base extends kntb_test;
  localparam int unsigned MSIX_TABLE = 'h3000;
  localparam int unsigned MSIX_PBA_LO = 'h3800;
  localparam int unsigned PEER_BLOCKS = 'h4000;
  localparam int unsigned DB_OUT = 'h00;
  localparam int unsigned DB_IN = 'h04;
  localparam int unsigned DB_MASK = 'h08;
  localparam int unsigned DB_VECTOR = 'h0C;
  localparam int unsigned MSG_STATUS = 'h10;
  localparam int unsigned MSG_OUT = 'h20;
  localparam int unsigned MSG_IN = 'h30;
  localparam int unsigned SPAD = 'h40;
  localparam longint unsigned MSI_BASE = 64'h0000_0000_FEE0_0000;
  localparam int unsigned MSI_WINDOW = 'h200;
  localparam int unsigned INTERRUPT_WAIT = 3000;
  localparam int unsigned INTERRUPT_SETTLE = 200;

  function new();
    super.new();
    watchdog_cycles = 200000;
  endfunction

  static function int unsigned peer(int k, int unsigned register);
    return PEER_BLOCKS + 'h80 * k + register;
  endfunction

  static function longint unsigned msi_address(int vector);
    return MSI_BASE + 16 * vector;
  endfunction

  static function logic [31:0] msi_data(int host, int vector);
    return 32'h00A0_0000 | (32'(host) << 8) | 32'(vector);
  endfunction

  // vectors of the default map: bell k, message 4 + k, empty 8 + k for peer k
  static function int bell_vector(int k);
    return k;
  endfunction

  static function int message_vector(int k);
    return 4 + k;
  endfunction

  static function int empty_vector(int k);
    return 8 + k;
  endfunction

  function void msix_config(int host, bit enable, bit function_mask);
    kntb_port_cfg_t cfg;
    cfg = env.controller[host].cfg;
    cfg.msix_enable = enable;
    cfg.msix_function_mask = function_mask;
    env.set_port_cfg(host, cfg);
  endfunction

  // a register write sent by the host, executed at some later cycle
  function void reg_post(int host, int unsigned offset, logic [31:0] value);
    void'(env.host[host].write_dw(BAR_0, offset, value));
  endfunction

  // a host's register accesses execute in the order it sent them, so once a read of its own bar0 has
  // completed every write it sent before has executed
  task automatic reg_sync(int host);
    logic [31:0] value;
    reg_read(host, 'h0000, value);
  endtask

  task automatic reg_write(int host, int unsigned offset, logic [31:0] value);
    reg_post(host, offset, value);
    reg_sync(host);
  endtask

  task automatic reg_read(int host, int unsigned offset, output logic [31:0] value);
    kntb_read entry;
    read(host, BAR_0, offset, 4, entry);
    wait_read(entry, 5000);
    value = '0;
    if (entry.done && entry.data.size() == 4) begin
      value = {entry.data[3], entry.data[2], entry.data[1], entry.data[0]};
    end
  endtask

  task automatic reg_expect(int host, int unsigned offset, logic [31:0] expected, string what,
                            logic [31:0] mask = '1);
    logic [31:0] value;
    reg_read(host, offset, value);
    if ((value & mask) != (expected & mask)) begin
      kntb_error($sformatf("%s: host %0d register %h reads %h, expected %h (mask %h)", what, host, offset, value,
                           expected, mask));
    end
  endtask

  // every vector of the host programmed to its own address and data, the listed ones unmasked
  task automatic program_vectors(int host, logic [31:0] unmasked);
    msix_config(host, 1'b1, 1'b0);
    env.model.allow_interrupts(host, MSI_BASE, MSI_WINDOW);
    env.host[host].record_writes = 1'b1;
    for (int v = 0; v < 32; v++) begin
      throttle(host, 16);
      reg_post(host, MSIX_TABLE + 16 * v, msi_address(v));
      reg_post(host, MSIX_TABLE + 16 * v + 4, 32'h0);
      reg_post(host, MSIX_TABLE + 16 * v + 8, msi_data(host, v));
      reg_post(host, MSIX_TABLE + 16 * v + 12, unmasked[v] ? 32'h0 : 32'h1);
    end
    reg_sync(host);
    wait_hosts_idle();
  endtask

  // msi-x writes the host received at the address of a vector, and where the last one lies in its write log
  function int unsigned interrupts(int host, int vector, output int last_index, input bit check_data = 1'b0);
    int unsigned count;
    count = 0;
    last_index = -1;
    foreach (env.host[host].write_log[i]) begin
      if (env.host[host].write_log[i].hdr.addr == msi_address(vector)) begin
        count++;
        last_index = i;
        if (check_data && (env.host[host].write_log[i].payload.size() != 4 ||
            {env.host[host].write_log[i].payload[3], env.host[host].write_log[i].payload[2],
             env.host[host].write_log[i].payload[1], env.host[host].write_log[i].payload[0]} != msi_data(host, vector))) begin
          kntb_error($sformatf("host %0d: interrupt write of vector %0d carries the wrong data: %s", host, vector,
                               env.host[host].write_log[i].sprint()));
        end
      end
    end
    return count;
  endfunction

  // an interrupt write leaves some cycles after the access that raised it, so wait for the count to
  // reach its expected value and then a little longer for writes that should not come
  task automatic settled_interrupts(int host, int vector, int unsigned expected, output int unsigned count);
    int last_index;
    int unsigned waited;
    waited = 0;
    while (interrupts(host, vector, last_index) < expected && waited < INTERRUPT_WAIT) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(INTERRUPT_SETTLE);
    count = interrupts(host, vector, last_index, 1'b1);
  endtask

  task automatic expect_interrupts(int host, int vector, int unsigned expected, string what);
    int unsigned count;
    settled_interrupts(host, vector, expected, count);
    if (count != expected) begin
      kntb_error($sformatf("%s: host %0d received %0d interrupt writes of vector %0d, expected %0d", what, host, count,
                           vector, expected));
    end
  endtask

  // two register writes, one from each host, that start on their links in the same cycle
  task automatic same_cycle_writes(int first, int unsigned first_offset, logic [31:0] first_value, int second,
                                   int unsigned second_offset, logic [31:0] second_value);
    int unsigned idle[2];
    idle[0] = env.controller[first].idle_percent;
    idle[1] = env.controller[second].idle_percent;
    env.controller[first].idle_percent = 0;
    env.controller[second].idle_percent = 0;
    while (env.controller[first].pending_count() != 0 || env.controller[second].pending_count() != 0) begin
      wait_cycles(1);
    end
    reg_post(first, first_offset, first_value);
    reg_post(second, second_offset, second_value);
    wait_cycles(4);
    env.controller[first].idle_percent = idle[0];
    env.controller[second].idle_percent = idle[1];
    reg_sync(first);
    reg_sync(second);
  endtask
endclass

// a doorbell rung behind a 4 KB write: its interrupt write never reaches the receiver before the last data byte,
// nor before a write that a third host had sent to the receiver before the doorbell
class kntb_test_doorbell_msix extends kntb_test_doorbell_base;
  localparam int SENDER = 0;
  localparam int RECEIVER = 1;
  localparam int OTHER = 2;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned OTHER_MARGIN = 64;

  virtual function void configure();
    env.controller[RECEIVER].consume_percent[CLS_P] = 20;
  endfunction

  virtual task body();
    byte unsigned data[$];
    logic [31:0] bits;
    logic [31:0] rung;
    int last_data;
    int last_interrupt;
    int unsigned log_start;

    env.program_default();
    wait_credits();
    program_vectors(RECEIVER, 32'hFFFF_FFFF);
    rung = '0;
    for (int round = 0; round < ROUNDS; round++) begin
      log_start = env.host[RECEIVER].write_log.size();
      for (int n = 0; n < 8; n++) begin
        random_bytes(512, data);
        void'(write_tracked(SENDER, BAR_2, env.bar2_offset(RECEIVER, 'h1000 * round + 512 * n), data));
      end

      // the third host's write has left its link well before the doorbell write can execute
      if (round % 2 == 1) begin
        for (int n = 0; n < 4; n++) begin
          random_bytes(512, data);
          void'(write_tracked(OTHER, BAR_2, env.bar2_offset(RECEIVER, 'h8000 + 'h1000 * round + 512 * n), data));
        end
        while (env.controller[OTHER].pending_count() != 0) begin
          wait_cycles(1);
        end
        wait_cycles(OTHER_MARGIN);
      end
      bits = $urandom() | 32'h1;
      rung |= bits;
      reg_write(SENDER, peer(RECEIVER, DB_OUT), bits);
      wait_hosts_idle();
      expect_interrupts(RECEIVER, bell_vector(SENDER), round + 1, $sformatf("round %0d", round));

      // the interrupt comes after every piece of the 4 KB write
      last_data = -1;
      last_interrupt = -1;
      for (int i = log_start; i < env.host[RECEIVER].write_log.size(); i++) begin
        if (env.host[RECEIVER].write_log[i].hdr.addr == msi_address(bell_vector(SENDER))) begin
          last_interrupt = i;
        end else begin
          last_data = i;
        end
      end
      if (last_interrupt < 0) begin
        kntb_error($sformatf("round %0d: no interrupt write for the doorbell", round));
      end else if (last_interrupt < last_data) begin
        kntb_error($sformatf("round %0d: the interrupt write arrived before the last piece of the data written before it",
                             round));
      end
      reg_expect(RECEIVER, peer(SENDER, DB_IN), rung, "doorbell as the receiver sees it");
      reg_expect(SENDER, peer(RECEIVER, DB_OUT), rung, "doorbell as the sender sees it");
    end

    // the receiver clears what it has read, which raises nothing
    reg_write(RECEIVER, peer(SENDER, DB_IN), rung);
    reg_expect(RECEIVER, peer(SENDER, DB_IN), 32'h0, "doorbell after the clear");
    wait_hosts_idle();
    expect_interrupts(RECEIVER, bell_vector(SENDER), ROUNDS, "after the clear");

    // the interrupt writes land in the receiver's memory as well
    bits = msi_data(RECEIVER, bell_vector(SENDER));
    for (int i = 0; i < 4; i++) begin
      expected_memory[RECEIVER][msi_address(bell_vector(SENDER)) + i] = bits[8*i+:8];
    end
    check_expected_memory();
  endtask
endclass

// doorbell bits set by the sender and cleared by the receiver in the same cycle, and through management
class kntb_test_doorbell_race extends kntb_test_doorbell_base;
  localparam int SENDER = 2;
  localparam int RECEIVER = 3;

  virtual task body();
    logic [31:0] start;
    logic [31:0] set;
    logic [31:0] clear;
    logic [31:0] value;
    logic [31:0] free;
    int unsigned expected;

    env.program_default();
    wait_credits();
    program_vectors(RECEIVER, 32'hFFFF_FFFF);
    expected = 0;
    for (int round = 0; round < 12; round++) begin
      start = $urandom();
      set = $urandom();
      clear = $urandom();
      reg_write(RECEIVER, peer(SENDER, DB_IN), 32'hFFFF_FFFF);
      wait_hosts_idle();
      if (start != 0) begin
        reg_write(SENDER, peer(RECEIVER, DB_OUT), start);
        expected++;
      end
      wait_hosts_idle();
      if (round % 3 == 2) begin
        // management clears through the receiver's bar0 copy while the sender sets
        fork
          reg_write(SENDER, peer(RECEIVER, DB_OUT), set);
          env.mgmt.port_write(RECEIVER, peer(SENDER, DB_IN), clear);
        join
      end else begin
        same_cycle_writes(SENDER, peer(RECEIVER, DB_OUT), set, RECEIVER, peer(SENDER, DB_IN), clear);
      end
      expected += (set != 0);
      wait_hosts_idle();

      // bits written by one side take that side's value, bits written by both may take either
      free = set & clear;
      value = ((start & ~clear) | set) & ~free;
      reg_expect(RECEIVER, peer(SENDER, DB_IN), value,
                 $sformatf("round %0d, set %h and clear %h over %h, receiver", round, set, clear, start), ~free);
      reg_read(SENDER, peer(RECEIVER, DB_OUT), value);
      reg_expect(RECEIVER, peer(SENDER, DB_IN), value, $sformatf("round %0d, both sides agree", round));
      wait_hosts_idle();
      expect_interrupts(RECEIVER, bell_vector(SENDER), expected, $sformatf("round %0d", round));
    end
  endtask
endclass

// masked vectors keep their pending bits, the function mask and msi-x enable, and doorbell masks
class kntb_test_msix_mask extends kntb_test_doorbell_base;
  localparam int SENDER = 1;
  localparam int RECEIVER = 0;

  task automatic ring(logic [31:0] bits);
    reg_write(SENDER, peer(RECEIVER, DB_OUT), bits);
    wait_hosts_idle();
  endtask

  virtual task body();
    int vector;
    vector = bell_vector(SENDER);
    env.program_default();
    wait_credits();
    program_vectors(RECEIVER, 32'h0);

    // masked vector: pending bit, no write; two rings merge into one write at the unmask
    ring(32'h1);
    ring(32'h2);
    expect_interrupts(RECEIVER, vector, 0, "masked vector");
    reg_expect(RECEIVER, MSIX_PBA_LO, 32'h1 << vector, "pending bit of the masked vector");
    reg_write(RECEIVER, MSIX_TABLE + 16 * vector + 8, msi_data(RECEIVER, vector));
    reg_write(RECEIVER, MSIX_TABLE + 16 * vector + 12, 32'h0);
    wait_hosts_idle();
    expect_interrupts(RECEIVER, vector, 1, "unmasked vector");
    reg_expect(RECEIVER, MSIX_PBA_LO, 32'h0, "pending bit after the unmask");

    // function mask
    msix_config(RECEIVER, 1'b1, 1'b1);
    wait_cycles(4);
    ring(32'h4);
    expect_interrupts(RECEIVER, vector, 1, "function masked");
    reg_expect(RECEIVER, MSIX_PBA_LO, 32'h1 << vector, "pending bit under the function mask");
    msix_config(RECEIVER, 1'b1, 1'b0);
    wait_cycles(4);
    wait_hosts_idle();
    expect_interrupts(RECEIVER, vector, 2, "function mask cleared");

    // msi-x disabled: the interrupt is discarded and sets no pending bit
    msix_config(RECEIVER, 1'b0, 1'b0);
    wait_cycles(4);
    ring(32'h8);
    reg_expect(RECEIVER, MSIX_PBA_LO, 32'h0, "no pending bit while msi-x is disabled");
    msix_config(RECEIVER, 1'b1, 1'b0);
    wait_cycles(4);
    wait_hosts_idle();
    expect_interrupts(RECEIVER, vector, 2, "msi-x disabled");

    // a doorbell bit masked by the receiver raises nothing until the mask is cleared with the bit still set
    reg_write(RECEIVER, peer(SENDER, DB_IN), 32'hFFFF_FFFF);
    reg_write(RECEIVER, peer(SENDER, DB_MASK), 32'h0000_0100);
    ring(32'h0000_0100);
    expect_interrupts(RECEIVER, vector, 2, "masked doorbell bit");
    reg_expect(RECEIVER, peer(SENDER, DB_IN), 32'h0000_0100, "masked doorbell bit is still set");
    reg_write(RECEIVER, peer(SENDER, DB_MASK), 32'h0);
    wait_hosts_idle();
    expect_interrupts(RECEIVER, vector, 3, "doorbell mask cleared over a set bit");

    // a table entry rewritten while its vector is pending sends the new values
    reg_write(RECEIVER, MSIX_TABLE + 16 * vector + 12, 32'h1);
    ring(32'h0000_0200);
    reg_write(RECEIVER, MSIX_TABLE + 16 * vector, msi_address(vector + 16));
    reg_write(RECEIVER, MSIX_TABLE + 16 * vector + 8, msi_data(RECEIVER, vector + 16));
    reg_write(RECEIVER, MSIX_TABLE + 16 * vector + 12, 32'h0);
    wait_hosts_idle();
    expect_interrupts(RECEIVER, vector, 3, "old address after the rewrite");
    expect_interrupts(RECEIVER, vector + 16, 1, "new address after the rewrite");
  endtask
endclass

// a message written and acknowledged in the same cycle, with the message full and with it empty
class kntb_test_message_race extends kntb_test_doorbell_base;
  localparam int WRITER = 0;
  localparam int READER = 2;

  virtual task body();
    logic [31:0] old_data;
    logic [31:0] new_data;
    logic [31:0] status;
    logic [31:0] value;
    int unsigned messages;
    int unsigned empties;
    int unsigned got_messages;
    int unsigned got_empties;
    int j;

    env.program_default();
    wait_credits();
    program_vectors(READER, 32'hFFFF_FFFF);
    program_vectors(WRITER, 32'hFFFF_FFFF);
    messages = 0;
    empties = 0;
    for (int round = 0; round < 16; round++) begin
      j = round % 4;
      old_data = $urandom();
      new_data = $urandom();

      // full in even rounds, empty in odd ones
      if (round % 2 == 0) begin
        reg_write(WRITER, peer(READER, MSG_OUT + 4 * j), old_data);
        messages++;
        wait_hosts_idle();
        reg_expect(WRITER, peer(READER, MSG_STATUS), 32'h1 << j, "message full before the race", 32'hF);
      end
      same_cycle_writes(WRITER, peer(READER, MSG_OUT + 4 * j), new_data, READER, peer(WRITER, MSG_STATUS),
                        32'h100 << j);
      wait_hosts_idle();
      reg_read(WRITER, peer(READER, MSG_STATUS), status);
      reg_read(READER, peer(WRITER, MSG_IN + 4 * j), value);
      if (round % 2 == 0) begin
        // acknowledge first: new data, full, both vectors; write first: old data, empty, only the empty vector
        empties++;
        if (status[j]) begin
          messages++;
          if (value != new_data) begin
            kntb_error($sformatf("round %0d: message full after the race but holds %h, not %h", round, value, new_data));
          end
        end else if (value != old_data) begin
          kntb_error($sformatf("round %0d: message empty after the race but holds %h, not %h", round, value, old_data));
        end
      end else begin
        // acknowledge first: stored and full; write first: stored, acknowledged and empty with both vectors
        messages++;
        if (value != new_data) begin
          kntb_error($sformatf("round %0d: the write to an empty message was lost: %h, not %h", round, value, new_data));
        end
        if (!status[j]) begin
          empties++;
        end
      end
      settled_interrupts(READER, message_vector(WRITER), messages, got_messages);
      settled_interrupts(WRITER, empty_vector(READER), empties, got_empties);
      if (got_messages != messages || got_empties != empties) begin
        kntb_error($sformatf("round %0d: %0d message and %0d empty interrupts, expected %0d and %0d", round,
                             got_messages, got_empties, messages, empties));
      end

      // leave the message empty
      if (status[j]) begin
        reg_write(READER, peer(WRITER, MSG_STATUS), 32'h100 << j);
        empties++;
        wait_hosts_idle();
      end
    end
  endtask
endclass

// scratchpads shared by both hosts of a pair and management, and page locks that leave pages 3 and 4 open
class kntb_test_scratchpad extends kntb_test_doorbell_base;
  virtual task body();
    logic [31:0] value;
    logic [31:0] first_value;
    logic [31:0] second_value;
    logic [31:0] other;
    int first;
    int second;
    int index;

    env.program_default();
    wait_credits();
    for (int lock = 0; lock < 2; lock++) begin
      if (lock == 1) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          env.mgmt.set_lock(p, 2'b11);
        end
      end
      for (int round = 0; round < 24; round++) begin
        first = $urandom_range(NUM_PORTS - 1);
        second = (first + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
        index = $urandom_range(7);
        first_value = $urandom();
        second_value = $urandom();
        case (round % 3)
          0: begin
            reg_write(first, peer(second, SPAD + 4 * index), first_value);
            wait_hosts_idle();
            reg_expect(second, peer(first, SPAD + 4 * index), first_value, "scratchpad written by the peer");
          end
          1: begin
            same_cycle_writes(first, peer(second, SPAD + 4 * index), first_value, second,
                              peer(first, SPAD + 4 * index), second_value);
            wait_hosts_idle();
            reg_read(first, peer(second, SPAD + 4 * index), value);
            reg_read(second, peer(first, SPAD + 4 * index), other);
            if (value != other || (value != first_value && value != second_value)) begin
              kntb_error($sformatf("scratchpad %0d of hosts %0d and %0d after writes in one cycle: %h and %h, written %h and %h",
                                   index, first, second, value, other, first_value, second_value));
            end
          end
          default: begin
            env.mgmt.port_write(first, peer(second, SPAD + 4 * index), first_value);
            reg_expect(second, peer(first, SPAD + 4 * index), first_value, "scratchpad written by management");
          end
        endcase

        // a locked lookup page ignores the host; the model checks the read back
        if (lock == 1) begin
          reg_write(first, 'h1900 + 4 * index, second_value);
          reg_read(first, 'h1900 + 4 * index, value);
        end
      end
    end
  endtask
endclass

// the aperture of one host rewritten by management under traffic from the other three
class kntb_test_aperture_rewrite extends kntb_test;
  localparam int TARGET = 3;

  function new();
    super.new();
    watchdog_cycles = 300000;
  endfunction

  virtual function void configure();
    reads_status_free = 1'b1;
  endfunction

  virtual task body();
    longint unsigned low;
    longint unsigned high;
    env.program_default();
    wait_credits();
    fork
      random_requests(0, 300, 4'b1000);
      random_requests(1, 300, 4'b1000);
      random_requests(2, 300, 4'b1000);
      begin
        for (int n = 0; n < 12; n++) begin
          wait_cycles($urandom_range(400, 50));
          low = 64'h0000_0001_0000_0000 + longint'($urandom_range(3)) * 64'h1000_0000;
          high = low + 64'h0FFF_FFFF;
          if (n % 3 == 2) begin
            low = 0;
            high = '1;
          end
          env.mgmt.aperture(TARGET, low, high);
        end
        env.mgmt.aperture(TARGET, 0, '1);
      end
    join
  endtask
endclass
