// tracker 3 holds short reads of the three peers at its first entries and 512-byte reads split at 128 bytes after
// them, whose later sub-requests host 3 has answered in 64-byte pieces that wait held. Host 3 then withholds every
// credit while the peers write to it and is blocked at a low stall threshold. Once the block is seen it answers the
// first sub-requests, so completions finish heads whose successors hold completions while the block walk is still
// on the short reads, and it goes link down while that walk is open. The purge of port 3 must end within the
// containment limit of the link down
class kntb_test_contain_block_then_fence extends kntb_test_block_base;
  localparam int X = 3;
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned STALL_THRESHOLD = 64;
  localparam int unsigned SPLIT_POOL_MAX = 172;
  localparam int unsigned SHORT_READS = 48;
  localparam int unsigned SHORT_BYTES = 32;
  localparam int unsigned SPLIT_READS = 28;
  localparam int unsigned READ_BYTES = 512;
  localparam int unsigned SUB_BYTES = 128;
  localparam int unsigned PIECE_BYTES = 64;
  localparam int unsigned HOLD_LATENCY = 1000000;
  localparam int unsigned LATER_LATENCY = 200;
  localparam int unsigned LOAD_WINDOW = 1024;
  localparam int unsigned LOAD_QUEUE = 4;
  localparam int unsigned FILL_LIMIT = 40000;
  localparam int unsigned FILL_QUIET = 1500;
  localparam int unsigned ANSWER_QUIET = 300;
  localparam int unsigned ANSWER_LIMIT = 20000;
  // the block purge pulses 17 cycles after the status shows the block, so the first answers reach the tracker
  // just after its walk has opened
  localparam int unsigned HEAD_DELAY = 20;
  localparam int unsigned HEAD_SPACING = 1;
  localparam int unsigned EVENT_DELAY = 50;
  localparam longint unsigned SHORT_BASE = 'h0;
  localparam longint unsigned SPLIT_BASE = 'h20000;

  bit split_head[longint unsigned];
  int unsigned event_delay;
  int unsigned head_spacing;

  function new();
    super.new();
    watchdog_cycles = 250000;
    event_delay = EVENT_DELAY;
    head_spacing = HEAD_SPACING;
    void'($value$plusargs("EVENT_DELAY=%d", event_delay));
    void'($value$plusargs("HEAD_SPACING=%d", head_spacing));
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[X].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(X, cfg);
    env.host[X].set_latency(HOLD_LATENCY, HOLD_LATENCY);
    env.host[X].cpl_piece_max = PIECE_BYTES;
    env.host[X].split_percent = 100;
    env.host[X].cpl_interleave_window = LOAD_WINDOW;
    env.host[X].cpl_queue_limit = LOAD_QUEUE;
  endfunction

  function bit answer_waiting();
    foreach (env.host[X].jobs[i]) begin
      if (env.host[X].jobs[i].ready_cycle <= env.cycle) begin
        return 1'b1;
      end
    end
    return env.controller[X].pending_count() != 0;
  endfunction

  task automatic short_reads(int source);
    kntb_read entry;
    for (int n = 0; n < SHORT_READS; n++) begin
      throttle(source, 8);
      tracked_read(source, BAR_2, env.bar2_offset(X, SHORT_BASE + SHORT_BYTES * n), SHORT_BYTES, entry);
    end
  endtask

  task automatic split_reads(int source, int unsigned count);
    kntb_read entry;
    longint unsigned offset;
    longint unsigned addr;
    int destination;
    for (int n = 0; n < count; n++) begin
      offset = env.bar2_offset(X, SPLIT_BASE + n * READ_BYTES);
      translate(source, BAR_2, offset, destination, addr);
      split_head[addr] = 1'b1;
      for (int k = 1; k < READ_BYTES / SUB_BYTES; k++) begin
        env.host[X].latency_for_addr[addr+k*SUB_BYTES] = LATER_LATENCY;
      end
      throttle(source, 8);
      tracked_read(source, BAR_2, offset, READ_BYTES, entry);
    end
  endtask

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

  virtual task body();
    logic [31:0] count;
    logic [1:0] resp;
    longint start;
    longint quiet_from;
    int unsigned short_entries;
    int unsigned most;
    int unsigned received_before;
    int unsigned later_pieces;
    int unsigned heads;
    int unsigned head_pieces;
    int unsigned open_at_event;
    int unsigned flr_before;
    bit blocked;
    string what;

    what = $sformatf("link down of port %0d while its block walk is open", X);
    env.program_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        env.mgmt.stall_threshold(p, STALL_NEVER);
      end
    end
    env.mgmt.split_pool(X, SPLIT_POOL_MAX);
    wait_credits();

    // short reads at the first entries, then the split reads
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          short_reads(source);
        join_none
      end
    end
    fill_tracker((NUM_PORTS - 1) * SHORT_READS, short_entries);
    received_before = env.rx_monitor[X].tlp_count;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        fork
          automatic int source = p;
          automatic int unsigned reads = SPLIT_READS / (NUM_PORTS - 1) + ((p < SPLIT_READS % (NUM_PORTS - 1)) ? 1 : 0);
          split_reads(source, reads);
        join_none
      end
    end
    fill_tracker(TRACKER_ENTRIES, most);

    // later sub-requests answered and held behind the first ones
    start = env.cycle;
    quiet_from = env.cycle;
    while (env.cycle - start < ANSWER_LIMIT && env.cycle - quiet_from < ANSWER_QUIET) begin
      wait_cycles(1);
      if (answer_waiting()) begin
        quiet_from = env.cycle;
      end
    end
    later_pieces = env.rx_monitor[X].tlp_count - received_before;
    env.mgmt.trk_count(X, count, resp);
    $display("%s", {$sformatf("block walk load: %0d short reads in tracker %0d, then %0d entries allocated in all ",
                              short_entries, X, count[TRK_ALLOCATED_LSB+:9]),
                    $sformatf("(at most %0d) with %0d later pieces held for %0d split reads", most, later_pieces,
                              split_head.num())});
    if (later_pieces == 0) begin
      kntb_error($sformatf("%s: host %0d answered no later sub-request, so no completion is held", what, X));
    end

    // host x withholds every credit while the peers write to it
    for (int i = 0; i < toward[X].size(); i++) begin
      toward[X][i].status_free = 1'b1;
    end
    unavailable[X] = 1'b1;
    env.model.port_may_block(X);
    env.mgmt.stall_threshold(X, STALL_THRESHOLD);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].withhold[c] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != X) begin
        start_writing(p, X);
      end
    end
    wait_blocked(X, blocked);
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, X, BLOCK_LIMIT));
      writing = 1'b0;
      return;
    end

    // the first sub-requests answered in order once the block walk has opened
    heads = 0;
    foreach (env.host[X].jobs[i]) begin
      if (split_head.exists(env.host[X].jobs[i].dw_start)) begin
        env.host[X].jobs[i].ready_cycle = blocked_return + HEAD_DELAY + head_spacing * heads;
        heads++;
      end
    end
    received_before = env.rx_monitor[X].tlp_count;
    while (env.cycle < blocked_return + event_delay) begin
      wait_cycles(1);
    end
    head_pieces = env.rx_monitor[X].tlp_count - received_before;
    open_at_event = 0;
    foreach (toward[X][i]) begin
      if (!toward[X][i].done) begin
        open_at_event++;
      end
    end
    $display("%s", {$sformatf("block walk: block seen at cycle %0d, %0d first sub-requests released from cycle %0d, ",
                              blocked_return, heads, blocked_return + HEAD_DELAY),
                    $sformatf("%0d completions taken by the link down at cycle %0d, %0d of %0d reads toward host %0d open",
                              head_pieces, env.cycle + 1, open_at_event, toward[X].size(), X)});
    if (heads == 0 || head_pieces == 0) begin
      kntb_error($sformatf("%s: host %0d returned no first sub-request after the block, so no splice was reached",
                           what, X));
    end

    flr_before = env.controller[X].flr_done_count;
    contain(X, EVENT_LINK_DOWN);
    measure_containment(X, EVENT_LINK_DOWN, flr_before, what);
    $display("worst containment figure %0d cycles after the link down (limit %0d), %s", figure[X], CONTAINMENT_CYCLES,
             what);

    env.mgmt.trk_count(X, count, resp);
    if (resp != kntb_mgmt::RESP_OKAY || count[TRK_ALLOCATED_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: TRK_COUNT of port %0d is %h (response %0d) after its purge done, expected 0 entries",
                           what, X, count, resp));
    end
    expect_fenced(X, what);

    writing = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[X].withhold[c] = 1'b0;
    end
    wait_hosts_idle();
    skip_memory = '{default: 1'b1};
  endtask
endclass
