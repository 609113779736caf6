// hosts 1 to 3 keep as many reads toward host 0 as the tags allow, and host 0 answers them slowly. Host 0 waits
// until it holds its whole receive grant and then sends writes of 1 to 8 cells and reads toward its peers as fast
// as its credits allow, through and after a function-level reset of port 0. The link stays up, so the controller
// goes on sending on the credits it held at the fence. The round is run three times with different loads
class kntb_test_contain_flr_sending extends kntb_test_containment;
  localparam int X = 0;
  localparam int unsigned ROUNDS = 3;
  // share of writes and largest write in cells of each round
  localparam int unsigned WRITE_PERCENT[ROUNDS] = '{100, 60, 25};
  localparam int unsigned MAX_WRITE_CELLS[ROUNDS] = '{8, 8, 1};
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned MAX_READ_BYTES = 256;
  localparam int unsigned READS_PER_PEER = 120;
  localparam int unsigned PEER_READ_DWS = 64;
  localparam int unsigned ANSWER_MIN = 400;
  localparam int unsigned ANSWER_MAX = 6000;
  localparam int unsigned WARM_CYCLES = 1500;
  localparam int unsigned GRANT_LIMIT = 3000;
  localparam int unsigned SEND_DEPTH = 8;
  localparam int unsigned LEAD_CYCLES = 6;
  localparam int unsigned BOUNDARY_LIMIT = 64;
  localparam int unsigned EVENT_IDLE_CYCLES = 3;
  localparam int unsigned AFTER_DEPTH = 48;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam longint unsigned ROUND_STRIDE = 'h20000;

  bit host_sending;
  bit after_event;
  int unsigned raw_tag;
  int unsigned peers_done;
  longint worst_answer;
  longint worst_purge;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 300000;
  endfunction

  virtual function void configure();
    env.host[X].set_latency(ANSWER_MIN, ANSWER_MAX);
    env.host[X].cpl_interleave_window = 16;
  endfunction

  // reads of each peer toward host 0, issued as tags come free
  task automatic peer_reads(int source, longint unsigned base);
    kntb_read entry;
    longint unsigned offset;
    int n;
    n = 0;
    while (n < READS_PER_PEER) begin
      offset = env.bar2_offset(X, base + 'h400 * longint'(n) + 4 * $urandom_range(3));
      entry = env.host[source].read(BAR_2, offset, fit_dws(offset, 4 * $urandom_range(PEER_READ_DWS, 1),
                                                          4 * PEER_READ_DWS));
      if (entry == null) begin
        wait_cycles(1);
        continue;
      end
      toward[X].push_back(entry);
      if (unavailable[X]) begin
        entry.status_free = 1'b1;
      end
      n++;
    end
    peers_done++;
  endtask

  // a read that host 0 sends after its own event is dropped by the bridge, so the host does not track it
  function void untracked_read(kntb_bar_e bar, longint unsigned offset, int unsigned size);
    kntb_tlp tlp;
    tlp = new();
    tlp.hdr = kntb_host::request_header(TLP_MRD, bar_base(bar) + offset, size, env.host[X].requester_id);
    tlp.hdr.tag = TAG_W'(raw_tag % 256);
    tlp.bar_hit = bar_hit_of(bar);
    raw_tag++;
    env.controller[X].send(tlp);
  endfunction

  task automatic host_load(int round, longint unsigned base);
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int unsigned size;
    int destination;
    bit is_write;
    int n;
    n = 0;
    while (host_sending) begin
      throttle(X, after_event ? AFTER_DEPTH : SEND_DEPTH);
      if (!host_sending) begin
        break;
      end
      destination = random_destination(X, '1);
      bar = (n % 2 == 0) ? BAR_2 : BAR_4;
      is_write = kntb_controller::percent(WRITE_PERCENT[round]);

      // after the event each class is fed while the credits held can take more of it
      if (after_event && is_write && covered(CLS_P) && WRITE_PERCENT[round] < 100) begin
        is_write = 1'b0;
      end else if (after_event && !is_write && covered(CLS_NP)) begin
        is_write = 1'b1;
      end
      if (after_event && covered(is_write ? CLS_P : CLS_NP)) begin
        wait_cycles(1);
        continue;
      end
      if (is_write) begin
        size = CELL_BYTES * $urandom_range(MAX_WRITE_CELLS[round], 1);
        offset = random_offset(X, destination, bar, size) & ~longint'(CELL_BYTES - 1);
        random_bytes(size, data);
        void'(env.host[X].write(bar, offset, data));
      end else begin
        size = 4 * $urandom_range(MAX_READ_BYTES / 4, 1);
        offset = random_offset(X, destination, bar, size) & ~longint'(3);
        if (after_event) begin
          untracked_read(bar, offset, size);
        end else begin
          entry = env.host[X].read(bar, offset, size);
          if (entry == null) begin
            wait_cycles(1);
            continue;
          end
          entry.status_free = 1'b1;
        end
      end
      n++;
    end
  endtask

  // the tlps of the class already waiting at the controller need every header credit it still holds
  function bit covered(kntb_class_e cls);
    return env.controller[X].pending_class_count(cls) >= env.controller[X].rx_hdr_avail[cls];
  endfunction

  // nothing queued can leave, and every class of the load is out of headers or has a tlp waiting
  function bit grant_spent(int round);
    if (env.controller[X].choose_class() >= 0) begin
      return 1'b0;
    end
    for (int c = CLS_P; c <= CLS_NP; c++) begin
      if (c == CLS_NP && WRITE_PERCENT[round] == 100) begin
        continue;
      end
      if (env.controller[X].rx_hdr_avail[c] != 0 && env.controller[X].pending[c].size() == 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // the posted and non-posted grant, which the load after the event spends
  function bit full_grant();
    for (int c = CLS_P; c <= CLS_NP; c++) begin
      if (env.controller[X].rx_hdr_avail[c] != env.controller[X].advertised_hdr[c] ||
          env.controller[X].rx_data_avail[c] / CELL_CREDITS != env.controller[X].advertised_data[c] / CELL_CREDITS)
      begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function string grant_text();
    string text;
    text = "";
    for (int c = 0; c < NUM_CLASSES; c++) begin
      text = {text, $sformatf("%s%s %0d/%0d", (c == 0) ? "" : ", ", CLASS_NAMES[c], env.controller[X].rx_hdr_avail[c],
                              env.controller[X].rx_data_avail[c])};
    end
    return text;
  endfunction

  task automatic one_round(int round);
    logic [31:0] count;
    logic [1:0] resp;
    longint start;
    longint base;
    int unsigned flr_before;
    int unsigned sent_before;
    int unsigned beats_before;
    int unsigned sent_after;
    int unsigned beats_after;
    int unsigned open_reads;
    string grant;
    string what;

    what = $sformatf("FLR of port %0d sending on its grant, round %0d (%0d%% writes of 1 to %0d cells)", X, round,
                     WRITE_PERCENT[round], MAX_WRITE_CELLS[round]);
    base = ROUND_STRIDE * round;
    toward[X].delete();

    // peers fill tracker 0 while host 0 sends
    peers_done = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          peer_reads(source, base);
        join_none
      end
    end
    after_event = 1'b0;
    host_sending = 1'b1;
    fork
      host_load(round, base);
    join_none
    wait_cycles(WARM_CYCLES);

    // host 0 pauses until every credit it was granted is back
    host_sending = 1'b0;
    start = env.cycle;
    while ((env.controller[X].pending_count() != 0 || !full_grant()) && env.cycle - start < GRANT_LIMIT) begin
      wait_cycles(1);
    end
    if (!full_grant()) begin
      kntb_error($sformatf("%s: host %0d holds %s of its grant after %0d cycles", what, X, grant_text(),
                           GRANT_LIMIT));
    end
    env.mgmt.trk_count(X, count, resp);
    open_reads = 0;
    foreach (toward[X][i]) begin
      if (!toward[X][i].done) begin
        open_reads++;
      end
    end
    grant = grant_text();

    // sending resumes just before the event, which falls between two tlps
    host_sending = 1'b1;
    fork
      host_load(round, base + 'h10000);
    join_none
    wait_cycles(LEAD_CYCLES);
    env.controller[X].idle_percent = 100;
    start = env.cycle;
    while (env.controller[X].rx_current != null && env.cycle - start < BOUNDARY_LIMIT) begin
      wait_cycles(1);
    end
    fork
      begin
        wait_cycles(EVENT_IDLE_CYCLES);
        env.controller[X].idle_percent = 0;
      end
    join_none
    env.controller[X].keep_credits = 1'b1;
    flr_before = env.controller[X].flr_done_count;
    sent_before = env.rx_monitor[X].tlp_count;
    beats_before = env.controller[X].rx_beats;
    after_event = 1'b1;
    contain(X, EVENT_FLR);
    measure_containment(X, EVENT_FLR, flr_before, what);
    host_sending = 1'b0;
    sent_after = env.rx_monitor[X].tlp_count - sent_before;
    beats_after = env.controller[X].rx_beats - beats_before;

    $display("%s", {$sformatf("flr sending: %s, grant at the event %s, %0d tracker entries and %0d reads of the peers ",
                              what, grant, count[TRK_ALLOCATED_LSB+:9], open_reads),
                    $sformatf("open, host %0d sent %0d tlps in %0d beats after the event, ", X, sent_after,
                              beats_after),
                    $sformatf("last answer %0d cycles and purge done %0d cycles after the event (limit %0d)",
                              last_answer_from(X), (purge_at[X] < 0) ? -1 : purge_at[X] - event_at[X],
                              CONTAINMENT_CYCLES)});
    if (!grant_spent(round)) begin
      kntb_error($sformatf("%s: host %0d still held %s after sending %0d tlps after the event, so the case was not reached",
                           what, X, grant_text(), sent_after));
    end
    if (count[TRK_ALLOCATED_LSB+:9] < TRACKER_ENTRIES / 2) begin
      kntb_error($sformatf("%s: only %0d entries of tracker %0d allocated before the event", what,
                           count[TRK_ALLOCATED_LSB+:9], X));
    end

    // cells and tags of port 0 are free once its purge is done
    env.mgmt.trk_count(X, count, resp);
    if (resp != kntb_mgmt::RESP_OKAY || count[TRK_ALLOCATED_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: TRK_COUNT of port %0d is %h (response %0d) after its purge done, expected 0 entries",
                           what, X, count, resp));
    end
    expect_fenced(X, what);
    if (figure[X] > worst_purge) begin
      worst_purge = figure[X];
    end
    if (last_answer_from(X) > worst_answer) begin
      worst_answer = last_answer_from(X);
    end

    // the controller stops between two tlps and forgets what it still holds, then the port is readmitted
    env.controller[X].idle_percent = 100;
    start = env.cycle;
    while (env.controller[X].rx_current != null && env.cycle - start < BOUNDARY_LIMIT) begin
      wait_cycles(1);
    end
    while (peers_done != NUM_PORTS - 1) begin
      wait_cycles(1);
    end
    env.controller[X].keep_credits = 1'b0;
    env.controller[X].drop_pending();
    wait_hosts_idle();
    env.controller[X].keep_credits = 1'b1;
    readmit(X);
    env.controller[X].keep_credits = 1'b0;
    env.controller[X].idle_percent = 0;
    start = env.cycle;
    while (!holds_credits(X) && env.cycle - start < kntb_env::FIRST_CREDIT_LIMIT) begin
      wait_cycles(1);
    end
  endtask

  // last answer toward the port, from the event or from the read's arrival if later
  function longint last_answer_from(int port);
    longint last;
    longint from;
    last = 0;
    foreach (toward[port][i]) begin
      if (!measured(toward[port][i], event_at[port]) || !toward[port][i].done) begin
        continue;
      end
      from = (toward[port][i].request.start_cycle > event_at[port]) ? toward[port][i].request.start_cycle :
          event_at[port];
      if (toward[port][i].done_cycle - from > last) begin
        last = toward[port][i].done_cycle - from;
      end
    end
    return last;
  endfunction

  virtual task body();
    env.program_default();
    wait_credits();
    worst_answer = 0;
    worst_purge = 0;
    raw_tag = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      one_round(round);
    end
    $display("flr sending: worst of %0d rounds, last answer %0d cycles and containment figure %0d cycles after the event (limit %0d)",
             ROUNDS, worst_answer, worst_purge, CONTAINMENT_CYCLES);
    wait_hosts_idle();
    skip_memory = '{default: 1'b1};
  endtask
endclass
