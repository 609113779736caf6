// management interrupt causes raised from the ports
class kntb_test_irq_base extends kntb_test;
  localparam int unsigned EVENT_WAIT = 400;
  localparam int unsigned PIN_WAIT = 4;
  localparam int unsigned UNPROGRAMMED_SEGMENT = 200;
  localparam int unsigned CLASS_XLATE_MISS = 0;
  localparam int unsigned CLASS_PARTITION = 1;
  localparam int unsigned CLASS_APERTURE = 2;
  localparam int unsigned CLASS_FIREWALL = 3;
  localparam int unsigned CLASS_UNEXPECTED = 4;
  localparam int unsigned CLASS_TIMEOUT = 6;
  localparam int unsigned CLASS_CONTAINED = 7;
  localparam logic [31:0] STATUS_BITS = 32'hFFFF_FFFF;

  function new();
    super.new();
    watchdog_cycles = 400000;
  endfunction

  static function logic [31:0] irq_bit(int port, int unsigned irq_class);
    return 32'h1 << (8 * port + irq_class);
  endfunction

  function void expect_pin(logic expected, string what);
    if (env.mgmt.vif.irq !== expected) begin
      kntb_error($sformatf("%s: ntb_mgmt_irq is %b, expected %b", what, env.mgmt.vif.irq, expected));
    end
  endfunction

  task automatic expect_status(logic [31:0] expected, string what);
    logic [31:0] status;
    env.mgmt.irq_status(status);
    if (status != expected) begin
      kntb_error($sformatf("%s: IRQ_STATUS is %h, expected %h", what, status, expected));
    end
  endtask

  task automatic expect_captured(int port, int code, string what);
    logic [31:0] status;
    env.mgmt.error_status(port, status);
    if (status[0] !== 1'b1 || status[7:4] != 4'(code)) begin
      kntb_error($sformatf("%s: ERR_STATUS of port %0d is %h, expected code %0d", what, port, status, code));
    end
  endtask

  // status bit set by the event: check the pin through the enable mask, then clear it with a write of one
  task automatic check_and_clear(int port, int unsigned irq_class, logic [31:0] other_enables, bit enabled_before,
                                 string what);
    logic [31:0] bit_mask;
    bit_mask = irq_bit(port, irq_class);
    expect_status(bit_mask, what);
    expect_pin(enabled_before, {what, ", enable as set before the event"});

    env.mgmt.irq_enable(other_enables | bit_mask);
    wait_cycles(PIN_WAIT);
    expect_pin(1'b1, {what, ", bit enabled"});
    env.mgmt.irq_enable(other_enables & ~bit_mask);
    wait_cycles(PIN_WAIT);
    expect_pin(1'b0, {what, ", bit disabled"});

    // writes of one to other bits and of zero to this one leave it set
    env.mgmt.irq_enable(STATUS_BITS);
    env.mgmt.irq_clear(~bit_mask);
    expect_status(bit_mask, {what, ", after clearing the other bits"});
    wait_cycles(PIN_WAIT);
    expect_pin(1'b1, {what, ", every bit enabled"});
    env.mgmt.irq_clear(bit_mask);
    expect_status(32'h0, {what, ", after its clear"});
    wait_cycles(PIN_WAIT);
    expect_pin(1'b0, {what, ", after its clear"});
  endtask

  // a fresh start for one cause: nothing pending, a random enable mask that may hold the cause's bit
  task automatic prepare(int port, int unsigned irq_class, output logic [31:0] other_enables,
                         output bit enabled_before, input string what);
    env.mgmt.irq_enable(32'h0);
    env.mgmt.irq_clear(STATUS_BITS);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.error_clear(p);
    end
    expect_status(32'h0, {what, ", before the event"});
    wait_cycles(PIN_WAIT);
    expect_pin(1'b0, {what, ", before the event"});
    other_enables = $urandom() & ~irq_bit(port, irq_class);
    enabled_before = kntb_controller::percent(50);
    env.mgmt.irq_enable(other_enables | (enabled_before ? irq_bit(port, irq_class) : 32'h0));
  endtask

  function kntb_tlp posted_write(int source, kntb_bar_e bar, longint unsigned offset, int unsigned size);
    byte unsigned data[$];
    random_bytes(size, data);
    return env.host[source].make_write(bar, offset, data);
  endfunction
endclass

// translation miss, partition, aperture, firewall and unexpected completion on every port
class kntb_test_irq_causes extends kntb_test_irq_base;
  virtual task body();
    logic [31:0] other_enables;
    bit enabled_before;
    int destination;
    string what;
    kntb_tlp tlp;
    int code;
    logic [31:0] count;

    // counters start from zero for every cause
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 1; c <= ERR_UNEXPECTED; c++) begin
        env.mgmt.error_count_clear(p, c);
      end
    end

    env.program_default();
    wait_credits();
    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        destination = (port + 1 + round) % NUM_PORTS;
        for (int irq_class = CLASS_XLATE_MISS; irq_class <= CLASS_UNEXPECTED; irq_class++) begin
          what = $sformatf("port %0d, class %0d", port, irq_class);
          prepare(port, irq_class, other_enables, enabled_before, what);
          case (irq_class)
            CLASS_XLATE_MISS: begin
              code = ERR_XLATE_MISS;
              env.controller[port].send(posted_write(port, BAR_4, env.bar4_offset(UNPROGRAMMED_SEGMENT, 'h80), 16));
              wait_cycles(EVENT_WAIT);
            end
            CLASS_PARTITION: begin
              code = ERR_PARTITION;
              env.mgmt.partition(port, 4'hF & ~(4'b1 << port) & ~(4'b1 << destination));
              env.controller[port].send(posted_write(port, BAR_2, env.bar2_offset(destination, 'h200), 32));
              wait_cycles(EVENT_WAIT);
              env.mgmt.partition(port, 4'hF & ~(4'b1 << port));
            end
            CLASS_APERTURE: begin
              code = ERR_APERTURE;
              env.mgmt.aperture(destination, 64'h0000_0003_0000_0000, 64'h0000_0003_0000_0FFF);
              env.controller[port].send(posted_write(port, BAR_2, env.bar2_offset(destination, 'h400), 64));
              wait_cycles(EVENT_WAIT);
              env.mgmt.aperture(destination, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF);
            end
            CLASS_FIREWALL: begin
              code = ERR_FIREWALL;
              env.mgmt.firewall_enable(port, 1'b1);
              env.controller[port].send(posted_write(port, BAR_2, env.bar2_offset(destination, 'h600), 8));
              wait_cycles(EVENT_WAIT);
              env.mgmt.firewall_enable(port, 1'b0);
            end
            default: begin
              code = ERR_UNEXPECTED;
              tlp = new();
              tlp.hdr.tlp_type = TLP_CPLD;
              tlp.hdr.requester_id = env.controller[port].cfg.bdf;
              tlp.hdr.tag = 10'h3FF;
              tlp.hdr.completer_id = env.host[port].completer_id;
              tlp.hdr.length = 1;
              tlp.hdr.byte_count = 4;
              random_bytes(4, tlp.payload);
              env.controller[port].send(tlp);
              wait_cycles(EVENT_WAIT);
            end
          endcase
          expect_captured(port, code, what);
          check_and_clear(port, irq_class, other_enables, enabled_before, what);

          // one report since the last clear, and any write clears the counter
          env.mgmt.error_count(port, code, count);
          if (count != 1) begin
            kntb_error($sformatf("%s: ERR_COUNT(%0d, %0d) is %0d, expected 1", what, port, code, count));
          end
          env.mgmt.error_count_clear(port, code);
          env.mgmt.error_count(port, code, count);
          if (count != 0) begin
            kntb_error($sformatf("%s: ERR_COUNT(%0d, %0d) is %0d after a write", what, port, code, count));
          end
        end
      end
    end

    // traffic still flows after every cause
    env.mgmt.irq_enable(32'h0);
    pair_check("after the interrupt causes");
  endtask
endclass

// a read that its completer never answers times out in the tracker of the completer's port
class kntb_test_irq_timeout extends kntb_test_irq_base;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 2;
  localparam int unsigned SHORTEST_TIMEOUT = 28750;

  virtual function void configure();
    env.host[COMPLETER].ignore_addr[kntb_env::bar2_target(REQUESTER, COMPLETER) + 'h800] = 1'b1;
  endfunction

  virtual task body();
    logic [31:0] other_enables;
    bit enabled_before;
    kntb_read entry;

    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORTEST_TIMEOUT);
    wait_credits();
    prepare(COMPLETER, CLASS_TIMEOUT, other_enables, enabled_before, "completion timeout");
    read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, 'h800), 64, entry);
    entry.expect_status = CPL_CA;
    wait_read(entry, 2 * SHORTEST_TIMEOUT + 4000);
    expect_read(entry, CPL_CA, "read that its completer never answers");
    wait_cycles(EVENT_WAIT);
    expect_captured(COMPLETER, ERR_TIMEOUT, "completion timeout");
    check_and_clear(COMPLETER, CLASS_TIMEOUT, other_enables, enabled_before, "completion timeout");
  endtask
endclass

// a link down raises class 7 of its port once the port reports contained
class kntb_test_irq_contained extends kntb_test_irq_base;
  localparam int PORT = 1;
  localparam int unsigned PURGE_LIMIT = 4000;

  virtual task body();
    logic [31:0] other_enables;
    bit enabled_before;
    longint seen_cycle;

    env.program_default();
    wait_credits();
    prepare(PORT, CLASS_CONTAINED, other_enables, enabled_before, "containment");
    env.port_event(PORT, EVENT_LINK_DOWN);
    env.wait_purge_done(PORT, PURGE_LIMIT, seen_cycle);
    if (seen_cycle < 0) begin
      kntb_error($sformatf("port %0d did not report contained within %0d cycles of its link down", PORT, PURGE_LIMIT));
    end
    wait_cycles(EVENT_WAIT);
    check_and_clear(PORT, CLASS_CONTAINED, other_enables, enabled_before, "containment");
    env.release_port(PORT);
    wait_cycles(EVENT_WAIT);
    expect_status(32'h0, "after the release");
    pair_check("after the release");
  endtask
endclass
