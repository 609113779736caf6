// tracker 3 holds 4 KB reads of host 0 split at 128 bytes, whose later sub-requests host 3 has answered in 64-byte
// pieces that wait held behind the unanswered first ones, at the lowest entries, and short reads of the other peers
// that host 3 holds. Buffer 3 holds as many posted writes of host 3 toward host 2 as it takes, because host 2 gives
// no posted credits. Then port 3 goes link down, so the frees of the held completions meet the walk of buffer 3 at
// its cell release. The variant also queues completions of host 3 toward host 2, which gives no completion credits,
// and takes port 2 link down during the purge of port 3, so that the purge of port 2 walks them in buffer 3
class kntb_test_contain_walk_release extends kntb_test_containment;
  localparam int X = 3;
  localparam int SPLIT_REQUESTER = 0;
  localparam int WRITE_TARGET = 2;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned SPLIT_POOL_CELLS = 172;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned SPLIT_READS_MAX = 3;
  localparam int unsigned READ_BYTES = 4096;
  localparam int unsigned SUB_BYTES = 128;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned SHORT_BYTES = 32;
  localparam int unsigned HOLD_LATENCY = 1000000;
  localparam int unsigned LATER_LATENCY = 200;
  localparam int unsigned ANSWER_LATENCY = 40;
  localparam int unsigned LOAD_WINDOW = 1024;
  localparam int unsigned LOAD_QUEUE = 4;
  localparam int unsigned FILL_LIMIT = 40000;
  localparam int unsigned FILL_QUIET = 1500;
  localparam int unsigned ANSWER_QUIET = 300;
  localparam int unsigned ANSWER_LIMIT = 20000;
  localparam int unsigned WRITE_QUIET = 300;
  localparam int unsigned WRITES_OFFERED = 128;
  localparam int unsigned OTHER_READS = 64;
  localparam int unsigned OTHER_EVENT_DELAY = 8;
  localparam int unsigned CAPACITY_HDR = 64;
  localparam int unsigned CAPACITY_DATA = 1024;
  localparam longint unsigned SPLIT_BASE = 'h10000;
  localparam longint unsigned SHORT_BASE = 'h40000;
  localparam longint unsigned WRITE_BASE = 'h80000;
  localparam longint unsigned OTHER_BASE = 'hC0000;

  bit other_event;
  int unsigned split_pool_cells;
  int unsigned split_read_count;
  int unsigned other_delay;
  int unsigned writes_offered;
  int short_requesters[$];
  bit split_head[longint unsigned];
  bit loading;
  bit other_contained;

  function new(bit other_event = 1'b0);
    super.new();
    this.other_event = other_event;
    track_memory = 1'b0;
    watchdog_cycles = 250000;
    split_pool_cells = SPLIT_POOL_CELLS;
    split_read_count = SPLIT_READS_MAX;
    other_delay = OTHER_EVENT_DELAY;
    writes_offered = WRITES_OFFERED;
    void'($value$plusargs("WRITES=%d", writes_offered));
    void'($value$plusargs("OTHER_DELAY=%d", other_delay));
    void'($value$plusargs("SPLIT_POOL=%d", split_pool_cells));
    void'($value$plusargs("SPLIT_READS=%d", split_read_count));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X && p != SPLIT_REQUESTER && !(other_event && p == WRITE_TARGET)) begin
        short_requesters.push_back(p);
      end
    end
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[X].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(X, cfg);
    allow_4k_reads(SPLIT_REQUESTER);
    env.host[X].set_latency(HOLD_LATENCY, HOLD_LATENCY);
    env.host[X].cpl_piece_max = PIECE_BYTES;
    env.host[X].split_percent = 100;
    env.host[X].cpl_interleave_window = LOAD_WINDOW;
    env.host[X].cpl_queue_limit = LOAD_QUEUE;
    env.controller[WRITE_TARGET].tx_hdr_capacity[CLS_P] = 0;
    env.controller[WRITE_TARGET].tx_data_capacity[CLS_P] = 0;
    if (other_event) begin
      env.controller[WRITE_TARGET].tx_hdr_capacity[CLS_CPL] = 0;
      env.controller[WRITE_TARGET].tx_data_capacity[CLS_CPL] = 0;
    end
  endfunction

  function bit answer_waiting();
    foreach (env.host[X].jobs[i]) begin
      if (env.host[X].jobs[i].ready_cycle <= env.cycle) begin
        return 1'b1;
      end
    end
    return env.controller[X].pending_count() != 0;
  endfunction

  // first sub-requests held, later ones answered after LATER_LATENCY
  task automatic split_reads();
    kntb_read entry;
    longint unsigned offset;
    longint unsigned addr;
    int destination;
    for (int n = 0; n < split_read_count; n++) begin
      offset = env.bar2_offset(X, SPLIT_BASE + n * READ_BYTES);
      translate(SPLIT_REQUESTER, BAR_2, offset, destination, addr);
      split_head[addr] = 1'b1;
      for (int k = 1; k < READ_BYTES / SUB_BYTES; k++) begin
        env.host[X].latency_for_addr[addr+k*SUB_BYTES] = LATER_LATENCY;
      end
      tracked_read(SPLIT_REQUESTER, BAR_2, offset, READ_BYTES, entry);
    end
  endtask

  task automatic short_reads(int source);
    kntb_read entry;
    int n;
    n = 0;
    while (loading) begin
      throttle(source, 8);
      if (!loading) begin
        break;
      end
      if (!env.host[source].tag_available()) begin
        wait_cycles(1);
        continue;
      end
      tracked_read(source, BAR_2, env.bar2_offset(X, SHORT_BASE + SHORT_BYTES * n), SHORT_BYTES, entry);
      n++;
    end
  endtask

  // waits until the tracker count stops rising or reaches want
  task automatic fill_tracker(int unsigned want, output int unsigned most);
    logic [31:0] count;
    logic [1:0] resp;
    longint start;
    longint quiet_from;
    start = env.cycle;
    quiet_from = env.cycle;
    most = 0;
    while (env.cycle - start < FILL_LIMIT && env.cycle - quiet_from < FILL_QUIET) begin
      env.mgmt.trk_count(X, count, resp);
      if (count[TRK_ALLOCATED_LSB+:9] > most) begin
        most = count[TRK_ALLOCATED_LSB+:9];
        quiet_from = env.cycle;
      end
      if (most >= want) begin
        break;
      end
    end
  endtask

  task automatic wait_answers(string what);
    longint start;
    longint quiet_from;
    start = env.cycle;
    quiet_from = env.cycle;
    while (env.cycle - start < ANSWER_LIMIT && env.cycle - quiet_from < ANSWER_QUIET) begin
      wait_cycles(1);
      if (answer_waiting()) begin
        quiet_from = env.cycle;
      end
    end
    if (answer_waiting()) begin
      kntb_error($sformatf("%s: host %0d still answering after %0d cycles", what, X, ANSWER_LIMIT));
    end
  endtask

  // tlps of host x that the bridge takes until it stops granting credits
  task automatic wait_taken(output int unsigned taken);
    longint quiet_from;
    int unsigned start_count;
    int unsigned count;
    start_count = env.rx_monitor[X].tlp_count;
    count = start_count;
    quiet_from = env.cycle;
    while (env.cycle - quiet_from < WRITE_QUIET) begin
      wait_cycles(1);
      if (env.rx_monitor[X].tlp_count != count) begin
        count = env.rx_monitor[X].tlp_count;
        quiet_from = env.cycle;
      end
    end
    taken = count - start_count;
  endtask

  // when the answers toward the port came, in steps of 256 cycles from the event
  function string answer_times(int port, longint event_cycle);
    int unsigned steps[8];
    longint first;
    string text;
    first = -1;
    foreach (toward[port][i]) begin
      if (!toward[port][i].done || toward[port][i].done_cycle <= event_cycle) begin
        continue;
      end
      if (first < 0 || toward[port][i].done_cycle - event_cycle < first) begin
        first = toward[port][i].done_cycle - event_cycle;
      end
      steps[((toward[port][i].done_cycle - event_cycle) / 256 > 7) ? 7 : (toward[port][i].done_cycle - event_cycle) / 256]++;
    end
    text = $sformatf("first answer %0d cycles after the event, answers per 256 cycles", first);
    foreach (steps[i]) begin
      text = {text, $sformatf(" %0d", steps[i])};
    end
    return text;
  endfunction

  virtual task body();
    byte unsigned data[$];
    kntb_read entry;
    logic [31:0] count;
    logic [1:0] resp;
    longint unsigned addr;
    int unsigned split_entries;
    int unsigned most;
    int unsigned answered_before;
    int unsigned later_pieces;
    int unsigned writes;
    int unsigned write_bytes;
    int unsigned completions;
    int unsigned flr_before;
    int unsigned other_flr_before;
    int destination;
    longint worst;
    string what;

    what = other_event ? $sformatf("link down of port %0d and of port %0d during its purge", X, WRITE_TARGET) :
        $sformatf("link down of port %0d", X);
    env.program_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.stall_threshold(p, STALL_NEVER);
    end
    env.mgmt.split_pool(X, split_pool_cells);
    wait_credits();

    // split reads of host 0 take the first entries and the whole split-read pool
    answered_before = env.rx_monitor[X].tlp_count;
    split_reads();
    fill_tracker(TRACKER_ENTRIES, split_entries);
    wait_answers(what);
    later_pieces = env.rx_monitor[X].tlp_count - answered_before;

    // short reads of the other peers fill the rest of the tracker
    loading = 1'b1;
    foreach (short_requesters[i]) begin
      fork
        automatic int source = short_requesters[i];
        short_reads(source);
      join_none
    end
    fill_tracker(TRACKER_ENTRIES, most);
    loading = 1'b0;
    wait_cycles(FILL_QUIET);
    env.mgmt.trk_count(X, count, resp);
    $display("%s", {$sformatf("walk release load: %s, %0d entries of tracker %0d taken by %0d split reads of host %0d ",
                              what, split_entries, X, split_read_count, SPLIT_REQUESTER),
                    $sformatf("with %0d later pieces held, %0d entries allocated in all (at most %0d)", later_pieces,
                              count[TRK_ALLOCATED_LSB+:9], most)});
    if (later_pieces == 0) begin
      kntb_error($sformatf("%s: host %0d answered no later sub-request, so no completion is held", what, X));
    end

    // completions of host x toward a peer that gives no completion credits, on the credits host x still holds
    completions = 0;
    if (other_event) begin
      env.controller[WRITE_TARGET].withhold[CLS_CPL] = 1'b1;
      env.host[X].cpl_piece_max = 0;
      for (int n = 0; n < OTHER_READS; n++) begin
        translate(WRITE_TARGET, BAR_2, env.bar2_offset(X, OTHER_BASE + n * SUB_BYTES), destination, addr);
        env.host[X].latency_for_addr[addr] = ANSWER_LATENCY;
        read(WRITE_TARGET, BAR_2, env.bar2_offset(X, OTHER_BASE + n * SUB_BYTES), SUB_BYTES, entry);
        entry.status_free = 1'b1;
      end
      wait_taken(completions);
      env.host[X].cpl_piece_max = PIECE_BYTES;
      $display("walk release load: %0d completions of host %0d toward host %0d queued in buffer %0d", completions, X,
               WRITE_TARGET, X);
    end

    // posted writes of host x toward a peer that gives no posted credits, as many as buffer x takes
    env.controller[WRITE_TARGET].withhold[CLS_P] = 1'b1;
    write_bytes = max_payload_bytes(env.controller[X].cfg.max_payload);
    for (int n = 0; n < writes_offered; n++) begin
      random_bytes(write_bytes, data);
      void'(env.host[X].write(BAR_2, env.bar2_offset(WRITE_TARGET, WRITE_BASE + n * write_bytes), data));
    end
    wait_taken(writes);
    $display("walk release load: buffer %0d holds %0d posted writes of %0d bytes toward host %0d (%0d cells)", X,
             writes, write_bytes, WRITE_TARGET, writes * write_bytes / 64);
    if (writes == 0 && writes_offered != 0) begin
      kntb_error($sformatf("%s: buffer %0d took no posted write of host %0d", what, X, X));
    end

    // the link down, and in the variant the second port's a little later
    flr_before = env.controller[X].flr_done_count;
    other_flr_before = env.controller[WRITE_TARGET].flr_done_count;
    if (other_event) begin
      fork
        begin
          wait_cycles(other_delay);
          contain(WRITE_TARGET, EVENT_LINK_DOWN);
          other_contained = 1'b1;
        end
      join_none
    end
    contain(X, EVENT_LINK_DOWN);

    // both ports are polled from here on, so that the purge done of the second is not seen late
    if (other_event) begin
      while (!other_contained) begin
        wait_cycles(1);
      end
      wait_purges((NUM_PORTS'(1) << X) | (NUM_PORTS'(1) << WRITE_TARGET), MEASURE_LIMIT);
    end
    measure_containment(X, EVENT_LINK_DOWN, flr_before, what);
    worst = figure[X];
    $display("walk release answers: port %0d, %s", X, answer_times(X, event_at[X]));
    if (other_event) begin
      measure_containment(WRITE_TARGET, EVENT_LINK_DOWN, other_flr_before, {what, ", second port"});
      if (figure[WRITE_TARGET] > worst) begin
        worst = figure[WRITE_TARGET];
      end
    end
    $display("worst containment figure %0d cycles (limit %0d), %s, %0d writes and %0d completions in buffer %0d",
             worst, CONTAINMENT_CYCLES, what, writes, completions, X);

    env.mgmt.trk_count(X, count, resp);
    if (resp != kntb_mgmt::RESP_OKAY || count[TRK_ALLOCATED_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: TRK_COUNT of port %0d is %h (response %0d) after its purge done, expected 0 entries",
                           what, X, count, resp));
    end
    expect_fenced(X, what);

    // host 2 gives its usual credits again, at once or at its release
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (c != CLS_NP && env.controller[WRITE_TARGET].tx_hdr_capacity[c] == 0) begin
        env.controller[WRITE_TARGET].tx_hdr_capacity[c] = CAPACITY_HDR;
        env.controller[WRITE_TARGET].tx_data_capacity[c] = CAPACITY_DATA;
        if (!env.host[WRITE_TARGET].contained) begin
          env.controller[WRITE_TARGET].return_hdr[c] += CAPACITY_HDR;
          env.controller[WRITE_TARGET].return_data[c] += CAPACITY_DATA;
        end
      end
      env.controller[WRITE_TARGET].withhold[c] = 1'b0;
    end
    wait_hosts_idle();
    skip_memory = '{default: 1'b1};
  endtask
endclass

class kntb_test_contain_walk_release_other extends kntb_test_contain_walk_release;
  function new();
    super.new(1'b1);
  endfunction
endclass
