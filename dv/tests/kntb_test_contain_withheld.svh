// hosts 2 and 3 have short reads outstanding at host 1, which answers only after 6,000 cycles. Host 2 stops returning
// completion credits, holding 16 completion headers, and port 1 then has a link down, hot reset or function-level
// reset. Host 3 returns every credit, so each of its reads must end in one CA within the containment limit of the
// event, whatever host 2 does. Host 2 gets the CAs of its own reads once it returns its credits, or is blocked by its
// stall score at the reset threshold and gets nothing more
class kntb_test_contain_withheld_cas extends kntb_test_block_base;
  localparam int COMPLETER = 1;
  localparam int WITHHOLDER = 2;
  localparam int REQUESTER = 3;
  localparam int unsigned COMPLETER_LATENCY = 6000;
  localparam int unsigned WITHHOLDER_CPL_HEADERS = 16;
  localparam int unsigned MAX_READ_DWS = 8;

  // cycles after reset
  localparam int unsigned WITHHOLDER_READS = 48;
  localparam longint WITHHOLDER_FIRST = 5128;
  localparam longint WITHHOLDER_LAST = 5251;
  localparam int unsigned REQUESTER_READS = 24;
  localparam longint REQUESTER_FIRST = 5428;
  localparam longint REQUESTER_LAST = 5485;
  localparam longint WITHHOLD_AT = 5730;
  localparam longint EVENT_AT = 5778;
  localparam longint RETURN_AT = 11800;
  localparam int unsigned LINK_DOWN_CYCLES = 30;
  // the last status read before the credit return ends this long ahead of it
  localparam int unsigned POLL_MARGIN = 64;

  localparam longint unsigned WITHHOLDER_OFFSET = 'h1000;
  localparam longint unsigned REQUESTER_OFFSET = 'h800;
  localparam longint unsigned READ_STRIDE = 'h40;
  // the answers of host 3 are waited for this long after the limit, only to print where they came
  localparam int unsigned LATE_LIMIT = 20000;

  kntb_port_event_e kind;
  bit reset_threshold;
  kntb_read withheld_reads[$];
  kntb_read requester_reads[$];
  bit blocked;
  bit block_waited;

  function new(kntb_port_event_e kind = EVENT_LINK_DOWN, bit reset_threshold = 1'b0);
    super.new();
    this.kind = kind;
    this.reset_threshold = reset_threshold;
    watchdog_cycles = 150000;
  endfunction

  virtual function void configure();
    env.host[COMPLETER].set_latency(COMPLETER_LATENCY, COMPLETER_LATENCY);
    env.controller[WITHHOLDER].tx_hdr_capacity[CLS_CPL] = WITHHOLDER_CPL_HEADERS;
  endfunction

  task automatic wait_until(longint at, string what);
    if (env.cycle > env.release_cycle + at) begin
      kntb_error($sformatf("%s: the setup ran past cycle %0d after reset (now %0d)", what, at,
                           env.cycle - env.release_cycle));
    end
    while (env.cycle < env.release_cycle + at) begin
      wait_cycles(1);
    end
  endtask

  // reads of 1 to 8 dws spread evenly from cycle first to cycle last after reset
  task automatic send_reads(int source, kntb_bar_e bar, longint unsigned base, int unsigned count, longint first,
                            longint last, ref kntb_read entries[$]);
    kntb_read entry;
    longint unsigned offset;
    for (int n = 0; n < count; n++) begin
      while (env.cycle < env.release_cycle + first + (last - first) * n / (count - 1)) begin
        wait_cycles(1);
      end
      offset = base + READ_STRIDE * n;
      if (bar == BAR_2) begin
        offset = env.bar2_offset(COMPLETER, offset);
      end else begin
        offset = env.bar4_offset(env.bar4_segment_to(source, COMPLETER, 0), offset);
      end
      tracked_read(source, bar, offset, 4 * $urandom_range(MAX_READ_DWS, 1), entry);
      entries.push_back(entry);
    end
  endtask

  // a read of host 2 that got no completion is forgotten by its host, as the block dropped its answer
  function void forget_read(kntb_read entry);
    env.host[WITHHOLDER].outstanding.delete(entry.tag);
    env.host[WITHHOLDER].free_tags.push_back(entry.tag);
  endfunction

  function int unsigned count_done(kntb_read entries[$], longint by_cycle);
    int unsigned count;
    count = 0;
    foreach (entries[i]) begin
      if (entries[i].done && entries[i].done_cycle <= by_cycle) begin
        count++;
      end
    end
    return count;
  endfunction

  // each read ended in exactly one CA; returns the last end counted from the reference cycle
  function longint check_cas(kntb_read entries[$], int host, longint reference, string what);
    longint last;
    last = 0;
    foreach (entries[i]) begin
      if (!entries[i].done) begin
        continue;
      end
      if (entries[i].status != CPL_CA || entries[i].completions != 1) begin
        kntb_error($sformatf("%s: read of host %0d (%0d bytes at %h, tag %0d) ended with %s after %0d completions",
                             what, host, entries[i].size, entries[i].addr, entries[i].tag, entries[i].status.name(),
                             entries[i].completions));
      end
      if (entries[i].done_cycle - reference > last) begin
        last = entries[i].done_cycle - reference;
      end
    end
    return last;
  endfunction

  virtual function string describe();
    return $sformatf("%s of port %0d while host %0d withholds completion credits", kind.name(), COMPLETER,
                     WITHHOLDER);
  endfunction

  virtual task send_all_reads(string what);
    wait_until(WITHHOLDER_FIRST, what);
    send_reads(WITHHOLDER, BAR_2, WITHHOLDER_OFFSET, WITHHOLDER_READS, WITHHOLDER_FIRST, WITHHOLDER_LAST,
               withheld_reads);
    wait_until(REQUESTER_FIRST, what);
    send_reads(REQUESTER, BAR_4, REQUESTER_OFFSET, REQUESTER_READS, REQUESTER_FIRST, REQUESTER_LAST,
               requester_reads);
  endtask

  virtual task withhold_credits();
    env.controller[WITHHOLDER].withhold[CLS_CPL] = 1'b1;
  endtask

  virtual task return_credits();
    env.controller[WITHHOLDER].withhold[CLS_CPL] = 1'b0;
  endtask

  virtual task body();
    string what;
    longint event_cycle;
    longint return_cycle;
    longint deadline;
    longint requester_last;
    longint withheld_last;
    int unsigned requester_in_time;
    int unsigned withheld_before;
    int unsigned withheld_after;
    int unsigned dropped;

    what = describe();
    if (reset_threshold) begin
      what = {what, " at the reset stall threshold"};
    end
    env.program_default();
    if (!reset_threshold) begin
      env.mgmt.stall_threshold(WITHHOLDER, STALL_NEVER);
    end
    wait_credits();
    if (reset_threshold) begin
      env.model.port_may_block(WITHHOLDER);
      skip_memory[WITHHOLDER] = 1'b1;
    end

    // short reads of hosts 2 and 3 toward host 1
    send_all_reads(what);

    // host 2 keeps its completion credits, then port 1 resets
    wait_until(WITHHOLD_AT, what);
    withhold_credits();
    block_waited = 1'b0;
    if (reset_threshold) begin
      fork
        begin
          wait_blocked(WITHHOLDER, blocked);
          block_waited = 1'b1;
        end
      join_none
    end
    wait_until(EVENT_AT, what);
    event_cycle = env.cycle;
    contain(COMPLETER, kind);
    foreach (toward[COMPLETER][i]) begin
      toward[COMPLETER][i].status_free = 1'b0;
      toward[COMPLETER][i].expect_status = CPL_CA;
    end
    if (kind == EVENT_LINK_DOWN) begin
      while (env.cycle < event_cycle + LINK_DOWN_CYCLES) begin
        wait_cycles(1);
      end
      env.controller[COMPLETER].link_up = 1'b1;
    end

    // host 3 is answered within the limit, whatever host 2 does
    deadline = event_cycle + CONTAINMENT_CYCLES;
    fork
      wait_purges(NUM_PORTS'(1) << COMPLETER, env.release_cycle + RETURN_AT - POLL_MARGIN - env.cycle);
      begin
        while (env.cycle <= deadline) begin
          wait_cycles(1);
        end
        requester_in_time = count_done(requester_reads, deadline);
        withheld_before = count_done(withheld_reads, deadline);
      end
    join

    // host 2 returns its credits, or is released from its block
    wait_until(RETURN_AT, what);
    return_cycle = env.cycle;
    if (reset_threshold) begin
      while (!block_waited) begin
        wait_cycles(1);
      end
      if (!blocked) begin
        kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, WITHHOLDER, BLOCK_LIMIT));
      end
      release_block(WITHHOLDER, what);
    end else begin
      return_credits();
    end
    fork
      if (purge_at[COMPLETER] < 0) begin
        wait_purges(NUM_PORTS'(1) << COMPLETER, CONTAINMENT_CYCLES + LATE_LIMIT);
      end
      foreach (requester_reads[i]) begin
        wait_read(requester_reads[i], LATE_LIMIT);
      end
    join
    if (!reset_threshold) begin
      foreach (withheld_reads[i]) begin
        wait_read(withheld_reads[i], CONTAINMENT_CYCLES);
      end
    end
    wait_cycles(200);

    // figures and checks
    requester_last = check_cas(requester_reads, REQUESTER, event_cycle, what);
    withheld_last = check_cas(withheld_reads, WITHHOLDER, event_cycle, what);
    withheld_after = 0;
    dropped = 0;
    foreach (withheld_reads[i]) begin
      if (!withheld_reads[i].done) begin
        dropped++;
        forget_read(withheld_reads[i]);
      end else if (withheld_reads[i].done_cycle > return_cycle) begin
        withheld_after++;
      end
    end
    $display("%s", {$sformatf("%s at cycle %0d: host %0d got %0d of its %0d CAs within %0d cycles, ", what,
                              event_cycle - env.release_cycle, REQUESTER, requester_in_time, REQUESTER_READS,
                              CONTAINMENT_CYCLES),
                    $sformatf("the last %0d cycles after the event, host %0d got %0d of %0d CAs before the limit ",
                              requester_last, WITHHOLDER, withheld_before, WITHHOLDER_READS),
                    $sformatf("and %0d after its credits came back at cycle %0d, the last %0d cycles after that, ",
                              withheld_after, return_cycle - env.release_cycle,
                              (withheld_after == 0) ? 0 : withheld_last - (return_cycle - event_cycle)),
                    $sformatf("%0d reads of host %0d got none, ", dropped, WITHHOLDER),
                    (purge_at[COMPLETER] < 0) ? "purge done not seen" :
                    $sformatf("purge done %0d cycles after the event", purge_at[COMPLETER] - event_cycle)});
    $display("worst containment figure of host %0d: %0d cycles after the event (limit %0d)", REQUESTER,
             requester_last, CONTAINMENT_CYCLES);
    if (requester_in_time != REQUESTER_READS) begin
      kntb_error($sformatf("%s: %0d of host %0d's %0d reads toward host %0d not ended within %0d cycles of the event",
                           what, REQUESTER_READS - requester_in_time, REQUESTER, REQUESTER_READS, COMPLETER,
                           CONTAINMENT_CYCLES));
    end
    if (!reset_threshold && dropped != 0) begin
      kntb_error($sformatf("%s: %0d reads of host %0d not ended %0d cycles after it returned its credits", what,
                           dropped, WITHHOLDER, CONTAINMENT_CYCLES));
    end
    if (!reset_threshold && withheld_last > return_cycle - event_cycle + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: host %0d's last CA came %0d cycles after it returned its credits, above %0d", what,
                           WITHHOLDER, withheld_last - (return_cycle - event_cycle), CONTAINMENT_CYCLES));
    end
    if (purge_at[COMPLETER] < 0 || purge_at[COMPLETER] > return_cycle + CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: PURGE_DONE of port %0d not seen within %0d cycles of the last credit return", what,
                           COMPLETER, CONTAINMENT_CYCLES));
    end

    readmit(COMPLETER);
    wait_hosts_idle();
  endtask
endclass

class kntb_test_contain_withheld_cas_hot extends kntb_test_contain_withheld_cas;
  function new();
    super.new(EVENT_HOT_RESET);
  endfunction
endclass

class kntb_test_contain_withheld_cas_flr extends kntb_test_contain_withheld_cas;
  function new();
    super.new(EVENT_FLR);
  endfunction
endclass

class kntb_test_contain_withheld_cas_threshold extends kntb_test_contain_withheld_cas;
  function new();
    super.new(EVENT_LINK_DOWN, 1'b1);
  endfunction
endclass
