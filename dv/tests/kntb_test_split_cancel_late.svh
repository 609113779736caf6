// host 1 reads 4 kb from host 2 (max read request 128 bytes, split-read pool of 145 cells), so the read leaves as 32
// sub-requests while hosts 0 and 3 write to host 2 and read from it, so most sub-requests are still to be issued
// when the read ends. Host 2 answers sub-request 1, the first 64 bytes of sub-request 2, the rest of sub-request 2 as
// a malformed completion and then sub-request 0, so the read ends with the last of these, in rounds that space the
// answers apart. In the last round the first sub-request is answered by a malformed completion, which ends the read
// at once. Nothing more of any of these reads is answered
class kntb_test_split_cancel_late_error extends kntb_test_block_base;
  localparam int REQUESTER = 1;
  localparam int COMPLETER = 2;
  localparam int WRITER_LOW = 0;
  localparam int WRITER_HIGH = 3;
  localparam int unsigned READ_BYTES = 4096;
  localparam int unsigned SUB_BYTES = 128;
  localparam int unsigned SUB_REQUESTS = READ_BYTES / SUB_BYTES;
  localparam int unsigned RCB_BYTES = 64;
  localparam int unsigned MALFORMED_BYTES = 36;
  localparam int unsigned POOL_CELLS = 145;
  // host 2 holds back all but four non-posted credits, which with the writes sharing egress 2 lets a sub-request
  // leave about every 12 cycles
  localparam int unsigned NP_CREDITS = 4;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned ANSWER_GAPS[ROUNDS] = '{0, 16, 48};
  localparam int unsigned SHORT_TIMEOUT = 28750;
  localparam int unsigned ISSUE_LIMIT = 4000;
  localparam int unsigned ARRIVAL_LIMIT = 2000;
  localparam int unsigned WARM_CYCLES = 200;
  // only sub-requests granted before the cancel reached the egress may follow the end, at most on the four credits
  // the bridge holds and four more returned meanwhile, within one pass over the tracker (256 cycles)
  localparam int unsigned LATE_SUB_LIMIT = 2 * NP_CREDITS;
  localparam longint LATE_SUB_CYCLES = 256;

  function new();
    super.new();
    watchdog_cycles = 300000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    allow_4k_reads(REQUESTER);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    env.controller[COMPLETER].tx_hdr_capacity[CLS_NP] = NP_CREDITS;
    env.log_rx[COMPLETER] = 1'b1;
  endfunction

  // a completion of host c for part of a sub-request, with the host's own fill as data
  function kntb_tlp completion(kntb_tlp request, longint unsigned start, int unsigned size, int unsigned byte_count);
    kntb_tlp tlp;
    tlp = new();
    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.requester_id = request.hdr.requester_id;
    tlp.hdr.tag = request.hdr.tag;
    tlp.hdr.completer_id = env.host[COMPLETER].completer_id;
    tlp.hdr.tc = request.hdr.tc;
    tlp.hdr.attr = request.hdr.attr;
    tlp.hdr.cpl_status = CPL_SC;
    tlp.hdr.byte_count = BC_W'(byte_count);
    tlp.hdr.lower_addr = LA_W'(start);
    tlp.hdr.length = LEN_W'(size / 4);
    for (int i = 0; i < size; i++) begin
      tlp.payload.push_back(env.host[COMPLETER].memory_byte(start + i));
    end
    return tlp;
  endfunction

  function kntb_tlp sub_request(longint unsigned addr, int index);
    foreach (env.host[COMPLETER].ignored_reads[i]) begin
      if ((longint'(env.host[COMPLETER].ignored_reads[i].hdr.addr) & ~longint'(3)) == addr + index * SUB_BYTES) begin
        return env.host[COMPLETER].ignored_reads[i];
      end
    end
    return null;
  endfunction

  // cycle in which the bridge had the whole completion, or -1
  function longint arrival(kntb_tlp sent, int from);
    for (int i = from; i < env.rx_log[COMPLETER].size(); i++) begin
      if (env.rx_log[COMPLETER][i].hdr.tlp_type == sent.hdr.tlp_type && env.rx_log[COMPLETER][i].hdr.tag == sent.hdr.tag &&
          env.rx_log[COMPLETER][i].hdr.lower_addr == sent.hdr.lower_addr &&
          env.rx_log[COMPLETER][i].hdr.byte_count == sent.hdr.byte_count) begin
        return env.rx_log[COMPLETER][i].cycle;
      end
    end
    return -1;
  endfunction

  // answered_subs sub-requests must have left before host c answers, gap cycles apart, and error_first puts the
  // malformed completion on sub-request 0
  task automatic one_round(string what, longint unsigned offset, int unsigned answered_subs, int unsigned gap,
                           bit error_first);
    kntb_read entry;
    kntb_tlp answers[$];
    kntb_tlp first;
    kntb_tlp second;
    kntb_tlp third;
    byte unsigned expected[$];
    longint unsigned addr;
    longint malformed_at;
    longint ended_at;
    longint last_late;
    int destination;
    int rx_before;
    int unsigned delivered;
    int unsigned waited;
    int unsigned issued_at_end;
    int unsigned after_malformed;
    int unsigned late;
    int unsigned completions_after;

    translate(REQUESTER, BAR_2, offset, destination, addr);
    for (int k = 0; k < SUB_REQUESTS; k++) begin
      env.host[COMPLETER].ignore_addr[addr+k*SUB_BYTES] = 1'b1;
    end
    env.host[COMPLETER].ignored_reads.delete();
    rx_before = env.rx_log[COMPLETER].size();

    read(REQUESTER, BAR_2, offset, READ_BYTES, entry);
    entry.expect_status = CPL_CA;
    entry.partial_ok = 1'b1;

    // the sub-requests to be answered have reached host c
    waited = 0;
    while (waited < ISSUE_LIMIT) begin
      bit all_seen;
      all_seen = 1'b1;
      for (int k = 0; k < answered_subs; k++) begin
        if (sub_request(addr, k) == null) begin
          all_seen = 1'b0;
        end
      end
      if (all_seen) begin
        break;
      end
      wait_cycles(1);
      waited++;
    end
    first = sub_request(addr, 0);
    second = sub_request(addr, 1);
    third = sub_request(addr, 2);
    if (first == null || (!error_first && (second == null || third == null))) begin
      kntb_error($sformatf("%s: the first %0d sub-requests did not reach host %0d within %0d cycles", what,
                           answered_subs, COMPLETER, ISSUE_LIMIT));
      return;
    end

    // malformed: fewer bytes than the byte count and ending off the 64-byte boundary of host c
    if (error_first) begin
      answers.push_back(completion(first, addr, MALFORMED_BYTES, SUB_BYTES));
      delivered = 0;
    end else begin
      answers.push_back(completion(second, addr + SUB_BYTES, SUB_BYTES, SUB_BYTES));
      answers.push_back(completion(third, addr + 2 * SUB_BYTES, RCB_BYTES, SUB_BYTES));
      answers.push_back(completion(third, addr + 2 * SUB_BYTES + RCB_BYTES, MALFORMED_BYTES, SUB_BYTES - RCB_BYTES));
      answers.push_back(completion(first, addr, SUB_BYTES, SUB_BYTES));
      delivered = 2 * SUB_BYTES + RCB_BYTES;
    end
    fill_bytes(COMPLETER, addr, delivered, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
    foreach (answers[i]) begin
      env.controller[COMPLETER].send(answers[i]);
      if (i != answers.size() - 1) begin
        wait_cycles(gap);
      end
    end

    // the read ends inside the bridge with the last of the answers
    waited = 0;
    while (arrival(answers[answers.size()-1], rx_before) < 0 && waited < ARRIVAL_LIMIT + 4 * gap) begin
      wait_cycles(1);
      waited++;
    end
    malformed_at = arrival(answers[error_first ? 0 : 2], rx_before);
    ended_at = arrival(answers[answers.size()-1], rx_before);
    if (malformed_at < 0 || ended_at < 0) begin
      kntb_error($sformatf("%s: the answers of host %0d did not reach the bridge within %0d cycles", what, COMPLETER,
                           ARRIVAL_LIMIT));
      return;
    end
    wait_read(entry, 20000);
    wait_cycles(4 * LATE_SUB_CYCLES);

    // host r: the bytes ahead of the malformed completion, then one ca for the rest (the host checks its byte count
    // and lower address)
    expect_read(entry, CPL_CA, what);
    if (entry.data.size() != delivered) begin
      kntb_error($sformatf("%s: %0d bytes of data ahead of the ca, expected %0d", what, entry.data.size(), delivered));
    end

    // sub-requests at port c after the malformed completion and after the end of the read
    issued_at_end = 0;
    after_malformed = 0;
    late = 0;
    last_late = ended_at;
    foreach (env.host[COMPLETER].ignored_reads[i]) begin
      longint start;
      start = env.host[COMPLETER].ignored_reads[i].start_cycle;
      if (start <= ended_at) begin
        issued_at_end++;
      end
      if (start > malformed_at) begin
        after_malformed++;
      end
      if (start > ended_at) begin
        late++;
        if (start > last_late) begin
          last_late = start;
        end
        if (late <= 4) begin
          $display("%s: sub-request at %h left at cycle %0d, %0d cycles after the read ended", what,
                   env.host[COMPLETER].ignored_reads[i].hdr.addr, start, start - ended_at);
        end
      end
    end
    $display("%s", {$sformatf("%s: malformed completion in the bridge at cycle %0d, read ended at cycle %0d, ", what,
                              malformed_at, ended_at),
                    $sformatf("%0d of %0d sub-requests left by then, %0d after the malformed completion, ",
                              issued_at_end, SUB_REQUESTS, after_malformed),
                    $sformatf("%0d after the end (the last %0d cycles after it), ca at host %0d %0d cycles after the end",
                              late, last_late - ended_at, REQUESTER, entry.done_cycle - ended_at)});
    if (issued_at_end >= SUB_REQUESTS) begin
      kntb_error($sformatf("%s: every sub-request left before the read ended, so no cancel was reached", what));
    end
    if (late > LATE_SUB_LIMIT || last_late > ended_at + LATE_SUB_CYCLES) begin
      kntb_error($sformatf("%s: %0d sub-requests left port %0d after the read ended, the last %0d cycles after it, at most %0d within %0d cycles may",
                           what, late, COMPLETER, last_late - ended_at, LATE_SUB_LIMIT, LATE_SUB_CYCLES));
    end

    // nothing more reaches host r
    completions_after = env.host[REQUESTER].completions_received;
    wait_cycles(LATE_SUB_CYCLES);
    if (env.host[REQUESTER].completions_received != completions_after) begin
      kntb_error($sformatf("%s: host %0d received %0d more completions after its ca", what, REQUESTER,
                           env.host[REQUESTER].completions_received - completions_after));
    end
  endtask

  // writes and short reads of a peer toward host c, which answers the reads as usual
  task automatic keep_sharing(int source);
    byte unsigned data[$];
    kntb_read entry;
    int n;
    random_bytes(WRITE_BYTES, data);
    n = 0;
    while (writing) begin
      throttle(source, 8);
      if (!writing) begin
        break;
      end
      if (n % 4 == 3) begin
        entry = env.host[source].read(BAR_2, env.bar2_offset(COMPLETER, WRITE_BYTES * (n % 64)), 4 * $urandom_range(64, 1));
        if (entry == null) begin
          wait_cycles(1);
        end
      end else begin
        void'(env.host[source].write(BAR_2, env.bar2_offset(COMPLETER, WRITE_BYTES * (n % 64)), data));
      end
      n++;
    end
  endtask

  virtual task body();
    env.program_default();
    env.mgmt.split_pool(COMPLETER, POOL_CELLS);
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    wait_credits();
    writing = 1'b1;
    fork
      keep_sharing(WRITER_LOW);
      keep_sharing(WRITER_HIGH);
    join_none
    wait_cycles(WARM_CYCLES);

    for (int round = 0; round < ROUNDS; round++) begin
      one_round($sformatf("split read ended by a malformed completion of sub-request 2, answers %0d cycles apart",
                          ANSWER_GAPS[round]), env.bar2_offset(COMPLETER, 'h10000 * (round + 1)), 3, ANSWER_GAPS[round],
                1'b0);
    end
    one_round("split read ended by a malformed completion of sub-request 0", env.bar2_offset(COMPLETER, 'h80000), 1, 0,
              1'b1);
    writing = 1'b0;
    wait_hosts_idle();
  endtask
endclass
