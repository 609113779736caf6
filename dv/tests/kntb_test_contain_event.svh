// one event on one port under traffic among all four hosts, then the port readmitted with a tlp of its host and
// a management access in the first cycle after the release
class kntb_test_contain_event extends kntb_test_containment;
  localparam int TARGET = 2;
  localparam int unsigned TRAFFIC_CYCLES = 2500;
  localparam int unsigned AFTER_CYCLES = 3000;
  localparam int CONTAINED_CLASS = 7;

  kntb_port_event_e kind;

  function new(kntb_port_event_e kind);
    super.new();
    this.kind = kind;
    track_memory = 1'b0;
    watchdog_cycles = 120000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(100, 1200);
      env.host[p].cpl_interleave_window = 16;
    end
  endfunction

  virtual task body();
    kntb_read entry;
    byte unsigned data[$];
    logic [31:0] status;
    int unsigned flr_before;
    string what;

    what = $sformatf("%s of port %0d", kind.name(), TARGET);
    env.program_default();
    wait_credits();
    start_sending('1);
    wait_cycles(TRAFFIC_CYCLES);

    // the event in mid-traffic
    flr_before = env.controller[TARGET].flr_done_count;
    contain(TARGET, kind);
    measure_containment(TARGET, kind, flr_before, what);
    env.mgmt.irq_status(status);
    if (status[8*TARGET+CONTAINED_CLASS] !== 1'b1) begin
      kntb_error($sformatf("%s: IRQ_STATUS is %h once the port reports contained", what, status));
    end
    env.mgmt.irq_clear(32'h1 << (8 * TARGET + CONTAINED_CLASS));
    expect_fenced(TARGET, what);

    // readmitted: a tlp of the host and a management access in the first cycle after the release
    readmit(TARGET);
    env.mgmt.valid_delay_max = 0;
    random_bytes(64, data);
    void'(env.host[TARGET].write(BAR_2, env.bar2_offset((TARGET + 1) % NUM_PORTS, 'h40), data));
    entry = env.host[TARGET].read(BAR_2, env.bar2_offset((TARGET + 1) % NUM_PORTS, 'h40), 64);
    entry.check_data = 1'b1;
    entry.expect_data = data;
    env.mgmt.read_expect(20'h00000, ID_VALUE, '1, {what, ", MGMT_ID at the release"});
    env.mgmt.valid_delay_max = 3;
    wait_read(entry, 4000);
    expect_read(entry, CPL_SC, {what, ", read of the host right after its release"});

    start_sending(NUM_PORTS'(1) << TARGET);
    wait_cycles(AFTER_CYCLES);
    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
    end
    wait_hosts_idle();
    pair_check({"after ", what});
  endtask
endclass

class kntb_test_contain_link_down extends kntb_test_contain_event;
  function new();
    super.new(EVENT_LINK_DOWN);
  endfunction
endclass

class kntb_test_contain_hot_reset extends kntb_test_contain_event;
  function new();
    super.new(EVENT_HOT_RESET);
  endfunction
endclass

class kntb_test_contain_flr extends kntb_test_contain_event;
  function new();
    super.new(EVENT_FLR);
  endfunction
endclass

// events that overlap: a second and third event on a port during its containment, events on two ports in one
// cycle, and an event on a port in the cycle its release completes, each under traffic among all four hosts
class kntb_test_contain_overlap extends kntb_test_containment;
  localparam int unsigned TRAFFIC_CYCLES = 1500;
  localparam int FENCED_BIT = 0;
  localparam int PURGE_DONE_BIT = 2;
  localparam int LINK_DOWN_BIT = 8;
  localparam int HOT_RESET_BIT = 9;
  localparam int FLR_BIT = 10;
  localparam int CONTAINED_CLASS = 7;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(100, 1200);
      env.host[p].cpl_interleave_window = 16;
    end
  endfunction

  task automatic expect_status(int port, logic [31:0] expected, string what);
    logic [31:0] status;
    logic [31:0] mask;
    mask = (32'h1 << FENCED_BIT) | (32'h1 << PURGE_DONE_BIT) | (32'h1 << LINK_DOWN_BIT) | (32'h1 << HOT_RESET_BIT) |
           (32'h1 << FLR_BIT);
    env.mgmt.contain_status(port, status);
    if ((status & mask) !== expected) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS of port %0d is %h, expected %h in the bits %h", what, port, status,
                           expected, mask));
    end
  endtask

  task automatic expect_interrupt(int port, string what);
    logic [31:0] status;
    env.mgmt.irq_status(status);
    if (status[8*port+CONTAINED_CLASS] !== 1'b1) begin
      kntb_error($sformatf("%s: IRQ_STATUS is %h once port %0d reports contained", what, status, port));
    end
    env.mgmt.irq_clear(32'h1 << (8 * port + CONTAINED_CLASS));
  endtask

  // the port readmitted, its host sending again, and a write and read back with every peer
  task automatic back_in_service(int port, string what);
    readmit(port);
    start_sending(NUM_PORTS'(1) << port);
    wait_cycles(TRAFFIC_CYCLES);
  endtask

  virtual task body();
    int unsigned flr_before[NUM_PORTS];
    logic [31:0] status;
    string what;

    env.program_default();
    wait_credits();
    start_sending('1);
    wait_cycles(TRAFFIC_CYCLES);

    // a hot reset and a second function-level reset while the first one is contained: causes add up, one purge,
    // one done pulse
    what = "FLR of port 1 followed by a hot reset and a second FLR";
    flr_before[1] = env.controller[1].flr_done_count;
    contain(1, EVENT_FLR);
    wait_cycles(60);
    raise_event(1, EVENT_HOT_RESET);
    wait_cycles(200);
    raise_event(1, EVENT_FLR);
    measure_containment(1, EVENT_FLR, flr_before[1], what);
    expect_status(1, (32'h1 << FENCED_BIT) | (32'h1 << PURGE_DONE_BIT) | (32'h1 << HOT_RESET_BIT) | (32'h1 << FLR_BIT),
                  what);
    expect_interrupt(1, what);
    expect_fenced(1, what);
    back_in_service(1, what);

    // events on two ports in one cycle
    what = "link down of port 0 and hot reset of port 3 in one cycle";
    flr_before[0] = env.controller[0].flr_done_count;
    flr_before[3] = env.controller[3].flr_done_count;
    fork
      contain(0, EVENT_LINK_DOWN);
      contain(3, EVENT_HOT_RESET);
    join
    if (event_at[0] != event_at[3]) begin
      kntb_error($sformatf("%s: the test raised the events at cycles %0d and %0d", what, event_at[0], event_at[3]));
    end
    wait_purges(4'b1001, MEASURE_LIMIT);
    measure_containment(0, EVENT_LINK_DOWN, flr_before[0], {what, ", port 0"});
    measure_containment(3, EVENT_HOT_RESET, flr_before[3], {what, ", port 3"});
    expect_status(0, (32'h1 << FENCED_BIT) | (32'h1 << PURGE_DONE_BIT) | (32'h1 << LINK_DOWN_BIT), what);
    expect_status(3, (32'h1 << FENCED_BIT) | (32'h1 << PURGE_DONE_BIT) | (32'h1 << HOT_RESET_BIT), what);
    expect_fenced(0, what);
    expect_fenced(3, what);
    readmit(0);
    readmit(3);
    start_sending(4'b1001);
    wait_cycles(TRAFFIC_CYCLES);

    // an event in the cycle after the release write completes, which is at or after the cycle the release takes
    // effect: either the release is ignored or a new containment follows, and the port ends contained either way
    what = "link down of port 2, then an FLR as its release completes";
    flr_before[2] = env.controller[2].flr_done_count;
    contain(2, EVENT_LINK_DOWN);
    measure_containment(2, EVENT_LINK_DOWN, flr_before[2], what);
    expect_interrupt(2, what);
    flr_before[2] = env.controller[2].flr_done_count;
    readmit(2);
    contain(2, EVENT_FLR);
    measure_containment(2, EVENT_FLR, flr_before[2], what);
    env.mgmt.contain_status(2, status);
    if (status[FENCED_BIT] !== 1'b1 || status[PURGE_DONE_BIT] !== 1'b1 || status[FLR_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS of port 2 is %h, not contained by the FLR", what, status));
    end
    expect_fenced(2, what);
    back_in_service(2, what);

    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
    end
    wait_hosts_idle();
    pair_check("after the overlapping events");
  endtask
endclass

// a doorbell rung behind posted writes that the reset of its sender purges: the interrupt write it raised is
// cancelled, the doorbell bits stay as written and the pending bit is not set
class kntb_test_contain_stale_msix extends kntb_test_doorbell_base;
  localparam int SENDER = 3;
  localparam int RECEIVER = 0;

  virtual function void configure();
    env.controller[RECEIVER].tx_hdr_capacity[CLS_P] = 4;
  endfunction

  virtual task body();
    byte unsigned data[$];
    logic [31:0] bits;
    logic [31:0] pending;
    int last_index;

    env.program_default();
    wait_credits();
    program_vectors(RECEIVER, 32'hFFFF_FFFF);
    env.controller[RECEIVER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < 8; n++) begin
      random_bytes(256, data);
      void'(env.host[SENDER].write(BAR_2, env.bar2_offset(RECEIVER, 'h100 * n), data));
    end
    bits = $urandom() | 32'h1;
    reg_write(SENDER, peer(RECEIVER, DB_OUT), bits);
    wait_cycles(200);
    if (interrupts(RECEIVER, bell_vector(SENDER), last_index) != 0) begin
      kntb_error("the interrupt write left ahead of the posted writes it was queued behind");
    end

    // the sender resets while its writes and the interrupt write wait for the receiver's credits
    #(0.5ns);
    env.port_event(SENDER, EVENT_FLR);
    skip_memory[RECEIVER] = 1'b1;
    wait_cycles(CONTAINMENT_CYCLES);
    env.controller[RECEIVER].withhold[CLS_P] = 1'b0;
    wait_hosts_idle();
    expect_interrupts(RECEIVER, bell_vector(SENDER), 0, "doorbell behind purged writes");
    reg_expect(RECEIVER, peer(SENDER, DB_IN), bits, "doorbell behind purged writes, as the receiver sees it");
    reg_read(RECEIVER, MSIX_PBA_LO, pending);
    if (pending[bell_vector(SENDER)] !== 1'b0) begin
      kntb_error($sformatf("doorbell behind purged writes: pending bits %h after the cancelled interrupt write",
                           pending));
    end

    // readmitted, so that its credits come back for the leak check
    env.release_port(SENDER);
  endtask
endclass

// a function-level reset of a host that is blocked for withholding its credits: the port is fenced at once, is no
// longer blocked, reports contained once with both causes, and is readmitted by one release
class kntb_test_contain_blocked_event extends kntb_test_containment;
  localparam int TARGET = 3;
  localparam int unsigned THRESHOLD = 1024;
  localparam int unsigned BLOCK_LIMIT = 40000;
  localparam int unsigned TRAFFIC_CYCLES = 1500;
  localparam int FENCED_BIT = 0;
  localparam int BLOCKED_BIT = 1;
  localparam int PURGE_DONE_BIT = 2;
  localparam int FLR_BIT = 10;
  localparam int STALL_BIT = 11;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host[p].set_latency(100, 600);
    end
  endfunction

  virtual task body();
    logic [31:0] status;
    longint start;
    int unsigned flr_before;
    string what;

    what = "FLR of a blocked host";
    env.program_default();
    env.mgmt.stall_threshold(TARGET, THRESHOLD);
    wait_credits();
    start_sending('1);
    wait_cycles(TRAFFIC_CYCLES);

    // the host withholds every credit until it is blocked, and reads toward it may end in a completer abort
    for (int i = 0; i < toward[TARGET].size(); i++) begin
      toward[TARGET][i].status_free = 1'b1;
    end
    unavailable[TARGET] = 1'b1;
    env.model.port_may_block(TARGET);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[TARGET].withhold[c] = 1'b1;
    end
    start = env.cycle;
    status = '0;
    while (status[BLOCKED_BIT] !== 1'b1 && env.cycle - start < BLOCK_LIMIT) begin
      env.mgmt.contain_status(TARGET, status);
    end
    if (status[BLOCKED_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: host %0d not blocked within %0d cycles, CONTAIN_STATUS %h", what, TARGET, BLOCK_LIMIT,
                           status));
    end
    wait_cycles(200);

    flr_before = env.controller[TARGET].flr_done_count;
    contain(TARGET, EVENT_FLR);
    measure_containment(TARGET, EVENT_FLR, flr_before, what);
    env.mgmt.contain_status(TARGET, status);
    if (status[FENCED_BIT] !== 1'b1 || status[BLOCKED_BIT] !== 1'b0 || status[PURGE_DONE_BIT] !== 1'b1 ||
        status[FLR_BIT] !== 1'b1 || status[STALL_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS is %h, expected fenced, not blocked, purge done, FLR and stall", what,
                           status));
    end
    expect_fenced(TARGET, what);

    // one release readmits it
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[TARGET].withhold[c] = 1'b0;
    end
    readmit(TARGET);
    wait_cycles(20);
    env.mgmt.contain_status(TARGET, status);
    if (status[FENCED_BIT] !== 1'b0 || status[BLOCKED_BIT] !== 1'b0) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS is %h after the release", what, status));
    end
    start_sending(NUM_PORTS'(1) << TARGET);
    wait_cycles(TRAFFIC_CYCLES);
    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
    end
    wait_hosts_idle();
    pair_check({"after ", what});
  endtask
endclass
