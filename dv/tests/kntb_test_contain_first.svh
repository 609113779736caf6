// the read of contain_mark_entry_reuse, with the entry of A's first sub-request at the head of the free fifo when B
// is issued. B must take another entry while A is in flight, and after the reset of x A must deliver the bytes of
// its first sub-request and one CA, and B one CA
class kntb_test_contain_mark_first_held extends kntb_test_contain_mark_entry_reuse;
  virtual task body();
    kntb_read first;
    kntb_read second;
    kntb_tail_job first_rest;
    kntb_tail_job second_job;
    kntb_tlp first_sub;
    kntb_tlp second_read;
    byte unsigned data[$];
    byte unsigned expected[$];
    logic [31:0] count;
    logic [1:0] resp;
    longint event_cycle;
    longint unsigned base;
    int destination;
    longint unsigned addr;
    string what;

    what = "first entry of a split read held from a later read";
    base = kntb_env::bar2_target(REQUESTER, TARGET);
    env.program_default();
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();

    // read A, its first sub-request answered
    translate(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), destination, addr);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, READ_OFFSET), READ_BYTES, first);
    fill_bytes(TARGET, addr, SUB_BYTES, expected);
    first.check_data = 1'b1;
    first.expect_data = expected;
    first.partial_ok = 1'b1;
    wait_ignored(1, what);
    for (int waited = 0; waited < ARRIVAL_LIMIT && first.data.size() < SUB_BYTES; waited++) begin
      wait_cycles(1);
    end
    if (first.data.size() != SUB_BYTES) begin
      kntb_error($sformatf("%s: the first sub-request delivered %0d bytes", what, first.data.size()));
    end
    first_sub = read_at(base + READ_OFFSET);
    if (first_sub == null) begin
      kntb_error($sformatf("%s: the first sub-request never reached host %0d", what, TARGET));
      return;
    end
    first_rest = new(env.host[TARGET].ignored_reads.pop_front());
    wait_cycles(20);

    // every other free entry is allocated once, so the entry of the first sub-request would be next
    cycle_entries(TRACKER_ENTRIES - 2);
    tracked_read(REQUESTER, BAR_2, env.bar2_offset(TARGET, SECOND_OFFSET), SECOND_BYTES, second);
    wait_ignored(1, what);
    second_job = new(env.host[TARGET].ignored_reads.pop_front());
    second_read = second_job.request;
    $display("%s: first sub-request of A had tag %h, B has tag %h, A's second sub-request %h", what, first_sub.hdr.tag,
             second_read.hdr.tag, first_rest.request.hdr.tag);
    if (second_read.hdr.tag[INDEX_BITS-1:0] == first_sub.hdr.tag[INDEX_BITS-1:0]) begin
      kntb_error($sformatf("%s: B took entry %0d of A's first sub-request while A was still in flight", what,
                           second_read.hdr.tag[INDEX_BITS-1:0]));
    end
    wait_cycles(8);
    env.mgmt.trk_count(TARGET, count, resp);
    $display("%s: TRK_COUNT of port %0d reads %h", what, TARGET, count);
    // A's two sub-requests and B
    if (count[TRK_ALLOCATED_LSB+:9] != 3 || count[TRK_QUARANTINE_LSB+:9] != 0) begin
      kntb_error($sformatf("%s: tracker %0d holds %0d allocated and %0d quarantined entries, 3 and 0 expected", what,
                           TARGET, count[TRK_ALLOCATED_LSB+:9], count[TRK_QUARANTINE_LSB+:9]));
    end

    // completions of both reads behind posted writes of x toward d, which d's credits hold
    env.controller[REQUESTER].withhold[CLS_P] = 1'b1;
    wait_cycles(50);
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(256, data);
      void'(env.host[TARGET].write(BAR_2, env.bar2_offset(REQUESTER, 'h100 * n), data));
    end
    skip_memory[REQUESTER] = 1'b1;
    answer_piece(first_rest, first_rest.current + PIECE_BYTES);
    answer_piece(second_job, second_job.current + PIECE_BYTES / 2);
    answer_piece(first_rest, first_rest.current + PIECE_BYTES);
    wait_cycles(400);
    if (first.done || second.done) begin
      kntb_error($sformatf("%s: a read ended ahead of the posted writes its completions were queued behind", what));
    end
    first.expect_status = CPL_CA;
    second.expect_status = CPL_CA;

    event_cycle = env.cycle;
    contain(TARGET, EVENT_FLR);
    first.status_free = 1'b0;
    second.status_free = 1'b0;
    env.controller[REQUESTER].withhold[CLS_P] = 1'b0;
    expect_answered(TARGET, event_cycle, what);
    expect_read(first, CPL_CA, {what, ", read A"});
    expect_read(second, CPL_CA, {what, ", read B"});
    wait_cycles(1000);
    $display("%s: A ended with %0d completions and %0d bytes, B with %0d completions and %0d bytes", what,
             first.completions, first.data.size(), second.completions, second.data.size());
    if (first.data.size() != SUB_BYTES || first.completions < 2) begin
      kntb_error($sformatf("%s: A delivered %0d bytes in %0d completions, the %0d bytes of its first sub-request and one CA expected",
                           what, first.data.size(), first.completions, SUB_BYTES));
    end
    if (second.completions != 1 || second.data.size() != 0) begin
      kntb_error($sformatf("%s: B got %0d completions and %0d bytes, one CA expected", what, second.completions,
                           second.data.size()));
    end
  endtask
endclass
