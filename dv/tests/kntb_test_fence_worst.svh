// tracker 3 loaded by the three peers with reads that host 3 holds and with 4 KB reads whose later sub-requests it
// answers first in 64-byte pieces, so that their completions are held in a split-read pool of 172 cells. Host 3 then
// answers the other reads, writes and reads toward the peers on every credit it holds, and is reset while that burst
// is in the ingress, with the first sub-requests still unanswered. The round is run with an FLR and again with a
// link down
class kntb_test_fence_purge extends kntb_test_containment;
  localparam int X = 3;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned SPLIT_POOL_MAX = 172;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned READ_BYTES = 4096;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned HOLD_LATENCY = 1000000;
  localparam int unsigned LATER_LATENCY = 200;
  localparam int unsigned LOAD_WINDOW = 1024;
  localparam int unsigned LOAD_QUEUE = 4;
  localparam int unsigned BURST_QUEUE = 64;
  localparam int unsigned BURST_EXTRA_STEPS = 2;
  localparam int unsigned BURST_LIMIT = 200;
  localparam int unsigned CPL_LIMIT = 50;
  localparam int unsigned REFUSED_CYCLES = 8;
  localparam int unsigned BOUNDARY_LIMIT = 64;
  localparam int unsigned EVENT_IDLE_CYCLES = 3;
  localparam int unsigned POSTED_BURST = 32;
  localparam int unsigned NP_BURST = 12;
  localparam int unsigned NP_BYTES = 64;
  localparam int unsigned FILL_LIMIT = 40000;
  localparam int unsigned FILL_QUIET = 3000;
  localparam int unsigned ANSWER_QUIET = 300;
  localparam int unsigned ANSWER_LIMIT = 30000;
  localparam int unsigned CREDIT_LIMIT = 4096;
  localparam longint unsigned SMALL_BASE = 'h0;
  localparam longint unsigned BIG_BASE = 'h10000;
  localparam longint unsigned WRITE_BASE = 'h40000;
  localparam longint unsigned NP_BASE = 'h60000;
  localparam longint unsigned ROUND_STRIDE = 'h80000;

  string label;
  int unsigned small_reads;
  int unsigned small_bytes;
  int unsigned big_reads;
  logic [2:0] x_max_read_request;
  bit need_full;
  bit send_after_event;

  bit head_addr[longint unsigned];
  int unsigned requesters_done;
  bit bursting;

  function new(string label, int unsigned small_reads, int unsigned small_bytes, int unsigned big_reads,
               logic [2:0] x_max_read_request, bit need_full, bit send_after_event);
    super.new();
    this.label = label;
    this.small_reads = small_reads;
    this.small_bytes = small_bytes;
    this.big_reads = big_reads;
    this.x_max_read_request = x_max_read_request;
    this.need_full = need_full;
    this.send_after_event = send_after_event;
    track_memory = 1'b0;
    watchdog_cycles = 250000;
  endfunction

  function int unsigned sub_bytes();
    return 128 << x_max_read_request;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[X].cfg;
    cfg.max_read_request = x_max_read_request;
    env.set_port_cfg(X, cfg);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        allow_4k_reads(p);
      end
    end
    load_knobs();
  endfunction

  // every read is held except the later sub-requests of the 4 KB reads, which come back in 64-byte pieces
  function void load_knobs();
    env.host[X].set_latency(HOLD_LATENCY, HOLD_LATENCY);
    env.host[X].cpl_piece_max = PIECE_BYTES;
    env.host[X].split_percent = 100;
    env.host[X].cpl_interleave_window = LOAD_WINDOW;
    env.host[X].cpl_queue_limit = LOAD_QUEUE;
    env.controller[X].two_start_percent = 50;
  endfunction

  task automatic requester_reads(int source, longint unsigned base);
    kntb_read entry;
    longint unsigned offset;
    longint unsigned addr;
    int destination;

    for (int n = 0; n < small_reads; n++) begin
      throttle(source, 8);
      tracked_read(source, BAR_2, env.bar2_offset(X, base + SMALL_BASE + n * small_bytes), small_bytes, entry);
    end

    for (int n = 0; n < big_reads; n++) begin
      offset = env.bar2_offset(X, base + BIG_BASE + n * READ_BYTES);
      translate(source, BAR_2, offset, destination, addr);
      head_addr[addr] = 1'b1;
      for (int k = 1; k < READ_BYTES / sub_bytes(); k++) begin
        env.host[X].latency_for_addr[addr+k*sub_bytes()] = LATER_LATENCY;
      end
      throttle(source, 8);
      tracked_read(source, BAR_2, offset, READ_BYTES, entry);
    end
    requesters_done++;
  endtask

  function bit answer_waiting();
    foreach (env.host[X].jobs[i]) begin
      if (env.host[X].jobs[i].ready_cycle <= env.cycle) begin
        return 1'b1;
      end
    end
    return env.controller[X].pending_count() != 0;
  endfunction

  // host x has no credit left for the next tlp of the class
  function bit class_spent(kntb_class_e cls);
    kntb_tlp next;
    if (env.controller[X].pending[cls].size() == 0) begin
      return 1'b0;
    end
    next = env.controller[X].pending[cls][0];
    return env.controller[X].rx_hdr_avail[cls] == 0 ||
           env.controller[X].rx_data_avail[cls] < kntb_controller::credit_data(next);
  endfunction

  // tlps that host x still holds and the credits it has left, per class
  function string host_side();
    string text;
    text = "";
    for (int c = 0; c < NUM_CLASSES; c++) begin
      text = {text, $sformatf("%s%s %0d waiting with %0d header and %0d data credits", (c == 0) ? "" : ", ",
                              CLASS_NAMES[c], env.controller[X].pending[c].size(), env.controller[X].rx_hdr_avail[c],
                              env.controller[X].rx_data_avail[c])};
    end
    return text;
  endfunction

  // the completer queues pieces faster than one a cycle, so that two completions can start in one beat
  task automatic burst_steps();
    while (bursting) begin
      wait_cycles(1);
      for (int n = 0; n < BURST_EXTRA_STEPS && bursting; n++) begin
        env.host[X].step(env.cycle);
      end
    end
  endtask

  function longint last_answer_after(int port, longint event_cycle);
    longint last;
    longint from;
    last = 0;
    foreach (toward[port][i]) begin
      if (!measured(toward[port][i], event_cycle) || !toward[port][i].done) begin
        continue;
      end
      from = toward[port][i].request.start_cycle;
      if (from < event_cycle) begin
        from = event_cycle;
      end
      if (toward[port][i].done_cycle - from > last) begin
        last = toward[port][i].done_cycle - from;
      end
    end
    return last;
  endfunction

  task automatic round(kntb_port_event_e kind, longint unsigned base);
    kntb_cpl_job heads[$];
    kntb_cpl_job others[$];
    kntb_read entry;
    byte unsigned data[$];
    logic [31:0] count;
    logic [1:0] resp;
    longint start;
    longint quiet_from;
    longint burst_start;
    int unsigned allocated;
    int unsigned most;
    int unsigned answered_before;
    int unsigned received_before;
    int unsigned later_answered;
    int unsigned later_pieces;
    int unsigned burst_tlps;
    int unsigned write_bytes;
    int unsigned flr_before;
    longint cpl_spent_at;
    longint beat_cycle;
    longint unsigned beats;
    longint writes_at;
    int unsigned idle_beats;
    bit spent;
    bit refused;
    bit keep_sending;
    string what;

    what = $sformatf("%s, %s of port %0d", label, kind.name(), X);
    head_addr.delete();
    requesters_done = 0;
    answered_before = env.host[X].reads_answered;
    received_before = env.rx_monitor[X].tlp_count;

    // peers fill tracker x
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          requester_reads(source, base);
        join_none
      end
    end
    start = env.cycle;
    quiet_from = env.cycle;
    most = 0;
    allocated = 0;
    while (env.cycle - start < FILL_LIMIT) begin
      env.mgmt.trk_count(X, count, resp);
      allocated = count[TRK_ALLOCATED_LSB+:9];
      if (allocated > most) begin
        most = allocated;
        quiet_from = env.cycle;
      end
      if (requesters_done == NUM_PORTS - 1 &&
          (allocated == TRACKER_ENTRIES || env.cycle - quiet_from > FILL_QUIET)) begin
        break;
      end
    end
    if (need_full && most != TRACKER_ENTRIES) begin
      kntb_error($sformatf("%s: at most %0d of %0d entries of tracker %0d allocated", what, most, TRACKER_ENTRIES, X));
    end

    // later sub-requests answered, their completions held behind the first
    start = env.cycle;
    quiet_from = env.cycle;
    while (env.cycle - start < ANSWER_LIMIT && env.cycle - quiet_from < ANSWER_QUIET) begin
      wait_cycles(1);
      if (answer_waiting()) begin
        quiet_from = env.cycle;
      end
    end
    if (answer_waiting()) begin
      kntb_error($sformatf("%s: host %0d still answering later sub-requests after %0d cycles", what, X, ANSWER_LIMIT));
    end
    env.mgmt.trk_count(X, count, resp);
    allocated = count[TRK_ALLOCATED_LSB+:9];
    later_answered = env.host[X].reads_answered - answered_before;
    later_pieces = env.rx_monitor[X].tlp_count - received_before;
    $display("%s", {$sformatf("fence purge load: %s, %0d of %0d entries of tracker %0d allocated ", what, allocated,
                              TRACKER_ENTRIES, X),
                    $sformatf("(at most %0d), %0d later sub-requests answered in %0d completions, ", most,
                              later_answered, later_pieces),
                    $sformatf("%0d reads of 4 KB sent, %0d sub-requests and reads held at host %0d", head_addr.size(),
                              env.host[X].jobs.size(), X)});

    // host x answers the other reads in order and keeps the first sub-requests, so the held completions stay
    foreach (env.host[X].jobs[i]) begin
      if (!head_addr.exists(env.host[X].jobs[i].dw_start)) begin
        env.host[X].jobs[i].ready_cycle = env.cycle;
        others.push_back(env.host[X].jobs[i]);
      end else begin
        heads.push_back(env.host[X].jobs[i]);
      end
    end
    env.host[X].jobs = {others, heads};
    env.host[X].cpl_piece_max = 0;
    env.host[X].split_percent = 0;
    env.host[X].cpl_interleave_window = 1;
    env.host[X].cpl_queue_limit = BURST_QUEUE;
    env.controller[X].two_start_percent = 100;
    burst_start = env.cycle;
    received_before = env.rx_monitor[X].tlp_count;
    bursting = 1'b1;
    fork
      burst_steps();
    join_none

    // reads and writes of host x toward the peers follow once the completions have spent their credits, or after
    // CPL_LIMIT cycles. The peers return no posted or non-posted credits during the burst and the purge
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != X) begin
        env.controller[d].withhold[CLS_P] = 1'b1;
        env.controller[d].withhold[CLS_NP] = 1'b1;
      end
    end
    while (!class_spent(CLS_CPL) && env.cycle - burst_start < CPL_LIMIT) begin
      wait_cycles(1);
    end
    cpl_spent_at = env.cycle - burst_start;
    for (int n = 0; n < NP_BURST; n++) begin
      entry = env.host[X].read(BAR_2, env.bar2_offset(n % (NUM_PORTS - 1), base + NP_BASE + n * NP_BYTES), NP_BYTES);
    end
    write_bytes = max_payload_bytes(env.controller[X].cfg.max_payload);
    for (int n = 0; n < POSTED_BURST; n++) begin
      random_bytes(write_bytes, data);
      void'(env.host[X].write(BAR_2, env.bar2_offset(n % (NUM_PORTS - 1), base + WRITE_BASE + n * write_bytes), data));
    end

    // the event once every class is out of credits or the ingress has stopped taking beats
    spent = 1'b0;
    refused = 1'b0;
    idle_beats = 0;
    writes_at = env.cycle;
    beats = env.controller[X].rx_beats;
    beat_cycle = env.cycle;
    while (env.cycle - burst_start < BURST_LIMIT) begin
      if (class_spent(CLS_P) && class_spent(CLS_NP) && class_spent(CLS_CPL)) begin
        spent = 1'b1;
        break;
      end
      if (env.controller[X].rx_beats != beats || env.controller[X].pending_count() == 0) begin
        beats = env.controller[X].rx_beats;
        beat_cycle = env.cycle;
      end else begin
        idle_beats++;
        if (env.cycle - beat_cycle >= REFUSED_CYCLES) begin
          refused = 1'b1;
          break;
        end
      end
      wait_cycles(1);
    end
    burst_tlps = env.rx_monitor[X].tlp_count - received_before;
    $display("%s", {$sformatf("fence purge burst: %s, host %0d sent %0d tlps in %0d cycles, reads and writes queued ",
                              what, X, burst_tlps, env.cycle - burst_start),
                    $sformatf("after %0d, no beat taken in %0d of the %0d cycles after that, ",
                              cpl_spent_at, idle_beats, env.cycle - writes_at),
                    $sformatf("%s (%s)",
                              spent ? "every class out of credits at the event" :
                              refused ? $sformatf("no beat taken in the %0d cycles before the event", REFUSED_CYCLES) :
                              "beats still taken at the burst limit",
                              host_side())});
    if (burst_tlps == 0) begin
      kntb_error($sformatf("%s: host %0d sent nothing in the burst before the event", what, X));
    end

    // the event with the burst in the ingress. A host that goes on sending takes its event in an idle beat after
    // a tlp has ended, because the receive checker forgets a tlp that is in flight at the event
    keep_sending = send_after_event && kind != EVENT_LINK_DOWN;
    if (keep_sending) begin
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
    end
    env.controller[X].keep_credits = keep_sending;
    flr_before = env.controller[X].flr_done_count;
    received_before = env.rx_monitor[X].tlp_count;
    contain(X, kind);
    bursting = 1'b0;
    measure_containment(X, kind, flr_before, what);
    if (keep_sending) begin
      $display("fence purge burst: %s, host %0d sent %0d tlps on the credits it held after the event", what, X,
               env.rx_monitor[X].tlp_count - received_before);
    end
    for (int d = 0; d < NUM_PORTS; d++) begin
      env.controller[d].withhold[CLS_P] = 1'b0;
      env.controller[d].withhold[CLS_NP] = 1'b0;
    end
    $display("fence purge figures: %s, last answer %0d cycles and purge done %0d cycles after the event (limit %0d)",
             what, last_answer_after(X, event_at[X]), (purge_at[X] < 0) ? -1 : purge_at[X] - event_at[X],
             CONTAINMENT_CYCLES);

    // the tags of x are free once its purge is done
    env.mgmt.trk_count(X, count, resp);
    if (resp != kntb_mgmt::RESP_OKAY || count[TRK_ALLOCATED_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: TRK_COUNT of port %0d is %h (response %0d) after its purge done, expected 0 entries",
                           what, X, count, resp));
    end
    expect_fenced(X, what);
  endtask

  virtual task body();
    logic [31:0] value;
    longint start;

    env.program_default();
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != X) begin
        env.mgmt.stall_threshold(d, STALL_NEVER);
      end
    end
    env.mgmt.split_pool(X, SPLIT_POOL_MAX);
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(X) + 32'h2C), value);
    if (value != SPLIT_POOL_MAX) begin
      kntb_error($sformatf("%s: SPLIT_POOL of port %0d reads %0d, expected %0d", label, X, value, SPLIT_POOL_MAX));
    end
    wait_credits();

    round(EVENT_FLR, 0);

    // readmitted with nothing left to send, then the same load toward fresh addresses and a link down
    env.controller[X].keep_credits = 1'b0;
    env.controller[X].drop_pending();
    env.controller[X].keep_credits = send_after_event;
    readmit(X);
    env.controller[X].keep_credits = 1'b0;
    load_knobs();
    start = env.cycle;
    while (!holds_credits(X) && env.cycle - start < CREDIT_LIMIT) begin
      wait_cycles(1);
    end
    if (!holds_credits(X)) begin
      kntb_error($sformatf("%s: port %0d got no receive credits within %0d cycles of its release", label, X,
                           CREDIT_LIMIT));
      return;
    end
    round(EVENT_LINK_DOWN, ROUND_STRIDE);
    env.controller[X].keep_credits = 1'b0;
    env.controller[X].drop_pending();

    wait_hosts_idle();
    skip_memory = '{default: 1'b1};
  endtask
endclass

// the load that the split-read pool allows toward host 3: 168 reads of 32 bytes held, and 4 KB reads split at
// 128 bytes until tracker 3 is full
class kntb_test_tracker_fence_worst extends kntb_test_fence_purge;
  function new();
    super.new("fence purge at the worst tracker load", 56, 32, 4, 3'd0, 1'b1, 1'b0);
  endfunction
endclass

// a lighter tracker load (72 reads of 128 bytes and one 4 KB read per peer split at 512 bytes), with the burst of
// host 3 in the ingress at the fence and, at the FLR, host 3 sending on the credits it still holds after the event
class kntb_test_tracker_fence_backlog extends kntb_test_fence_purge;
  function new();
    super.new("fence purge with a full ingress backlog", 24, 128, 1, 3'd2, 1'b0, 1'b1);
  endfunction
endclass
