// completions that the target queued behind posted writes of its own, which its reset then purges
class kntb_test_contain_mark_base extends kntb_test_containment;
  localparam int REQUESTER = 0;
  localparam int TARGET = 3;
  localparam int unsigned WRITES = 8;
  localparam int unsigned STALL_NEVER = 'hFFFF;

  function new();
    super.new();
    watchdog_cycles = 60000;
  endfunction

  virtual function void configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_P] = 4;
    env.host[TARGET].set_latency(20, 20);
  endfunction

  // posted writes of the target toward the requester, held by the requester's posted credits
  task automatic hold_target_writes();
    byte unsigned data[$];
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    wait_cycles(200);
    skip_memory[REQUESTER] = 1'b1;
  endtask

  function void expect_held(kntb_read entry, string what);
    if (entry.done) begin
      kntb_error($sformatf("%s: the read completed ahead of the posted writes it was queued behind", what));
    end
    entry.expect_status = CPL_CA;
  endfunction
endclass

// two reads of one host with the same tag under two requester IDs, both answered in interleaved pieces behind
// purged writes: each must get its own completer abort
class kntb_test_contain_mark_same_tag extends kntb_test_contain_mark_base;
  localparam int unsigned READ_BYTES = 512;

  virtual function void configure();
    super.configure();
    env.host[TARGET].cpl_piece_max = 64;
    env.host[TARGET].cpl_interleave_window = 16;
  endfunction

  virtual task body();
    kntb_read first;
    kntb_read second;
    kntb_tlp request;
    longint event_cycle;
    string what;

    what = "two marked reads with one tag";
    hold_target_writes();
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), READ_BYTES, first);
    request = new();
    request.hdr = kntb_host::request_header(TLP_MRD, bar_base(BAR_2) + env.bar2_offset(TARGET, 'h5000), READ_BYTES,
                                            env.host[REQUESTER].requester_id + 1);
    request.bar_hit = bar_hit_of(BAR_2);
    second = env.host[REQUESTER].issue_as(request, env.host[REQUESTER].requester_id + 1, first.tag);
    toward[TARGET].push_back(second);
    wait_cycles(400);
    expect_held(first, what);
    expect_held(second, what);

    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    first.status_free = 1'b0;
    second.status_free = 1'b0;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    expect_read(first, CPL_CA, {what, ", own requester ID"});
    expect_read(second, CPL_CA, {what, ", second requester ID"});
  endtask
endclass

// a marked completion still queued, because the requester withholds its completion credits, when management
// releases the target: it must still end its read with a completer abort and never deliver the data
class kntb_test_contain_mark_release extends kntb_test_contain_mark_base;
  localparam int unsigned HOLD_AFTER_RELEASE = 200;

  // the requester gives no completion credits until the test grants them
  virtual function void configure();
    super.configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_CPL] = 0;
    env.controller[REQUESTER].tx_data_capacity[CLS_CPL] = 0;
  endfunction

  virtual task body();
    kntb_read entry;
    longint seen;
    string what;

    what = "marked completion queued at the release";
    hold_target_writes();
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, 'h4000), 64, entry);
    wait_cycles(400);
    expect_held(entry, what);

    contain(TARGET, EVENT_FLR);
    entry.status_free = 1'b0;
    env.wait_purge_done(TARGET, MEASURE_LIMIT, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, TARGET));
    end
    readmit(TARGET);
    wait_cycles(HOLD_AFTER_RELEASE);
    if (entry.done) begin
      kntb_error($sformatf("%s: the read ended while its completion credits were withheld", what));
    end
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    env.controller[REQUESTER].return_hdr[CLS_CPL] += 64;
    env.controller[REQUESTER].return_data[CLS_CPL] += 1024;
    wait_read(entry, CONTAINMENT_CYCLES);
    expect_read(entry, CPL_CA, what);
    if (entry.data.size() != 0) begin
      kntb_error($sformatf("%s: %0d bytes of data delivered", what, entry.data.size()));
    end
  endtask
endclass

// posted writes cut at the destination's max payload size, purged after their first piece has left. Every round
// leaves cells of the unsent pieces in the source buffer unless the purge frees them, and the leak check at the
// end finds the credits of the source short once too few cells are left
class kntb_test_contain_cut_write extends kntb_test_containment;
  localparam int SOURCE = 0;
  localparam int unsigned ROUNDS = 16;
  localparam int unsigned WRITE_BYTES = 512;
  localparam int unsigned PIECE_BYTES = 128;
  localparam int unsigned PIECE_CREDITS = PIECE_BYTES / 16;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned PIECE_WAIT = 2000;

  function new();
    super.new();
    track_memory = 1'b0;
    watchdog_cycles = 200000;
  endfunction

  // every peer takes pieces of 128 bytes and gives posted credits only when the test grants them
  virtual function void configure();
    kntb_port_cfg_t cfg;
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d == SOURCE) begin
        continue;
      end
      cfg = env.controller[d].cfg;
      cfg.max_payload = 3'd0;
      env.set_port_cfg(d, cfg);
      env.controller[d].tx_hdr_capacity[CLS_P] = 0;
      env.controller[d].tx_data_capacity[CLS_P] = 0;
      env.controller[d].consume_percent[CLS_P] = 0;
    end
  endfunction

  function int unsigned posted_received(int port);
    return env.controller[port].sink[CLS_P].size();
  endfunction

  virtual task body();
    byte unsigned data[$];
    int unsigned received_before[NUM_PORTS];
    int unsigned waited;
    int unsigned flr_before;
    string what;

    env.program_default();
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != SOURCE) begin
        env.mgmt.stall_threshold(d, STALL_NEVER);
      end
    end
    wait_credits();

    for (int round = 0; round < ROUNDS; round++) begin
      what = $sformatf("round %0d of cut writes purged after their first piece", round);

      // one piece of credit at every peer, then a write of four pieces toward each
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (d == SOURCE) begin
          continue;
        end
        received_before[d] = posted_received(d);
        env.controller[d].return_hdr[CLS_P] += 1;
        env.controller[d].return_data[CLS_P] += PIECE_CREDITS;
        random_bytes(WRITE_BYTES, data);
        void'(env.host[SOURCE].write(BAR_2, env.bar2_offset(d, 'h1000 * round), data));
      end
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (d == SOURCE) begin
          continue;
        end
        waited = 0;
        while (posted_received(d) == received_before[d] && waited < PIECE_WAIT) begin
          wait_cycles(1);
          waited++;
        end
        if (posted_received(d) != received_before[d] + 1) begin
          kntb_error($sformatf("%s: host %0d received %0d pieces, expected the first", what, d,
                               posted_received(d) - received_before[d]));
        end
      end

      // the reset of the source purges the rest of every write
      skip_memory = '{default: 1'b1};
      flr_before = env.controller[SOURCE].flr_done_count;
      contain(SOURCE, EVENT_FLR);
      measure_containment(SOURCE, EVENT_FLR, flr_before, what);
      readmit(SOURCE);
      wait_cycles(100);
    end

    // the peers take every piece again
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d != SOURCE) begin
        env.controller[d].consume_percent[CLS_P] = 100;
      end
    end
    pair_check("after the purged cut writes");
  endtask
endclass
