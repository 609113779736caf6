// host x sends a posted write toward host r and then the completion of a read of r, and its link goes down in the
// cycle after the completion's last beat. The write may still be in the ingress when the fence drops it, so the
// completion must either follow the write to r or reach r as one completer abort. The gap from the write to the
// completion moves on by one cycle from one round to the next, from one beat with both starts onward
class kntb_test_fence_write_completion extends kntb_test_containment;
  localparam int REQUESTER = 1;
  localparam int TARGET = 3;
  localparam int unsigned READ_BYTES = 16;
  localparam int unsigned WRITE_BYTES = 32;
  localparam int unsigned ANSWER_DELAY = 200;
  localparam int unsigned ARRIVAL_LIMIT = 2000;
  localparam int unsigned DEFAULT_GAPS = 12;
  localparam longint unsigned READ_OFFSET = 'h8000;
  localparam longint unsigned WRITE_OFFSET = 'h4000;

  int unsigned first_gap;
  int unsigned gaps;
  int unsigned delivered_ahead;
  int unsigned aborted;
  bit ahead;
  bit watched;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 120000;
    first_gap = 0;
    gaps = DEFAULT_GAPS;
    delivered_ahead = 0;
    aborted = 0;
    void'($value$plusargs("FIRST_GAP=%d", first_gap));
    void'($value$plusargs("GAPS=%d", gaps));
  endfunction

  // both tlps of the round start in one beat when the gap is zero
  virtual function void configure();
    env.controller[TARGET].two_start_percent = 100;
    env.controller[TARGET].idle_percent = 0;
    env.host[TARGET].set_latency(0, 0);
    env.host[TARGET].split_percent = 0;
  endfunction

  // in the middle of a cycle, after the testbench has driven and sampled its beats
  task automatic mid_cycle();
    wait_cycles(1);
    #(0.5ns);
  endtask

  // whether every byte of the write is in the requester's memory
  function bit write_arrived(longint unsigned addr, byte unsigned data[$]);
    for (int i = 0; i < data.size(); i++) begin
      if (!env.host[REQUESTER].memory_written(addr + i) || env.host[REQUESTER].memory_byte(addr + i) != data[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // whether the write had arrived in the cycle in which the read ended
  task automatic watch_read(kntb_read entry, longint unsigned addr, byte unsigned data[$], longint limit);
    while (!entry.done && env.cycle < limit) begin
      mid_cycle();
    end
    ahead = write_arrived(addr, data);
    watched = 1'b1;
  endtask

  task automatic fence_round(int unsigned gap, string what);
    kntb_read entry;
    kntb_tlp request;
    kntb_tlp write;
    byte unsigned data[$];
    longint unsigned read_addr;
    longint unsigned write_addr;
    longint event_cycle;
    longint seen;
    int unsigned received;
    int destination;
    int unsigned waited;

    // the read of r waits at x until the test answers it
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET + 'h100 * gap), destination, read_addr);
    translate(TARGET, BAR_2, env.bar2_offset(REQUESTER, WRITE_OFFSET + 'h100 * gap), destination, write_addr);
    env.host[TARGET].ignore_addr[read_addr] = 1'b1;
    env.host[TARGET].ignored_reads.delete();
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET + 'h100 * gap), READ_BYTES, entry);
    waited = 0;
    while (env.host[TARGET].ignored_reads.size() == 0 && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[TARGET].ignored_reads.size() == 0) begin
      kntb_error($sformatf("%s: the read of host %0d did not reach host %0d", what, REQUESTER, TARGET));
      return;
    end
    request = env.host[TARGET].ignored_reads.pop_front();
    env.host[TARGET].ignore_addr.delete(read_addr);
    wait_cycles(ANSWER_DELAY);

    // the write, and gap cycles later the completion, then the link goes down in the next cycle
    random_bytes(WRITE_BYTES, data);
    received = env.rx_monitor[TARGET].tlp_count;
    ahead = 1'b0;
    watched = 1'b0;
    fork
      watch_read(entry, write_addr, data, env.cycle + gap + ARRIVAL_LIMIT + CONTAINMENT_CYCLES);
    join_none
    mid_cycle();
    write = env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, WRITE_OFFSET + 'h100 * gap), data);
    repeat (gap) begin
      mid_cycle();
    end
    env.host[TARGET].accept_read(request);
    waited = 0;
    do begin
      mid_cycle();
      waited++;
    end while (env.rx_monitor[TARGET].tlp_count < received + 2 && waited < ARRIVAL_LIMIT);
    if (env.rx_monitor[TARGET].tlp_count < received + 2) begin
      kntb_error($sformatf("%s: host %0d did not send the write and the completion", what, TARGET));
      return;
    end
    event_cycle = env.cycle;
    contain(TARGET, EVENT_LINK_DOWN);
    $display("%s: write started at cycle %0d, completion ended at cycle %0d, link down of port %0d at cycle %0d",
             what, write.start_cycle, event_cycle, TARGET, event_cycle + 1);

    // the completion follows the write, or is one completer abort for the whole read
    while (!watched) begin
      wait_cycles(1);
    end
    if (!entry.done || entry.done_cycle > event_cycle + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: the read of host %0d was not answered within %0d cycles of the link down", what,
                           REQUESTER, CONTAINMENT_CYCLES));
    end else if (entry.status == CPL_SC) begin
      delivered_ahead++;
      if (!ahead) begin
        kntb_error($sformatf({"%s: host %0d received the completion at cycle %0d as a success without the write ",
                              "that host %0d sent ahead of it (write %s)"}, what, REQUESTER, entry.done_cycle,
                             TARGET, write.sprint()));
      end
    end else if (entry.status == CPL_CA) begin
      aborted++;
      if (entry.completions != 1 || entry.data.size() != 0) begin
        kntb_error($sformatf("%s: the read ended in a completer abort after %0d completions and %0d bytes", what,
                             entry.completions, entry.data.size()));
      end
    end else begin
      kntb_error($sformatf("%s: the read ended with %s", what, entry.status.name()));
    end
    $display("%s: read ended with %s at cycle %0d, write %s at host %0d", what, entry.status.name(),
             entry.done_cycle, write_arrived(write_addr, data) ? "delivered" : "not delivered", REQUESTER);

    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    readmit(TARGET);
    toward[TARGET].delete();
    wait_hosts_idle();
    check_leaks(1'b0);
  endtask

  virtual task body();
    string what;
    env.program_default();
    wait_credits();
    for (int step = 0; step < gaps; step++) begin
      what = $sformatf("completion %0d cycles behind a write of its completer, link down after it",
                       first_gap + step);
      fence_round(first_gap + step, what);
    end
    $display("fence order: %0d completions delivered behind their write, %0d ended in a completer abort",
             delivered_ahead, aborted);
  endtask
endclass
