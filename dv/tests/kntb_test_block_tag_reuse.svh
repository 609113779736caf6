// host 1 spends its one completion credit, reads its own BAR0_ID three times and sends three reads to host 2, which
// holds them. A link down of host 2 makes its tracker walk answer them with CAs, which wait with the register-read
// completions for the credits of host 1. Host 1 then withholds every credit while host 0 writes to it, is blocked and
// released, and at once sends new reads on the same tags, each to a target whose answer differs from the one a late
// completion of the old read would carry: a 64-byte read of host 3 on a register-read tag, a BAR0_ID read on the
// tag of a walked read. Variant 1 (plusarg VARIANT) sends only the reads of host 2 and variant 2 only the register
// reads
class kntb_test_block_release_tag_reuse extends kntb_test_block_base;
  localparam int REQUESTER = 1;
  localparam int COMPLETER = 2;
  localparam int WRITER = 0;
  localparam int SPENDER = 3;
  localparam int unsigned OLD_READS = 3;
  localparam int unsigned PEER_BYTES = 64;
  localparam int unsigned ISSUE_LIMIT = 5000;
  localparam int unsigned REGISTER_WAIT = 200;
  localparam int unsigned RELEASE_WAIT = 4 * CONTAINMENT_CYCLES;
  localparam logic [31:0] BAR0_ID = 32'h4B4E_5442;
  localparam int WALKED_ONLY = 1;
  localparam int REGISTERS_ONLY = 2;

  int variant;
  int unsigned register_count;
  int unsigned walked_count;

  function new();
    super.new();
    watchdog_cycles = 150000;
    variant = 0;
    void'($value$plusargs("VARIANT=%d", variant));
    register_count = (variant == WALKED_ONLY) ? 0 : OLD_READS;
    walked_count = (variant == REGISTERS_ONLY) ? 0 : OLD_READS;
  endfunction

  virtual function void configure();
    env.controller[REQUESTER].tx_hdr_capacity[CLS_CPL] = 1;
    env.host[SPENDER].set_latency(20, 40);
    env.host[COMPLETER].set_latency(20, 40);
    env.host[COMPLETER].ignore_percent = 100;
  endfunction

  task automatic new_peer_read(int tag, output kntb_read entry);
    byte unsigned expected[$];
    longint unsigned offset;
    longint unsigned addr;
    int destination;
    offset = env.bar2_offset(SPENDER, 'h1000 + PEER_BYTES * tag);
    translate(REQUESTER, BAR_2, offset, destination, addr);
    fill_bytes(SPENDER, addr, PEER_BYTES, expected);
    read(REQUESTER, BAR_2, offset, PEER_BYTES, entry);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
  endtask

  virtual task body();
    kntb_read register_reads[$];
    kntb_read walked_reads[$];
    kntb_read new_reads[$];
    kntb_read entry;
    kntb_read spent;
    logic [31:0] status;
    int old_tags[$];
    int reused[$];
    longint fenced;
    longint purged;
    longint released;
    longint unsigned received_at_release;
    longint unsigned new_completions;
    bit blocked;
    int unsigned waited;
    int unsigned wrong;
    string what;

    what = $sformatf("reads of a blocked host reusing its tags after the release, variant %0d", variant);
    env.program_default();
    wait_credits();
    env.model.port_may_block(REQUESTER);
    skip_memory[REQUESTER] = 1'b1;

    // host 1 spends its only completion credit and returns none
    env.controller[REQUESTER].withhold[CLS_CPL] = 1'b1;
    read(REQUESTER, BAR_2, env.bar2_offset(SPENDER, 0), 4, spent);
    spent.status_free = 1'b1;
    wait_read(spent, ISSUE_LIMIT);
    if (!spent.done || env.controller[REQUESTER].bridge_hdr_avail[CLS_CPL] != 0) begin
      kntb_error($sformatf("%s: the read of host %0d toward host %0d %s, %0d completion credits left", what,
                           REQUESTER, SPENDER, spent.done ? "ended" : "did not end",
                           env.controller[REQUESTER].bridge_hdr_avail[CLS_CPL]));
      return;
    end

    // register reads and reads of host 2 that wait
    for (int n = 0; n < register_count; n++) begin
      read(REQUESTER, BAR_0, 0, 4, entry);
      entry.status_free = 1'b1;
      register_reads.push_back(entry);
    end
    for (int n = 0; n < walked_count; n++) begin
      tracked_read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, 'h1000 * n), PEER_BYTES, entry);
      entry.status_free = 1'b1;
      walked_reads.push_back(entry);
    end
    waited = 0;
    while (env.host[COMPLETER].ignored_reads.size() < walked_count && waited < ISSUE_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[COMPLETER].ignored_reads.size() != walked_count) begin
      kntb_error($sformatf("%s: host %0d holds %0d reads, expected %0d, so the case was not reached", what, COMPLETER,
                           env.host[COMPLETER].ignored_reads.size(), walked_count));
      return;
    end
    wait_cycles(REGISTER_WAIT);

    // the walk of tracker 2 builds a ca for each read of host 1
    contain(COMPLETER, EVENT_LINK_DOWN);
    env.wait_purge_done(COMPLETER, MEASURE_LIMIT, fenced);
    if (fenced < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained after its link down", what, COMPLETER));
      return;
    end
    env.mgmt.contain_status(REQUESTER, status);
    if (status[BLOCKED_BIT] !== 1'b0) begin
      kntb_error($sformatf("%s: host %0d was blocked before the purge of port %0d ended, so the case was not reached",
                           what, REQUESTER, COMPLETER));
    end
    foreach (register_reads[i]) begin
      old_tags.push_back(register_reads[i].tag);
    end
    foreach (walked_reads[i]) begin
      old_tags.push_back(walked_reads[i].tag);
    end
    foreach (old_tags[i]) begin
      if (!env.host[REQUESTER].outstanding.exists(old_tags[i]) ||
          env.host[REQUESTER].outstanding[old_tags[i]].completions != 0) begin
        kntb_error($sformatf("%s: read of tag %0d reached host %0d with no completion credit", what, old_tags[i],
                             REQUESTER));
      end
    end

    // host 1 withholds every credit while host 0 writes to it
    for (int c = 0; c < NUM_CLASSES; c++) begin
      env.controller[REQUESTER].withhold[c] = 1'b1;
    end
    start_writing(WRITER, REQUESTER);
    wait_blocked(REQUESTER, blocked);
    writing = 1'b0;
    if (!blocked) begin
      kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, REQUESTER, BLOCK_LIMIT));
      return;
    end
    env.wait_purge_done(REQUESTER, MEASURE_LIMIT, purged);
    $display("%s: port %0d contained at cycle %0d, host %0d blocked between cycles %0d and %0d, block purge done at %0d",
             what, COMPLETER, fenced, REQUESTER, clear_issue, blocked_return, purged);

    // the host gives its old reads up, as after its own completion timeout, and reuses their tags in order
    foreach (old_tags[i]) begin
      env.host[REQUESTER].outstanding.delete(old_tags[i]);
    end
    env.model.abandon_requests(REQUESTER);
    for (int i = old_tags.size() - 1; i >= 0; i--) begin
      env.host[REQUESTER].free_tags.push_front(old_tags[i]);
    end
    received_at_release = env.host[REQUESTER].completions_received;
    release_block(REQUESTER, what);
    released = env.cycle;
    foreach (old_tags[i]) begin
      if (i < register_count) begin
        new_peer_read(old_tags[i], entry);
      end else begin
        read(REQUESTER, BAR_0, 0, 4, entry);
        entry.check_data = 1'b1;
        dw_bytes(BAR0_ID, entry.expect_data);
      end
      new_reads.push_back(entry);
      reused.push_back(entry.tag);
    end
    foreach (new_reads[i]) begin
      if (reused[i] != old_tags[i]) begin
        kntb_error($sformatf("%s: new read %0d has tag %0d, the test meant to reuse %0d", what, i, reused[i],
                             old_tags[i]));
      end
    end
    wait_cycles(RELEASE_WAIT);

    // each new read ends with its own answer, and nothing else reaches host 1
    new_completions = 0;
    wrong = 0;
    foreach (new_reads[i]) begin
      entry = new_reads[i];
      new_completions += entry.completions;
      if (!entry.done || entry.status != CPL_SC || entry.data.size() != entry.size) begin
        wrong++;
        kntb_error($sformatf({"%s: new read of %0d bytes at %h on tag %0d %s with status %s, %0d bytes in %0d ",
                              "completions"}, what, entry.size, entry.addr, entry.tag, entry.done ? "ended" :
                             "did not end", entry.status.name(), entry.data.size(), entry.completions));
      end
    end
    $display("%s", $sformatf({"%s: released at cycle %0d, %0d completions reached host %0d after the release, %0d of ",
                              "them for the %0d new reads on reused tags, %0d new reads wrong"}, what, released,
                             env.host[REQUESTER].completions_received - received_at_release, REQUESTER,
                             new_completions, new_reads.size(), wrong));
    if (env.host[REQUESTER].completions_received - received_at_release != new_completions) begin
      kntb_error($sformatf("%s: host %0d received %0d completions after its release that belong to no new read",
                           what, REQUESTER,
                           env.host[REQUESTER].completions_received - received_at_release - new_completions));
    end
    wait_hosts_idle();
  endtask
endclass
