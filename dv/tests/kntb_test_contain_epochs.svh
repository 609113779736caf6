// host x answers two reads of d while d withholds its completion credits: the first before x sends posted writes
// toward d, the second behind them. x is fenced and released, and fenced again. Its second release must wait while
// the completions from before the first release are queued, and take effect once d's credits let them leave. The
// first read must end as data, the second as one CA, and a third read answered after the release as data
class kntb_test_contain_mark_two_releases extends kntb_test_contain_mark_base;
  localparam int unsigned READ_BYTES = 64;
  localparam int unsigned ANSWER_CYCLES = 400;
  localparam int unsigned HOLD_AFTER_RELEASE = 200;
  localparam int unsigned ARRIVAL_LIMIT = 5000;
  localparam int unsigned FENCED_BIT = 0;
  localparam int unsigned RELEASE_HELD_BIT = 3;
  localparam int unsigned HELD_RELEASE_LIMIT = 400;
  // cycles from the last waiting completion leaving its queue to the held release taking effect
  localparam int unsigned HELD_RELEASE_CYCLES = 16;

  virtual function void configure();
    super.configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_CPL] = 0;
    env.controller[REQUESTER].tx_data_capacity[CLS_CPL] = 0;
  endfunction

  task automatic fence(kntb_port_event_e kind, string what);
    longint seen;
    contain(TARGET, kind);
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
  endtask

  // a release with no completions of an earlier epoch waiting takes effect at the write
  task automatic fence_and_release(kntb_port_event_e kind, string what);
    logic [31:0] status;
    fence(kind, what);
    readmit(TARGET);
    env.mgmt.contain_status(TARGET, status);
    if (status[FENCED_BIT] !== 1'b0 || status[RELEASE_HELD_BIT] !== 1'b0) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS of port %0d reads %h after a release that nothing holds", what, TARGET,
                           status));
    end
  endtask

  // the release write, which the bridge holds while completions of an earlier epoch wait
  task automatic write_release();
    env.controller[TARGET].link_up = 1'b1;
    wait_cycles(2);
    env.controller[TARGET].readmit_rx();
    env.mgmt.contain_release(TARGET);
  endtask

  // the release has taken effect once FENCED is clear, and the models follow it then
  task automatic wait_released(int unsigned limit, string what);
    logic [31:0] status;
    longint start;
    start = env.cycle;
    do begin
      env.mgmt.contain_status(TARGET, status);
    end while (status[FENCED_BIT] === 1'b1 && env.cycle - start < limit);
    if (status[FENCED_BIT] !== 1'b0 || status[RELEASE_HELD_BIT] !== 1'b0) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS of port %0d reads %h %0d cycles after the held release could leave",
                           what, TARGET, status, limit));
    end
    env.model.port_release(TARGET);
    env.host[TARGET].contained = 1'b0;
    unavailable[TARGET] = 1'b0;
  endtask

  // a read of d whose data is x's fill
  task automatic fill_read(longint unsigned offset, output kntb_read entry);
    byte unsigned expected[$];
    int destination;
    longint unsigned addr;
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, offset), destination, addr);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, offset), READ_BYTES, entry);
    fill_bytes(TARGET, addr, READ_BYTES, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  task automatic wait_answered(longint unsigned count_before, string what);
    int unsigned waited;
    waited = 0;
    while (env.host[TARGET].reads_answered == count_before && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    while (env.controller[TARGET].pending_count() != 0 && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[TARGET].reads_answered == count_before) begin
      kntb_error($sformatf("%s: host %0d did not answer", what, TARGET));
    end
  endtask

  virtual task body();
    kntb_read clean;
    kntb_read marked;
    kntb_read fresh;
    byte unsigned data[$];
    logic [31:0] status;
    longint unsigned answered_before;
    longint last_left;
    string what;

    what = "completions queued across two releases of their completer";
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();

    // answered before x's posted writes, then one answered behind them
    answered_before = env.host[TARGET].reads_answered;
    fill_read('h4000, clean);
    wait_answered(answered_before, what);
    wait_cycles(50);
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    wait_cycles(200);
    answered_before = env.host[TARGET].reads_answered;
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h5000), READ_BYTES, marked);
    wait_answered(answered_before, what);
    wait_cycles(ANSWER_CYCLES);
    if (clean.done || marked.done) begin
      kntb_error($sformatf("%s: a read ended while its completion credits were withheld", what));
    end
    marked.expect_status = CPL_CA;

    fence_and_release(EVENT_FLR, what);
    wait_cycles(HOLD_AFTER_RELEASE);
    clean.status_free = 1'b0;
    clean.expect_status = CPL_SC;
    marked.status_free = 1'b0;
    marked.expect_status = CPL_CA;

    // the second release waits for the completions queued before the first
    fence(EVENT_LINK_DOWN, what);
    clean.status_free = 1'b0;
    marked.status_free = 1'b0;
    write_release();
    wait_cycles(HOLD_AFTER_RELEASE);
    env.mgmt.contain_status(TARGET, status);
    $display("%s: CONTAIN_STATUS of port %0d reads %h while completions from before the first release wait", what,
             TARGET, status);
    if (status[FENCED_BIT] !== 1'b1 || status[RELEASE_HELD_BIT] !== 1'b1) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS reads %h, the release must be held with FENCED and RELEASE_HELD set",
                           what, status));
    end
    if (clean.done || marked.done) begin
      kntb_error($sformatf("%s: a read ended while its completion credits were withheld", what));
    end
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].return_hdr[CLS_CPL] += 64;
    env.controller[REQUESTER].return_data[CLS_CPL] += 1024;
    wait_read(clean, CONTAINMENT_CYCLES);
    wait_read(marked, CONTAINMENT_CYCLES);

    // The requester has received both completions, so they left their queue no later than that cycle, and a
    // status read issued 16 cycles later must find the release taken. This bounds the release from the arrival
    // at the requester, which is looser than the bound from the queue by the egress pipeline.
    last_left = (clean.done_cycle > marked.done_cycle) ? clean.done_cycle : marked.done_cycle;
    while (env.cycle < last_left + HELD_RELEASE_CYCLES) begin
      wait_cycles(1);
    end
    env.mgmt.contain_status(TARGET, status);
    $display("%s: CONTAIN_STATUS of port %0d reads %h %0d cycles after the last old completion reached port %0d",
             what, TARGET, status, env.cycle - last_left, REQUESTER);
    if (status[FENCED_BIT] !== 1'b0 || status[RELEASE_HELD_BIT] !== 1'b0) begin
      kntb_error($sformatf("%s: the held release had not taken effect %0d cycles after the last old completion left",
                           what, HELD_RELEASE_CYCLES));
    end
    wait_released(HELD_RELEASE_LIMIT, what);

    // a read answered after the second release
    answered_before = env.host[TARGET].reads_answered;
    fill_read('h6000, fresh);
    wait_answered(answered_before, what);
    wait_read(clean, CONTAINMENT_CYCLES);
    expect_read(clean, CPL_SC, {what, ", read answered before the posted writes"});
    wait_read(marked, CONTAINMENT_CYCLES);
    expect_read(marked, CPL_CA, {what, ", read answered behind the purged writes"});
    wait_read(fresh, CONTAINMENT_CYCLES);
    expect_read(fresh, CPL_SC, {what, ", read answered after the second release"});
    wait_cycles(ANSWER_CYCLES);
    $display("%s: %0d, %0d and %0d completions, %0d, %0d and %0d bytes", what, clean.completions, marked.completions,
             fresh.completions, clean.data.size(), marked.data.size(), fresh.data.size());
    if (clean.data.size() != READ_BYTES || marked.completions != 1 || marked.data.size() != 0 ||
        fresh.data.size() != READ_BYTES) begin
      kntb_error($sformatf("%s: %0d, %0d and %0d bytes delivered, %0d, 0 and %0d expected", what, clean.data.size(),
                           marked.data.size(), fresh.data.size(), READ_BYTES, READ_BYTES));
    end
  endtask
endclass
