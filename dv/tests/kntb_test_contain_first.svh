// the read of contain_mark_entry_reuse, whose second sub-request host x answers with UR, so that the read ends with
// an error and its first entry may be given out again. B is issued once the free fifo has gone round to that entry,
// and x answers B behind posted writes of x toward d and is reset: A must keep its data and one UR, and B must get
// one CA
class kntb_test_contain_mark_first_held extends kntb_test_contain_mark_entry_reuse;
  virtual function void configure();
    super.configure();
    env.host[TARGET].ignore_addr.delete(kntb_env::bar2_target(REQUESTER, TARGET) + READ_OFFSET + SUB_BYTES);
    env.host[TARGET].status_for_addr[kntb_env::bar2_target(REQUESTER, TARGET) + READ_OFFSET + SUB_BYTES] = CPL_UR;
  endfunction

  virtual task body();
    kntb_read first;
    kntb_read second;
    kntb_tail_job second_job;
    kntb_tlp first_sub;
    byte unsigned data[$];
    byte unsigned expected[$];
    logic [31:0] count;
    logic [1:0] resp;
    longint event_cycle;
    longint unsigned base;
    int destination;
    longint unsigned addr;
    int unsigned first_pieces;
    string what;

    what = "first entry of a split read given out again after the read ended with an error";
    base = kntb_env::bar2_target(REQUESTER, TARGET);
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();

    // read A, its first half as data and its second half as UR
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), destination, addr);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), READ_BYTES, first);
    fill_bytes(TARGET, addr, SUB_BYTES, expected);
    first.check_data = 1'b1;
    first.expect_data = expected;
    first.partial_ok = 1'b1;
    first.expect_status = CPL_UR;
    wait_read(first, ARRIVAL_LIMIT);
    expect_read(first, CPL_UR, {what, ", read A"});
    if (first.data.size() != SUB_BYTES) begin
      kntb_error($sformatf("%s: A delivered %0d bytes before its error, %0d expected", what, first.data.size(),
                           SUB_BYTES));
    end
    first_pieces = first.completions;
    toward[TARGET].delete();
    first_sub = read_at(base + READ_OFFSET);
    if (first_sub == null) begin
      kntb_error($sformatf("%s: the first sub-request never reached host %0d", what, TARGET));
      return;
    end
    wait_cycles(20);
    env.mgmt.trk_count(TARGET, count, resp);
    if (count[TRK_ALLOCATED_LSB+:9] != 0 || count[TRK_QUARANTINE_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: tracker %0d holds %0d allocated and %0d quarantined entries after A ended", what,
                           TARGET, count[TRK_ALLOCATED_LSB+:9], count[TRK_QUARANTINE_LSB+:9]));
    end

    // the free fifo goes round, and B follows
    cycle_entries(TRACKER_ENTRIES - 1);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, SECOND_OFFSET), SECOND_BYTES, second);
    wait_ignored(1, what);
    second_job = new(env.host[TARGET].ignored_reads.pop_front());
    $display("%s: first sub-request of A had tag %h, B has tag %h", what, first_sub.hdr.tag,
             second_job.request.hdr.tag);
    if (second_job.request.hdr.tag[INDEX_BITS-1:0] != first_sub.hdr.tag[INDEX_BITS-1:0]) begin
      $display("%s: B did not take the entry of A's first sub-request, so only the error path of A was driven", what);
    end

    // B's completion behind posted writes of x toward d, which d's credits hold
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    answer_piece(second_job, second_job.current + PIECE_BYTES / 2);
    wait_cycles(400);
    if (second.done) begin
      kntb_error($sformatf("%s: B ended ahead of the posted writes its completion was queued behind", what));
    end
    second.expect_status = CPL_CA;

    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    second.status_free = 1'b0;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    expect_read(second, CPL_CA, {what, ", read B"});
    wait_cycles(1000);
    $display("%s: A ended with %0d completions and %0d bytes, B with %0d completions and %0d bytes", what,
             first.completions, first.data.size(), second.completions, second.data.size());
    if (first.completions != first_pieces) begin
      kntb_error($sformatf("%s: A got %0d more completions after its UR", what, first.completions - first_pieces));
    end
    if (second.completions != 1 || second.data.size() != 0) begin
      kntb_error($sformatf("%s: B got %0d completions and %0d bytes, one CA expected", what, second.completions,
                           second.data.size()));
    end
  endtask
endclass
