// host s sends TLPs of 2 to 8 cells of data, posted writes to host p and completions of reads of host r, and each
// is cut by a link down, hot reset or function-level reset of port s after one to seven of its beats. After every
// release the receive credits of port s must come back to the values it advertised after reset, and so must they
// after full traffic at the end. The outstanding credit limits sit far below the cell pool, so the test also fills
// buffer s with writes that the peers do not take, before the cuts (once more after a containment that cuts
// nothing) and after them, and buffer s must take as many as it did at first
class kntb_test_fence_cut_credits extends kntb_test_containment;
  localparam int SENDER = 2;
  localparam int PEER = 0;
  localparam int REQUESTER = 1;
  localparam int unsigned MIN_CELLS = 2;
  localparam int unsigned MAX_CELLS = 8;
  localparam int unsigned START_LIMIT = 2000;
  localparam int unsigned TRAFFIC_CYCLES = 3000;
  localparam longint unsigned WRITE_OFFSET = 'h10000;
  localparam longint unsigned READ_OFFSET = 'h20000;
  localparam longint unsigned FILL_OFFSET = 'h30000;
  localparam int unsigned FILL_BYTES = 256;
  localparam int unsigned FILL_QUIET = 1000;
  localparam int unsigned FILL_LIMIT = 20000;
  // one fill write of slack for the grant that is in flight when the pool runs out
  localparam int unsigned FILL_SLACK = 1;
  localparam int unsigned STALL_NEVER = 'hFFFF;

  int unsigned cuts;
  int unsigned short_rounds;
  int unsigned fill_round;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 600000;
    cuts = 0;
    short_rounds = 0;
    fill_round = 0;
  endfunction

  // one start per beat from slot 0, no idle beats, and every read of s answered by one completion
  virtual function void configure();
    env.controller[SENDER].two_start_percent = 0;
    env.controller[SENDER].idle_percent = 0;
    env.controller[SENDER].gap_percent = 0;
    env.host[SENDER].split_percent = 0;
    env.host[SENDER].set_latency(20, 20);
  endfunction

  task automatic mid_cycle();
    wait_cycles(1);
    #(0.5ns);
  endtask

  task automatic credits_quiet();
    longint start;
    start = env.cycle;
    while (env.controller[SENDER].last_credit_cycle + CREDIT_QUIET_CYCLES > env.cycle &&
           env.cycle - start < CREDIT_SETTLE_LIMIT) begin
      wait_cycles(1);
    end
  endtask

  // writes of s that the three peers hold back, until the credits of s stop; returns how many got onto the link
  task automatic fill_buffer(string what, output int unsigned taken);
    byte unsigned data[$];
    int unsigned issued;
    int unsigned sent_before;
    int unsigned sent;
    int unsigned quiet;
    int unsigned waited;
    int peer;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != SENDER) begin
        env.controller[p].withhold[CLS_P] = 1'b1;
      end
    end
    sent_before = env.rx_monitor[SENDER].tlp_count;
    sent = sent_before;
    issued = 0;
    quiet = 0;
    waited = 0;
    while (quiet < FILL_QUIET && waited < FILL_LIMIT) begin
      if (env.controller[SENDER].pending_count() < 4) begin
        peer = (issued % 3 < SENDER) ? issued % 3 : issued % 3 + 1;
        random_bytes(FILL_BYTES, data);
        void'(env.host[SENDER].write(BAR_2, env.bar2_offset(peer, FILL_OFFSET + 'h10000 * fill_round +
                                                                  FILL_BYTES * (issued / 3)), data));
        issued++;
      end
      wait_cycles(1);
      waited++;
      if (env.rx_monitor[SENDER].tlp_count == sent) begin
        quiet++;
      end else begin
        sent = env.rx_monitor[SENDER].tlp_count;
        quiet = 0;
      end
    end
    taken = sent - sent_before;
    $display("%s: buffer %0d took %0d writes of %0d bytes before its credits stopped", what, SENDER, taken,
             FILL_BYTES);
    if (quiet < FILL_QUIET) begin
      kntb_error($sformatf("%s: the credits of port %0d did not stop within %0d cycles", what, SENDER, FILL_LIMIT));
    end

    // the peers take everything again
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].withhold[CLS_P] = 1'b0;
    end
    fill_round++;
    wait_hosts_idle();
    credits_quiet();
  endtask

  // receive credits of s against the values after reset, data in whole cells as in the leak check
  function int unsigned credit_shortfall(string what);
    int unsigned short_cells;
    short_cells = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (env.controller[SENDER].rx_hdr_avail[c] != env.controller[SENDER].advertised_hdr[c] ||
          env.controller[SENDER].rx_data_avail[c] / CELL_CREDITS !=
          env.controller[SENDER].advertised_data[c] / CELL_CREDITS) begin
        kntb_error($sformatf("%s: port %0d holds %0d header and %0d data credits of %s, %0d and %0d after reset", what,
                             SENDER, env.controller[SENDER].rx_hdr_avail[c], env.controller[SENDER].rx_data_avail[c],
                             CLASS_NAMES[c], env.controller[SENDER].advertised_hdr[c],
                             env.controller[SENDER].advertised_data[c]));
        if (env.controller[SENDER].advertised_data[c] > env.controller[SENDER].rx_data_avail[c]) begin
          short_cells += int'((env.controller[SENDER].advertised_data[c] - env.controller[SENDER].rx_data_avail[c]) /
                              CELL_CREDITS);
        end
      end
    end
    return short_cells;
  endfunction

  task automatic cut_round(int unsigned cells, int unsigned cut, kntb_port_event_e kind, bit completion,
                           int unsigned round);
    byte unsigned data[$];
    kntb_tlp tlp;
    kntb_read entry;
    int unsigned flr_before;
    int unsigned waited;
    int unsigned short_cells;
    bit reached;
    string what;

    what = $sformatf("%s of %0d cells cut after %0d by %s of port %0d", completion ? "completion" : "posted write",
                     cells, cut, kind.name(), SENDER);

    // the tlp of this round starts on an idle link, in the cycle after this one
    tlp = null;
    mid_cycle();
    if (completion) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(SENDER, READ_OFFSET + 'h1000 * round), 64 * cells, entry);
    end else begin
      random_bytes(64 * cells, data);
      tlp = env.host[SENDER].write(BAR_2, env.bar2_offset(PEER, WRITE_OFFSET + 'h1000 * round), data);
    end

    // the event comes once cut beats of the tlp are on the link
    reached = 1'b0;
    waited = 0;
    while (waited < START_LIMIT) begin
      mid_cycle();
      waited++;
      if (env.controller[SENDER].rx_current != null &&
          (completion ? env.controller[SENDER].rx_current.hdr.tlp_type == TLP_CPLD :
                        env.controller[SENDER].rx_current == tlp) &&
          env.controller[SENDER].rx_offset >= 64 * cut) begin
        reached = 1'b1;
        break;
      end
    end
    if (!reached) begin
      kntb_error($sformatf("%s: the tlp did not reach beat %0d within %0d cycles", what, cut, START_LIMIT));
      return;
    end
    if (env.controller[SENDER].rx_offset != 64 * cut) begin
      kntb_error($sformatf("%s: %0d bytes on the link at the event", what, env.controller[SENDER].rx_offset));
    end
    cuts++;
    flr_before = env.controller[SENDER].flr_done_count;
    contain(SENDER, kind);
    measure_containment(SENDER, kind, flr_before, what);
    expect_fenced(SENDER, what);
    readmit(SENDER);

    // credits of s return once the release has set them up again
    waited = 0;
    while (!holds_credits(SENDER) && waited < kntb_env::FIRST_CREDIT_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    wait_hosts_idle();
    credits_quiet();
    short_cells = credit_shortfall(what);
    if (short_cells != 0) begin
      short_rounds++;
    end
    $display("%s: %0d cells of receive credit short after the release", what, short_cells);
  endtask

  virtual task body();
    kntb_port_event_e kinds[3] = '{EVENT_LINK_DOWN, EVENT_HOT_RESET, EVENT_FLR};
    int unsigned offsets[$];
    int unsigned round;
    int unsigned taken_before;
    int unsigned taken_control;
    int unsigned taken_after;
    int unsigned flr_before;
    int unsigned waited;
    int unsigned taken_end;

    env.program_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != SENDER) begin
        env.mgmt.stall_threshold(p, STALL_NEVER);
      end
    end
    wait_credits();
    credits_quiet();
    fill_buffer("before the cuts", taken_before);

    // the same fill after a containment of an idle port s, which cuts nothing
    flr_before = env.controller[SENDER].flr_done_count;
    contain(SENDER, EVENT_FLR);
    measure_containment(SENDER, EVENT_FLR, flr_before, "idle port, no tlp cut");
    readmit(SENDER);
    waited = 0;
    while (!holds_credits(SENDER) && waited < kntb_env::FIRST_CREDIT_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    credits_quiet();
    fill_buffer("after a containment without a cut", taken_control);
    if (taken_control + FILL_SLACK < taken_before) begin
      kntb_error($sformatf("buffer %0d took %0d writes after a containment without a cut, %0d before", SENDER,
                           taken_control, taken_before));
    end

    round = 0;
    for (int unsigned cells = MIN_CELLS; cells <= MAX_CELLS; cells++) begin
      offsets = '{1};
      if (cells / 2 > 1) begin
        offsets.push_back(cells / 2);
      end
      if (cells - 1 > cells / 2) begin
        offsets.push_back(cells - 1);
      end
      foreach (offsets[i]) begin
        cut_round(cells, offsets[i], kinds[round % 3], round % 2 == 1, round);
        round++;
      end
    end

    fill_buffer("after the cuts", taken_after);
    if (taken_after + FILL_SLACK < taken_before) begin
      kntb_error($sformatf("buffer %0d took %0d writes after the cuts, %0d before", SENDER, taken_after, taken_before));
    end

    // full traffic between every pair, then the leak check of the test end
    reachable = '1;
    unavailable = '{default: 1'b0};
    skip_memory = '{default: 1'b1};
    start_sending('1);
    wait_cycles(TRAFFIC_CYCLES);
    sending = '{default: 1'b0};
    wait_hosts_idle();
    pair_check("after the cut tlps");
    fill_buffer("after full traffic", taken_end);
    if (taken_end + FILL_SLACK < taken_before) begin
      kntb_error($sformatf("buffer %0d took %0d writes after full traffic, %0d before the cuts", SENDER, taken_end,
                           taken_before));
    end
    $display("fence cuts: %0d tlps cut, %0d rounds left port %0d short of receive credits", cuts, short_rounds,
             SENDER);
  endtask
endclass

// host r reads 512 bytes of host c, which takes reads of 128 bytes, so the read leaves as four sub-requests. c
// answers part of them, with an error completion of a later sub-request held behind an earlier one that is not
// finished, and port c is then contained a few cycles after the last of those completions. The read must end in the
// data that c sent ahead of the error and exactly one error completion for the rest
class kntb_test_fence_held_error extends kntb_test_containment;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 3;
  localparam int IDLE_PORT = 1;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned SUB_BYTES = 128;
  localparam int unsigned SUB_REQUESTS = READ_BYTES / SUB_BYTES;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned SPLIT_POOL_CELLS = 64;
  localparam int unsigned ARRIVAL_LIMIT = 3000;
  localparam int unsigned SETTLE_CYCLES = 600;
  localparam longint unsigned READ_OFFSET = 'h40000;
  localparam int unsigned VARIANTS = 4;

  int unsigned delays[$];
  int unsigned ended_in_error;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 400000;
    delays = '{0, 1, 2, 4, 8, 32};
    ended_in_error = 0;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    allow_4k_reads(REQUESTER);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    env.host[COMPLETER].set_latency(0, 0);
    env.host[COMPLETER].split_percent = 0;
    env.host[COMPLETER].cpl_piece_max = PIECE_BYTES;
  endfunction

  // variant 0: the first sub-request answered in part and an UR for the second. Variant 1: no answer to the first
  // and a CA for the second. Variant 2: the first answered, the second in part and an UR for the third. Variant 3:
  // an UR for the second, then a reset of an idle port, whose purge walk keeps tracker c busy, and the whole first
  // sub-request answered during that walk, so the UR may still wait to be spliced when c is contained
  task automatic held_round(int unsigned variant, int unsigned delay, kntb_port_event_e kind, int unsigned round);
    kntb_read entry;
    kntb_tlp requests[SUB_REQUESTS];
    kntb_tlp request;
    longint unsigned addr;
    longint unsigned sub_addr;
    int destination;
    int unsigned waited;
    int unsigned received;
    int unsigned pieces;
    int unsigned delivered;
    int unsigned completions_before;
    int unsigned flr_before;
    longint event_cycle;
    longint seen;
    string what;

    what = $sformatf("held error completion, variant %0d, %s of port %0d %0d cycles after the last answer", variant,
                     kind.name(), COMPLETER, delay);
    translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round), destination, addr);
    for (int i = 0; i < SUB_REQUESTS; i++) begin
      env.host[COMPLETER].ignore_addr[addr+SUB_BYTES*i] = 1'b1;
    end
    env.host[COMPLETER].ignored_reads.delete();
    completions_before = env.host[REQUESTER].completions_received;
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round), READ_BYTES, entry);

    // every sub-request reaches c
    waited = 0;
    while (env.host[COMPLETER].ignored_reads.size() < SUB_REQUESTS && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[COMPLETER].ignored_reads.size() != SUB_REQUESTS) begin
      kntb_error($sformatf("%s: %0d of %0d sub-requests reached host %0d", what,
                           env.host[COMPLETER].ignored_reads.size(), SUB_REQUESTS, COMPLETER));
      return;
    end
    while (env.host[COMPLETER].ignored_reads.size() != 0) begin
      request = env.host[COMPLETER].ignored_reads.pop_front();
      sub_addr = longint'(request.hdr.addr) & ~longint'(3);
      requests[(sub_addr-addr)/SUB_BYTES] = request;
    end
    for (int i = 0; i < SUB_REQUESTS; i++) begin
      env.host[COMPLETER].ignore_addr.delete(addr + SUB_BYTES * i);
      if (requests[i] == null) begin
        kntb_error($sformatf("%s: sub-request %0d did not reach host %0d", what, i, COMPLETER));
        return;
      end
    end

    // data ahead of the error, then the error, which waits for the unfinished sub-request before it
    received = env.rx_monitor[COMPLETER].tlp_count;
    case (variant)
      0: begin
        env.host[COMPLETER].stop_after_first[addr] = 1'b1;
        env.host[COMPLETER].status_for_addr[addr+SUB_BYTES] = CPL_UR;
        env.host[COMPLETER].accept_read(requests[0]);
        env.host[COMPLETER].accept_read(requests[1]);
        pieces = 2;
        delivered = PIECE_BYTES;
      end
      1: begin
        env.host[COMPLETER].status_for_addr[addr+SUB_BYTES] = CPL_CA;
        env.host[COMPLETER].accept_read(requests[1]);
        pieces = 1;
        delivered = 0;
      end
      3: begin
        env.host[COMPLETER].status_for_addr[addr+SUB_BYTES] = CPL_UR;
        env.host[COMPLETER].accept_read(requests[1]);
        waited = 0;
        while (env.rx_monitor[COMPLETER].tlp_count < received + 1 && waited < ARRIVAL_LIMIT) begin
          wait_cycles(1);
          waited++;
        end
        contain(IDLE_PORT, EVENT_FLR);
        env.host[COMPLETER].accept_read(requests[0]);
        pieces = SUB_BYTES / PIECE_BYTES + 1;
        delivered = SUB_BYTES;
      end
      default: begin
        env.host[COMPLETER].stop_after_first[addr+SUB_BYTES] = 1'b1;
        env.host[COMPLETER].status_for_addr[addr+2*SUB_BYTES] = CPL_UR;
        env.host[COMPLETER].accept_read(requests[0]);
        env.host[COMPLETER].accept_read(requests[1]);
        env.host[COMPLETER].accept_read(requests[2]);
        pieces = SUB_BYTES / PIECE_BYTES + 2;
        delivered = SUB_BYTES + PIECE_BYTES;
      end
    endcase
    waited = 0;
    while (env.rx_monitor[COMPLETER].tlp_count < received + pieces && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.rx_monitor[COMPLETER].tlp_count < received + pieces) begin
      kntb_error($sformatf("%s: host %0d did not send its %0d completions", what, COMPLETER, pieces));
      return;
    end
    wait_cycles(delay);

    // the rest of the read is never answered by c. The error completion that c sent before the event may reach r
    // with its own status, so the read is checked here and not with the reads that must end in data or a CA
    event_cycle = env.cycle;
    flr_before = env.controller[COMPLETER].flr_done_count;
    contain(COMPLETER, kind);
    toward[COMPLETER].delete();
    measure_containment(COMPLETER, kind, flr_before, what);
    expect_fenced(COMPLETER, what);
    wait_cycles(SETTLE_CYCLES);

    if (!entry.done || entry.done_cycle > event_cycle + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: the read of host %0d did not end within %0d cycles of the event", what, REQUESTER,
                           CONTAINMENT_CYCLES));
    end else begin
      if (entry.status == CPL_SC) begin
        kntb_error($sformatf("%s: the read ended in success with %0d bytes", what, entry.data.size()));
      end else begin
        ended_in_error++;
      end
      if (entry.data.size() != delivered) begin
        kntb_error($sformatf("%s: %0d bytes delivered ahead of the error completion, expected %0d", what,
                             entry.data.size(), delivered));
      end
    end
    if (env.host[REQUESTER].completions_received - completions_before != entry.completions) begin
      kntb_error($sformatf("%s: host %0d received %0d completions, %0d of them up to the end of its read", what,
                           REQUESTER, env.host[REQUESTER].completions_received - completions_before,
                           entry.completions));
    end
    $display("%s: read ended with %s at cycle %0d after %0d completions and %0d bytes, event at cycle %0d", what,
             entry.status.name(), entry.done_cycle, entry.completions, entry.data.size(), event_cycle);

    env.host[COMPLETER].stop_after_first.delete();
    env.host[COMPLETER].status_for_addr.delete();
    if (variant == 3) begin
      env.wait_purge_done(IDLE_PORT, MEASURE_LIMIT, seen);
      if (seen < 0) begin
        kntb_error($sformatf("%s: port %0d did not report contained", what, IDLE_PORT));
      end
      readmit(IDLE_PORT);
    end
    readmit(COMPLETER);
    toward[COMPLETER].delete();
    wait_hosts_idle();
  endtask

  virtual task body();
    kntb_port_event_e kinds[3] = '{EVENT_FLR, EVENT_LINK_DOWN, EVENT_HOT_RESET};
    int unsigned round;
    env.program_default();
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    wait_credits();
    round = 0;
    foreach (delays[d]) begin
      for (int unsigned variant = 0; variant < VARIANTS; variant++) begin
        held_round(variant, delays[d], kinds[round % 3], round);
        round++;
      end
    end
    $display("held error completions: %0d of %0d reads ended in one error completion", ended_in_error, round);
  endtask
endclass

// shared by the two tests of a completion that the fence flags behind a write it dropped: host x sends a posted
// write toward host y and then a completion of a read of y, and its link goes down in the cycle after the
// completion's last beat
class kntb_test_fence_flag_base extends kntb_test_containment;
  localparam int REQUESTER = 1;
  localparam int TARGET = 3;
  localparam int unsigned WRITE_BYTES = 32;
  localparam int unsigned ANSWER_DELAY = 200;
  localparam int unsigned ARRIVAL_LIMIT = 2000;
  localparam int unsigned SETTLE_CYCLES = 600;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 400000;
  endfunction

  virtual function void configure();
    env.controller[TARGET].two_start_percent = 100;
    env.controller[TARGET].idle_percent = 0;
    env.host[TARGET].set_latency(0, 0);
    env.host[TARGET].split_percent = 0;
  endfunction

  task automatic mid_cycle();
    wait_cycles(1);
    #(0.5ns);
  endtask

  // a read of y that x holds until the test answers it
  task automatic held_read(longint unsigned offset, int unsigned size, string what, output kntb_read entry,
                           output kntb_tlp request);
    longint unsigned addr;
    int destination;
    int unsigned waited;
    request = null;
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, offset), destination, addr);
    env.host[TARGET].ignore_addr[addr] = 1'b1;
    env.host[TARGET].ignored_reads.delete();
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, offset), size, entry);
    waited = 0;
    while (env.host[TARGET].ignored_reads.size() == 0 && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    env.host[TARGET].ignore_addr.delete(addr);
    if (env.host[TARGET].ignored_reads.size() == 0) begin
      kntb_error($sformatf("%s: the read of host %0d did not reach host %0d", what, REQUESTER, TARGET));
      return;
    end
    request = env.host[TARGET].ignored_reads.pop_front();
  endtask

  // the write, gap cycles later the answer, and the link down in the cycle after it; returns the event cycle
  task automatic write_then_answer(kntb_tlp request, longint unsigned write_offset, int unsigned gap,
                                   int unsigned pieces, string what, output longint event_cycle,
                                   input int burst_port = -1, input int unsigned burst = 0);
    byte unsigned data[$];
    int unsigned received;
    int unsigned waited;
    event_cycle = -1;
    received = env.rx_monitor[TARGET].tlp_count;
    mid_cycle();
    for (int n = 0; n < burst; n++) begin
      random_bytes(4, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(burst_port, 'h8000 + 4 * n), data));
    end
    random_bytes(WRITE_BYTES, data);
    void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, write_offset), data));
    repeat (gap) begin
      mid_cycle();
    end
    env.host[TARGET].accept_read(request);
    waited = 0;
    do begin
      mid_cycle();
      waited++;
    end while (env.rx_monitor[TARGET].tlp_count < received + burst + 1 + pieces && waited < ARRIVAL_LIMIT);
    if (env.rx_monitor[TARGET].tlp_count < received + burst + 1 + pieces) begin
      kntb_error($sformatf("%s: host %0d did not send the write and its answer", what, TARGET));
      return;
    end
    event_cycle = env.cycle;
    contain(TARGET, EVENT_LINK_DOWN);
  endtask
endclass

// the round of fence_write_completion, with buffer x holding 512-byte writes toward hosts 0 and 2, which do not
// take them, so that the purge of buffer x frees many cells, and in the last rounds with 20 one-DW writes two to a
// beat ahead of the write (as many as the posted header credits of port x allow), so that the ingress drops the
// write only after the purge has begun and the completion waits for the walk of buffer x. Port x is released as
// soon as it reports contained. The flagged completion must end as the interface says, and reads of y answered by x
// after the release must end in their data
class kntb_test_fence_flag_release extends kntb_test_fence_flag_base;
  localparam int unsigned READ_BYTES = 16;
  localparam int unsigned LATER_READS = 4;
  localparam int unsigned LATER_BYTES = 64;
  localparam int unsigned LATER_LIMIT = 4000;
  localparam int unsigned FILL_BYTES = 512;
  localparam int unsigned FILL_LIMIT = 20000;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam longint unsigned READ_OFFSET = 'h8000;
  localparam longint unsigned WRITE_OFFSET = 'h4000;
  localparam longint unsigned LATER_OFFSET = 'hC000;

  int stalled[2];
  int unsigned fills[$];
  int unsigned bursts[$];
  int unsigned gaps;
  int unsigned after_release;
  int unsigned aborted;
  int unsigned delivered_ahead;

  function new();
    super.new();
    stalled = '{0, 2};
    fills = '{0, 48, 16};
    bursts = '{0, 0, 20};
    gaps = 4;
    after_release = 0;
    aborted = 0;
    delivered_ahead = 0;
  endfunction

  virtual function void configure();
    super.configure();
    foreach (stalled[i]) begin
      env.controller[stalled[i]].tx_hdr_capacity[CLS_P] = 4;
      env.controller[stalled[i]].consume_percent[CLS_P] = 0;
    end
  endfunction

  function void stall_posted(bit hold);
    foreach (stalled[i]) begin
      env.controller[stalled[i]].consume_percent[CLS_P] = hold ? 0 : 100;
    end
  endfunction

  task automatic fill_stalled(int unsigned count);
    byte unsigned data[$];
    for (int n = 0; n < count; n++) begin
      random_bytes(FILL_BYTES, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(stalled[n%2], FILL_BYTES * (n / 2)), data));
    end
  endtask

  task automatic release_round(int unsigned fill, int unsigned burst, int unsigned gap, int unsigned round);
    kntb_read entry;
    kntb_read next;
    kntb_read later[$];
    kntb_tlp request;
    longint event_cycle;
    longint seen;
    longint released;
    int unsigned waited;
    string what;

    what = $sformatf("flagged completion %0d cycles behind its write, %0d writes of %0d bytes queued, %0d of one DW",
                     gap, fill, FILL_BYTES, burst);
    held_read(READ_OFFSET + 'h100 * round, READ_BYTES, what, entry, request);
    if (request == null) begin
      return;
    end
    wait_cycles(ANSWER_DELAY);

    // writes that hosts 0 and 2 do not take fill buffer x ahead of the round
    fill_stalled(fill);
    waited = 0;
    while (env.controller[TARGET].pending_count() != 0 && waited < FILL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.controller[TARGET].pending_count() != 0) begin
      kntb_error($sformatf("%s: host %0d could not send its writes within %0d cycles", what, TARGET, FILL_LIMIT));
      return;
    end
    wait_cycles(64);

    write_then_answer(request, WRITE_OFFSET + 'h100 * round, gap, 1, what, event_cycle, stalled[0], burst);
    if (event_cycle < 0) begin
      return;
    end

    // the release as soon as x reports contained, then host 0 takes its writes again
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    readmit(TARGET);
    released = env.cycle;
    stall_posted(1'b0);

    // reads of y that x answers after the release
    for (int n = 0; n < LATER_READS; n++) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, LATER_OFFSET + 'h100 * n), LATER_BYTES, next);
      later.push_back(next);
    end
    for (int i = 0; i < later.size(); i++) begin
      wait_read(later[i], LATER_LIMIT);
      expect_read(later[i], CPL_SC, {what, ": read of y answered after the release"});
    end

    if (!entry.done || entry.done_cycle > event_cycle + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: the flagged read was not answered within %0d cycles of the link down", what,
                           CONTAINMENT_CYCLES));
    end else if (entry.status == CPL_CA) begin
      aborted++;
      if (entry.completions != 1 || entry.data.size() != 0) begin
        kntb_error($sformatf("%s: the read ended in a completer abort after %0d completions and %0d bytes", what,
                             entry.completions, entry.data.size()));
      end
    end else if (entry.status == CPL_SC) begin
      delivered_ahead++;
    end else begin
      kntb_error($sformatf("%s: the flagged read ended with %s", what, entry.status.name()));
    end
    if (entry.done && entry.done_cycle >= released) begin
      after_release++;
    end
    $display("%s: link down at cycle %0d, released at cycle %0d, flagged read ended with %s at cycle %0d", what,
             event_cycle + 1, released, entry.done ? entry.status.name() : "nothing", entry.done_cycle);

    stall_posted(1'b1);
    toward[TARGET].delete();
    wait_hosts_idle();
  endtask

  virtual task body();
    int unsigned round;
    env.program_default();
    foreach (stalled[i]) begin
      env.mgmt.stall_threshold(stalled[i], STALL_NEVER);
    end
    wait_credits();
    round = 0;
    foreach (fills[f]) begin
      for (int unsigned gap = 0; gap < gaps; gap++) begin
        release_round(fills[f], bursts[f], gap, round);
        round++;
      end
    end
    stall_posted(1'b0);
    $display("flagged completions: %0d delivered behind their write, %0d aborted, %0d answered after the release",
             delivered_ahead, aborted, after_release);
  endtask
endclass

// host x answers part of a read of y behind a write toward y that the fence drops, with no other write of x toward y,
// while the fence walk of tracker x answers the rest of the read. Host y must receive exactly one error completion
class kntb_test_fence_flag_lone_write extends kntb_test_fence_flag_base;
  localparam int unsigned READ_BYTES = 256;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned DEFAULT_GAPS = 12;
  localparam longint unsigned READ_OFFSET = 'h18000;
  localparam longint unsigned WRITE_OFFSET = 'h14000;

  int unsigned gaps;
  int unsigned single_abort;
  int unsigned data_then_abort;

  function new();
    super.new();
    gaps = DEFAULT_GAPS;
    single_abort = 0;
    data_then_abort = 0;
    void'($value$plusargs("GAPS=%d", gaps));
  endfunction

  virtual function void configure();
    super.configure();
    env.host[TARGET].cpl_piece_max = PIECE_BYTES;
  endfunction

  task automatic lone_round(int unsigned gap, int unsigned round);
    kntb_read entry;
    kntb_tlp request;
    longint unsigned addr;
    longint event_cycle;
    longint seen;
    int unsigned completions_before;
    string what;

    what = $sformatf("first %0d bytes of a %0d-byte read %0d cycles behind a lone write, link down after them",
                     PIECE_BYTES, READ_BYTES, gap);
    completions_before = env.host[REQUESTER].completions_received;
    held_read(READ_OFFSET + 'h400 * round, READ_BYTES, what, entry, request);
    if (request == null) begin
      return;
    end
    addr = longint'(request.hdr.addr) & ~longint'(3);
    env.host[TARGET].stop_after_first[addr] = 1'b1;
    wait_cycles(ANSWER_DELAY);
    write_then_answer(request, WRITE_OFFSET + 'h100 * round, gap, 1, what, event_cycle);
    env.host[TARGET].stop_after_first.delete();
    if (event_cycle < 0) begin
      return;
    end

    // the data and one completer abort, or one completer abort for the whole read
    wait_read(entry, CONTAINMENT_CYCLES);
    wait_cycles(SETTLE_CYCLES);
    if (!entry.done || entry.done_cycle > event_cycle + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: the read was not answered within %0d cycles of the link down", what,
                           CONTAINMENT_CYCLES));
    end else if (entry.status != CPL_CA) begin
      kntb_error($sformatf("%s: the read ended with %s", what, entry.status.name()));
    end else if (entry.data.size() == 0 && entry.completions == 1) begin
      single_abort++;
    end else if (entry.data.size() == PIECE_BYTES && entry.completions == 2) begin
      data_then_abort++;
    end else begin
      kntb_error($sformatf("%s: the read ended after %0d completions and %0d bytes", what, entry.completions,
                           entry.data.size()));
    end
    if (env.host[REQUESTER].completions_received - completions_before != entry.completions) begin
      kntb_error($sformatf("%s: host %0d received %0d completions, %0d of them up to the end of its read", what,
                           REQUESTER, env.host[REQUESTER].completions_received - completions_before,
                           entry.completions));
    end
    $display("%s: read ended with %s at cycle %0d after %0d completions and %0d bytes, link down at cycle %0d", what,
             entry.status.name(), entry.done_cycle, entry.completions, entry.data.size(), event_cycle + 1);

    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    readmit(TARGET);
    toward[TARGET].delete();
    wait_hosts_idle();
  endtask

  virtual task body();
    env.program_default();
    wait_credits();
    for (int unsigned gap = 0; gap < gaps; gap++) begin
      lone_round(gap, gap);
    end
    $display("lone write: %0d reads ended in one completer abort, %0d in data and one completer abort",
             single_abort, data_then_abort);
  endtask
endclass

// host r reads 2 KB of host c, which takes reads of 128 bytes and holds non-posted credits for four sub-requests, so
// the read is still being issued when c withholds its credits while host w writes to it and is blocked. c answers
// the four issued sub-requests a few cycles after the block was seen, in pieces of 64 bytes, at a delay that moves
// on from one round to the next. Once the answers are in, tracker c must hold no entry, allocated or in quarantine,
// long before its completion timeout
class kntb_test_block_issue_answers extends kntb_test_block_base;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 2;
  localparam int WRITER = 3;
  localparam int unsigned READ_BYTES = 2048;
  localparam int unsigned SUB_BYTES = 128;
  localparam int unsigned ISSUED = 4;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned SPLIT_POOL_CELLS = 64;
  localparam int unsigned THRESHOLD = 200;
  localparam int unsigned DEFAULT_ROUNDS = 12;
  localparam int unsigned DELAY_STEP = 3;
  localparam int unsigned ARRIVAL_LIMIT = 3000;
  localparam int unsigned ANSWER_LIMIT = 3000;
  localparam int unsigned SETTLE_CYCLES = 1000;
  localparam longint unsigned READ_OFFSET = 'h60000;

  int unsigned rounds;
  int unsigned answered_after_block;

  function new();
    super.new();
    watchdog_cycles = 600000;
    rounds = DEFAULT_ROUNDS;
    answered_after_block = 0;
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    allow_4k_reads(REQUESTER);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    env.controller[COMPLETER].tx_hdr_capacity[CLS_NP] = ISSUED;
    env.host[COMPLETER].set_latency(0, 0);
    env.host[COMPLETER].split_percent = 0;
    env.host[COMPLETER].cpl_piece_max = PIECE_BYTES;
  endfunction

  // returns 1 when the tracker of c was empty after the answers
  task automatic issue_round(int unsigned delay, int unsigned round, output bit clean);
    kntb_read entry;
    kntb_tlp requests[$];
    longint unsigned addr;
    int destination;
    int unsigned waited;
    int unsigned received;
    int unsigned completions_before;
    logic [31:0] count;
    logic [1:0] resp;
    bit blocked;
    longint answered_at;
    string what;

    clean = 1'b1;
    what = $sformatf("read being issued toward a host blocked at threshold %0d, answers %0d cycles after the block",
                     THRESHOLD, delay);

    // every non-posted credit of c is back with the bridge before the round
    waited = 0;
    while (env.controller[COMPLETER].bridge_hdr_avail[CLS_NP] < ISSUED && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round), destination, addr);
    for (int i = 0; i < READ_BYTES / SUB_BYTES; i++) begin
      env.host[COMPLETER].ignore_addr[addr+SUB_BYTES*i] = 1'b1;
    end
    env.host[COMPLETER].ignored_reads.delete();
    env.controller[COMPLETER].withhold[CLS_NP] = 1'b1;
    completions_before = env.host[REQUESTER].completions_received;
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round), READ_BYTES, entry);
    entry.status_free = 1'b1;
    entry.partial_ok = 1'b1;
    waited = 0;
    while (env.host[COMPLETER].ignored_reads.size() < ISSUED && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[COMPLETER].ignored_reads.size() != ISSUED) begin
      kntb_error($sformatf("%s: %0d sub-requests reached host %0d, expected %0d", what,
                           env.host[COMPLETER].ignored_reads.size(), COMPLETER, ISSUED));
      clean = 1'b0;
      return;
    end
    requests = env.host[COMPLETER].ignored_reads;
    env.host[COMPLETER].ignored_reads.delete();

    // c withholds its credits while w writes to it
    env.controller[COMPLETER].withhold[CLS_P] = 1'b1;
    env.controller[COMPLETER].withhold[CLS_CPL] = 1'b1;
    start_writing(WRITER, COMPLETER);
    wait_blocked(COMPLETER, blocked);
    writing = 1'b0;
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, COMPLETER, BLOCK_LIMIT));
      clean = 1'b0;
      return;
    end

    // c answers every issued sub-request while the block ends the read
    while (env.cycle < blocked_return + delay) begin
      wait_cycles(1);
    end
    answered_at = env.cycle;
    received = env.rx_monitor[COMPLETER].tlp_count;
    for (int i = 0; i < READ_BYTES / SUB_BYTES; i++) begin
      env.host[COMPLETER].ignore_addr.delete(addr + SUB_BYTES * i);
    end
    foreach (requests[i]) begin
      env.host[COMPLETER].accept_read(requests[i]);
    end
    waited = 0;
    while (env.rx_monitor[COMPLETER].tlp_count < received + ISSUED * SUB_BYTES / PIECE_BYTES && waited < ANSWER_LIMIT)
    begin
      wait_cycles(1);
      waited++;
    end
    if (env.rx_monitor[COMPLETER].tlp_count < received + ISSUED * SUB_BYTES / PIECE_BYTES) begin
      kntb_error($sformatf("%s: host %0d sent %0d of its %0d completion pieces", what, COMPLETER,
                           env.rx_monitor[COMPLETER].tlp_count - received, ISSUED * SUB_BYTES / PIECE_BYTES));
      clean = 1'b0;
    end
    answered_after_block++;

    // one error completion after the data, within the containment time of the block
    while (!entry.done && env.cycle < blocked_return + CONTAINMENT_CYCLES) begin
      wait_cycles(1);
    end
    wait_cycles(SETTLE_CYCLES);
    if (!entry.done || entry.done_cycle > blocked_return + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: the read of host %0d did not end within %0d cycles of the block", what, REQUESTER,
                           CONTAINMENT_CYCLES));
      clean = 1'b0;
    end else if (entry.status != CPL_CA) begin
      kntb_error($sformatf("%s: the read ended with %s after %0d bytes", what, entry.status.name(),
                           entry.data.size()));
    end
    if (env.host[REQUESTER].completions_received - completions_before != entry.completions) begin
      kntb_error($sformatf("%s: host %0d received %0d completions, %0d of them up to the end of its read", what,
                           REQUESTER, env.host[REQUESTER].completions_received - completions_before,
                           entry.completions));
    end

    // every byte that c owed has arrived, so no entry of tracker c is left, not even in quarantine
    env.mgmt.trk_count(COMPLETER, count, resp);
    if (resp != kntb_mgmt::RESP_OKAY) begin
      kntb_error($sformatf("%s: TRK_COUNT of port %0d could not be read", what, COMPLETER));
      clean = 1'b0;
    end else if (count[TRK_ALLOCATED_LSB+:9] != 0 || count[TRK_QUARANTINE_LSB+:9] != 0) begin
      kntb_error($sformatf({"%s: tracker %0d holds %0d allocated and %0d quarantined entries %0d cycles after ",
                            "host %0d answered"}, what, COMPLETER, count[TRK_ALLOCATED_LSB+:9],
                           count[TRK_QUARANTINE_LSB+:9], env.cycle - answered_at, COMPLETER));
      clean = 1'b0;
    end
    $display("%s", {$sformatf("%s: block seen between cycles %0d and %0d, answers from cycle %0d, ", what,
                              clear_issue, blocked_return, answered_at),
                    $sformatf("read ended with %s at cycle %0d after %0d bytes, ",
                              entry.done ? entry.status.name() : "nothing", entry.done_cycle, entry.data.size()),
                    $sformatf("tracker %0d holds %0d entries and %0d in quarantine", COMPLETER,
                              count[TRK_ALLOCATED_LSB+:9], count[TRK_QUARANTINE_LSB+:9])});

    // c takes its traffic again and is readmitted, and sub-requests that still reach it are answered
    release_block(COMPLETER, what);
    while (env.host[COMPLETER].ignored_reads.size() != 0) begin
      env.host[COMPLETER].accept_read(env.host[COMPLETER].ignored_reads.pop_front());
    end
    toward[COMPLETER].delete();
    wait_hosts_idle();
    check_leaks(1'b0);
  endtask

  virtual task body();
    bit clean;
    env.program_default();
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    env.mgmt.stall_threshold(COMPLETER, THRESHOLD);
    wait_credits();
    env.model.port_may_block(COMPLETER);
    skip_memory[COMPLETER] = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      issue_round(DELAY_STEP * round, round, clean);
      // a quarantined entry stays until the sweep, so the rounds after a failure would start from it
      if (!clean) begin
        $display("block issue answers: sweep stopped after round %0d of %0d", round, rounds);
        break;
      end
    end
    env.mgmt.stall_threshold(COMPLETER, STALL_NEVER);
    $display("block issue answers: %0d rounds answered after the block", answered_after_block);
  endtask
endclass

// host r holds reads of 8 bytes at host c, and c returns their completions two to a beat in back-to-back beats, as
// many as it holds credits for, with a link down of port c in the cycle after the last beat. In the second round an
// idle port is reset just before, so that the trackers walk for it and take a lookup only every other cycle. Every
// completion was received before the event, so each must reach r with its data, none as a CA, and FENCE_DROPS of port
// c must not count them
class kntb_test_fence_cpl_in_ingress extends kntb_test_containment;
  localparam int REQUESTER = 1;
  localparam int COMPLETER = 0;
  localparam int IDLE_PORT = 2;
  localparam int unsigned READS = 40;
  localparam int unsigned MIN_READS = 20;
  localparam int unsigned READ_BYTES = 8;
  localparam int unsigned FENCE_DROPS = 'h78;
  localparam int unsigned ARRIVAL_LIMIT = 3000;
  localparam int unsigned SEND_LIMIT = 200;
  localparam int unsigned WALK_LEAD = 12;
  localparam longint unsigned READ_OFFSET = 'h30000;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 100000;
  endfunction

  virtual function void configure();
    env.controller[COMPLETER].two_start_percent = 100;
    env.controller[COMPLETER].idle_percent = 0;
    env.host[COMPLETER].set_latency(0, 0);
    env.host[COMPLETER].split_percent = 0;
  endfunction

  task automatic mid_cycle();
    wait_cycles(1);
    #(0.5ns);
  endtask

  task automatic ingress_round(bit walk, int unsigned round);
    kntb_read entries[$];
    kntb_read entry;
    longint unsigned addr;
    longint seen;
    int destination;
    int unsigned waited;
    int unsigned flr_before;
    int unsigned delivered;
    int unsigned reads;
    longint start;
    logic [31:0] drops_before;
    logic [31:0] drops;
    string what;

    // as many completions as c holds header credits for, so that none waits for a credit
    start = env.cycle;
    while (!holds_credits(COMPLETER) && env.cycle - start < kntb_env::FIRST_CREDIT_LIMIT) begin
      wait_cycles(1);
    end
    start = env.cycle;
    while (env.controller[COMPLETER].last_credit_cycle + CREDIT_QUIET_CYCLES > env.cycle &&
           env.cycle - start < CREDIT_SETTLE_LIMIT) begin
      wait_cycles(1);
    end
    reads = READS;
    if (env.controller[COMPLETER].rx_hdr_avail[CLS_CPL] < reads) begin
      reads = int'(env.controller[COMPLETER].rx_hdr_avail[CLS_CPL]) & ~1;
    end
    what = $sformatf("%0d completions in %0d beats, link down of port %0d after the last%s", reads, reads / 2,
                     COMPLETER, walk ? ", trackers walking for an idle port" : "");
    $display("%s: host %0d holds %0d header and %0d data credits for completions", what, COMPLETER,
             env.controller[COMPLETER].rx_hdr_avail[CLS_CPL], env.controller[COMPLETER].rx_data_avail[CLS_CPL]);
    if (reads < MIN_READS) begin
      kntb_error($sformatf("%s: fewer than %0d completion credits", what, MIN_READS));
      return;
    end

    // the reads wait at c
    for (int n = 0; n < reads; n++) begin
      translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round + 'h40 * n), destination,
                addr);
      env.host[COMPLETER].ignore_addr[addr] = 1'b1;
    end
    env.host[COMPLETER].ignored_reads.delete();
    for (int n = 0; n < reads; n++) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round + 'h40 * n), READ_BYTES,
                   entry);
      translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, READ_OFFSET + 'h1000 * round + 'h40 * n), destination,
                addr);
      entry.check_data = 1'b1;
      for (int i = 0; i < READ_BYTES; i++) begin
        entry.expect_data.push_back(env.host[COMPLETER].memory_byte(addr + i));
      end
      entries.push_back(entry);
    end
    waited = 0;
    while (env.host[COMPLETER].ignored_reads.size() < reads && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    env.host[COMPLETER].ignore_addr.delete();
    if (env.host[COMPLETER].ignored_reads.size() != reads) begin
      kntb_error($sformatf("%s: %0d of %0d reads reached host %0d", what, env.host[COMPLETER].ignored_reads.size(),
                           reads, COMPLETER));
      return;
    end
    wait_cycles(100);
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(COMPLETER) + FENCE_DROPS), drops_before);
    if (walk) begin
      contain(IDLE_PORT, EVENT_FLR);
      while (env.cycle < event_at[IDLE_PORT] + WALK_LEAD) begin
        wait_cycles(1);
      end
    end

    // every completion goes to the controller in one cycle, so that they leave two to a beat
    mid_cycle();
    while (env.host[COMPLETER].ignored_reads.size() != 0) begin
      env.host[COMPLETER].accept_read(env.host[COMPLETER].ignored_reads.pop_front());
    end
    for (int i = 0; i < env.host[COMPLETER].jobs.size(); i++) begin
      void'(env.host[COMPLETER].next_piece(env.host[COMPLETER].jobs[i]));
    end
    env.host[COMPLETER].jobs.delete();
    waited = 0;
    do begin
      mid_cycle();
      waited++;
    end while ((env.controller[COMPLETER].pending_count() != 0) && waited < SEND_LIMIT);
    if (env.controller[COMPLETER].pending_count() != 0) begin
      kntb_error($sformatf("%s: host %0d did not send its completions within %0d cycles", what, COMPLETER,
                           SEND_LIMIT));
      return;
    end
    $display("%s: %0d cycles from the first completion to the last beat", what, waited);

    flr_before = env.controller[COMPLETER].flr_done_count;
    contain(COMPLETER, EVENT_LINK_DOWN);
    toward[COMPLETER].delete();
    measure_containment(COMPLETER, EVENT_LINK_DOWN, flr_before, what);
    expect_fenced(COMPLETER, what);

    // every read ends in its data
    delivered = 0;
    foreach (entries[i]) begin
      wait_read(entries[i], CONTAINMENT_CYCLES);
      if (entries[i].done && entries[i].status == CPL_SC && entries[i].data.size() == READ_BYTES) begin
        delivered++;
      end else begin
        kntb_error($sformatf("%s: read %0d of host %0d (tag %0d) ended with %s after %0d bytes", what, i, REQUESTER,
                             entries[i].tag, entries[i].done ? entries[i].status.name() : "nothing",
                             entries[i].data.size()));
      end
    end
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(COMPLETER) + FENCE_DROPS), drops);
    if (drops[15:0] != drops_before[15:0]) begin
      kntb_error($sformatf("%s: FENCE_DROPS of port %0d rose by %0d", what, COMPLETER,
                           drops[15:0] - drops_before[15:0]));
    end
    $display("%s: %0d of %0d reads ended in their data, FENCE_DROPS rose by %0d", what, delivered, reads,
             drops[15:0] - drops_before[15:0]);
    if (walk) begin
      env.wait_purge_done(IDLE_PORT, MEASURE_LIMIT, seen);
      readmit(IDLE_PORT);
    end
    readmit(COMPLETER);
    wait_hosts_idle();
  endtask

  virtual task body();
    env.program_default();
    wait_credits();
    wait_cycles(200);
    ingress_round(1'b0, 0);
    ingress_round(1'b1, 1);
  endtask
endclass
