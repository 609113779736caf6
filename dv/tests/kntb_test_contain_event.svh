// one event on one port under traffic among all four hosts, then the port readmitted with a tlp of its host and
// a management access in the first cycle after the release
class kntb_test_contain_event extends kntb_test_containment;
  localparam int TARGET = 2;
  localparam int unsigned TRAFFIC_CYCLES = 2500;
  localparam int unsigned AFTER_CYCLES = 3000;
  localparam int CONTAINED_CLASS = 7;

  kntb_port_event_e kind;
  bit sending[NUM_PORTS];
  longint event_cycle;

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

  // writes and reads to random peers; reads toward the target may end in a completer abort
  task automatic source_traffic(int source);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    int destination;
    while (sending[source]) begin
      throttle(source, 6);
      if (!sending[source]) begin
        break;
      end
      destination = random_destination(source, 4'hF);
      bar = kntb_controller::percent(50) ? BAR_2 : BAR_4;
      if (kntb_controller::percent(50)) begin
        size = random_size(256);
        offset = random_offset(source, destination, bar, size);
        random_bytes(fit_dws(offset, size, 256), data);
        void'(env.host[source].write(bar, offset, data));
      end else begin
        size = random_size(512);
        offset = random_offset(source, destination, bar, size);
        entry = env.host[source].read(bar, offset, fit_dws(offset, size, 512));
        if (entry == null) begin
          wait_cycles(1);
          continue;
        end
        toward[destination].push_back(entry);
        if (destination == TARGET && env.cycle >= event_cycle) begin
          entry.status_free = 1'b1;
        end
      end
    end
  endtask

  // the last answer to a read toward the target, counted from the event or from a later issue
  function longint latest_answer(output int unanswered);
    longint latest;
    longint from;
    latest = 0;
    unanswered = 0;
    for (int i = 0; i < toward[TARGET].size(); i++) begin
      if (!toward[TARGET][i].done) begin
        unanswered++;
        continue;
      end
      from = (toward[TARGET][i].issue_cycle > event_cycle) ? toward[TARGET][i].issue_cycle : event_cycle;
      if (toward[TARGET][i].done_cycle - from > latest) begin
        latest = toward[TARGET][i].done_cycle - from;
      end
    end
    return latest;
  endfunction

  virtual task body();
    kntb_read entry;
    byte unsigned data[$];
    longint purge_cycle;
    logic [31:0] status;
    longint answer_cycles;
    int unfinished;
    int unsigned flr_before;
    string what;

    what = $sformatf("%s of port %0d", kind.name(), TARGET);
    env.program_default();
    wait_credits();
    event_cycle = longint'(64'h7FFF_FFFF_FFFF_FFFF);
    for (int p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b1;
      fork
        automatic int source = p;
        source_traffic(source);
      join_none
    end
    wait_cycles(TRAFFIC_CYCLES);

    // the event in mid-traffic
    sending[TARGET] = 1'b0;
    flr_before = env.controller[TARGET].flr_done_count;
    event_cycle = env.cycle;
    contain(TARGET, kind);
    env.wait_purge_done(TARGET, CONTAINMENT_CYCLES, purge_cycle);
    if (purge_cycle < 0) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS.PURGE_DONE not set within %0d cycles", what, CONTAINMENT_CYCLES));
    end else begin
      $display("%s: purge done seen %0d cycles after the event", what, purge_cycle - event_cycle);
      env.mgmt.irq_status(status);
      if (status[8*TARGET+CONTAINED_CLASS] !== 1'b1) begin
        kntb_error($sformatf("%s: IRQ_STATUS is %h once the port reports contained", what, status));
      end
      env.mgmt.irq_clear(32'h1 << (8 * TARGET + CONTAINED_CLASS));
    end
    wait_cycles(CONTAINMENT_CYCLES - (env.cycle - event_cycle) + 8);
    answer_cycles = latest_answer(unfinished);
    $display("%s: %0d reads toward the port, last answer %0d cycles after the event or its issue", what,
             toward[TARGET].size(), answer_cycles);
    if (unfinished != 0 || answer_cycles > CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: %0d reads toward the port unanswered, last answer after %0d cycles (limit %0d)", what,
                           unfinished, answer_cycles, CONTAINMENT_CYCLES));
    end
    if (env.controller[TARGET].flr_done_count - flr_before != ((kind == EVENT_FLR) ? 1 : 0)) begin
      kntb_error($sformatf("%s: %0d function-level reset done pulses", what,
                           env.controller[TARGET].flr_done_count - flr_before));
    end
    expect_fenced(TARGET, what);

    // readmitted: a tlp of the host and a management access in the first cycle after the release
    env.release_port(TARGET);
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

    sending[TARGET] = 1'b1;
    fork
      source_traffic(TARGET);
    join_none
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
