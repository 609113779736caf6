// host x answers two reads of d while d withholds its completion credits, the second behind posted writes of x.
// x is fenced and released, then fenced again. The second release must be held until both completions have
// left, and a read answered after it must leave as data
class kntb_test_contain_release_held extends kntb_test_contain_mark_two_releases;
  localparam int unsigned STATUS_POLLS = 400;

  task automatic check_status(logic [31:0] status, logic fenced, logic held, string what);
    if (status[kntb_mgmt::CONTAIN_FENCED_BIT] !== fenced ||
        status[kntb_mgmt::CONTAIN_RELEASE_HELD_BIT] !== held) begin
      kntb_error($sformatf("%s: CONTAIN_STATUS of port %0d is %h, expected fenced %0b and release held %0b", what,
                           TARGET, status, fenced, held));
    end
  endtask

  virtual task body();
    kntb_read clean;
    kntb_read marked;
    kntb_read fresh;
    byte unsigned data[$];
    longint unsigned answered_before;
    longint seen;
    logic [31:0] status;
    int unsigned polls;
    string what;

    what = "release held for completions of the previous epoch";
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
    marked.expect_status = CPL_CA;

    // the first release starts a new epoch at once
    fence_and_release(EVENT_FLR, what);
    clean.status_free = 1'b0;
    clean.expect_status = CPL_SC;
    marked.status_free = 1'b0;
    marked.expect_status = CPL_CA;
    env.mgmt.contain_status(TARGET, status);
    check_status(status, 1'b0, 1'b0, {what, ", first release"});

    // the second release waits for both completions of the first epoch
    contain(TARGET, EVENT_LINK_DOWN);
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    env.controller[TARGET].link_up = 1'b1;
    wait_cycles(2);
    env.controller[TARGET].credits_void = 1'b0;
    env.mgmt.contain_release(TARGET);
    wait_cycles(HOLD_AFTER_RELEASE);
    env.mgmt.contain_status(TARGET, status);
    check_status(status, 1'b1, 1'b1, {what, ", second release"});
    if (clean.done || marked.done) begin
      kntb_error($sformatf("%s: a read ended while its completion credits were withheld", what));
    end

    // the completions leave, and the held release follows them
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].return_hdr[CLS_CPL] += 64;
    env.controller[REQUESTER].return_data[CLS_CPL] += 1024;
    polls = 0;
    do begin
      env.mgmt.contain_status(TARGET, status);
      polls++;
    end while (status[kntb_mgmt::CONTAIN_FENCED_BIT] === 1'b1 && polls < STATUS_POLLS);
    check_status(status, 1'b0, 1'b0, {what, ", after the old completions left"});
    env.model.port_release(TARGET);
    env.host[TARGET].contained = 1'b0;
    unavailable[TARGET] = 1'b0;
    wait_read(clean, CONTAINMENT_CYCLES);
    expect_read(clean, CPL_SC, {what, ", read answered before the posted writes"});
    wait_read(marked, CONTAINMENT_CYCLES);
    expect_read(marked, CPL_CA, {what, ", read answered behind the purged writes"});

    // a read answered after the held release
    answered_before = env.host[TARGET].reads_answered;
    fill_read('h6000, fresh);
    wait_answered(answered_before, what);
    wait_read(fresh, CONTAINMENT_CYCLES);
    expect_read(fresh, CPL_SC, {what, ", read answered after the held release"});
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
