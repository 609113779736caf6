// the late-error split read of split_cancel_late_error, repeated over split-read pools of 172, 145, 16 and 4 cells,
// up to three kinds of traffic sharing egress 2 for each pool, four orders of the answers of host 2 and three sets of
// gaps between them. Host 2 takes eight non-posted headers, so that sub-requests leave back to back while the pool
// has room. Every round checks the data ahead of the error and the one CA, and allows at most eight sub-requests to
// leave port 2 after the CA has reached host 1, all within 256 cycles of it
class kntb_test_split_cancel_sweep extends kntb_test_split_cancel_late_error;
  localparam int unsigned SWEEP_NP_CREDITS = 8;
  localparam int unsigned POOLS = 4;
  localparam int unsigned POOL_SIZES[POOLS] = '{172, 145, 16, 4};
  localparam int unsigned SPLIT_READ_BYTES = 4096;
  localparam int unsigned SLOW_LATENCY_MIN = 300;
  localparam int unsigned SLOW_LATENCY_MAX = 600;
  localparam int unsigned SWEEP_ISSUE_LIMIT = 8000;
  // rounds with more sub-requests than this after the last answer are counted, but not failed
  localparam int unsigned SWEEP_LATE_LIMIT = 2 * SWEEP_NP_CREDITS;
  localparam int unsigned SETTLE_CYCLES = 64;

  typedef enum int {
    SHARE_NONE,
    SHARE_WRITES,
    SHARE_SHORT_READS,
    SHARE_SPLIT_READS
  } share_e;

  // probe order: sub-request 1 in full, 64 bytes of sub-request 2, its malformed rest, then sub-request 0
  typedef enum int {
    ORDER_PROBE,
    ORDER_MALFORMED_FIRST,
    ORDER_THREE_PARKED,
    ORDER_HEAD_BETWEEN
  } order_e;

  localparam int unsigned TIMINGS = 3;
  localparam int unsigned PROBE_GAPS[3] = '{20, 6, 2};

  share_e share;
  bit sharing;
  int unsigned rounds;
  int unsigned rounds_with_cancel;
  int unsigned worst_late;
  longint worst_late_cycles;
  int unsigned late_total;
  int unsigned after_ca_total;
  int unsigned rounds_past_probe_limit;
  longint worst_ca_delay;

  function new();
    super.new();
    watchdog_cycles = 3000000;
    idle_limit = 50000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    allow_4k_reads(REQUESTER);
    allow_4k_reads(WRITER_LOW);
    allow_4k_reads(WRITER_HIGH);
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    env.controller[COMPLETER].tx_hdr_capacity[CLS_NP] = SWEEP_NP_CREDITS;
    env.log_rx[COMPLETER] = 1'b1;
  endfunction

  // traffic of hosts 0 and 3 toward host 2 of the kind the round names
  task automatic share_egress(int source);
    byte unsigned data[$];
    kntb_read entry;
    int n;
    random_bytes(WRITE_BYTES, data);
    n = 0;
    while (sharing) begin
      throttle(source, 8);
      if (!sharing) begin
        break;
      end
      if (share == SHARE_SHORT_READS && n % 4 == 3) begin
        entry = env.host[source].read(BAR_2, env.bar2_offset(COMPLETER, WRITE_BYTES * (n % 64)),
                                      4 * $urandom_range(64, 1));
        if (entry == null) begin
          wait_cycles(1);
        end
      end else if (share == SHARE_SPLIT_READS && n % 2 == 1) begin
        if (env.host[source].outstanding_reads() < 2) begin
          entry = env.host[source].read(BAR_2, env.bar2_offset(COMPLETER, SPLIT_READ_BYTES * (n % 8)),
                                        SPLIT_READ_BYTES);
        end
        wait_cycles(1);
      end else begin
        void'(env.host[source].write(BAR_2, env.bar2_offset(COMPLETER, WRITE_BYTES * (n % 64)), data));
      end
      n++;
    end
  endtask

  // the round's answers of host 2, with the gap before each
  function void plan_answers(order_e order, longint unsigned addr, int unsigned gaps[3], ref kntb_tlp answers[$],
                             ref int unsigned delays[$], output int unsigned needed, output int unsigned delivered,
                             output int malformed_index);
    kntb_tlp subs[5];
    int unsigned last;
    last = (order == ORDER_THREE_PARKED) ? 4 : 2;
    needed = last + 1;
    for (int k = 0; k <= last; k++) begin
      subs[k] = sub_request(addr, k);
    end
    answers.delete();
    delays.delete();
    case (order)
      ORDER_PROBE: begin
        answers.push_back(completion(subs[1], addr + SUB_BYTES, SUB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[2], addr + 2 * SUB_BYTES, RCB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[2], addr + 2 * SUB_BYTES + RCB_BYTES, MALFORMED_BYTES,
                                     SUB_BYTES - RCB_BYTES));
        answers.push_back(completion(subs[0], addr, SUB_BYTES, SUB_BYTES));
        malformed_index = 2;
      end
      ORDER_MALFORMED_FIRST: begin
        answers.push_back(completion(subs[2], addr + 2 * SUB_BYTES, RCB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[2], addr + 2 * SUB_BYTES + RCB_BYTES, MALFORMED_BYTES,
                                     SUB_BYTES - RCB_BYTES));
        answers.push_back(completion(subs[1], addr + SUB_BYTES, SUB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[0], addr, SUB_BYTES, SUB_BYTES));
        malformed_index = 1;
      end
      ORDER_THREE_PARKED: begin
        for (int k = 1; k < last; k++) begin
          answers.push_back(completion(subs[k], addr + k * SUB_BYTES, SUB_BYTES, SUB_BYTES));
        end
        answers.push_back(completion(subs[last], addr + last * SUB_BYTES, RCB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[last], addr + last * SUB_BYTES + RCB_BYTES, MALFORMED_BYTES,
                                     SUB_BYTES - RCB_BYTES));
        answers.push_back(completion(subs[0], addr, SUB_BYTES, SUB_BYTES));
        malformed_index = last + 1;
      end
      default: begin
        answers.push_back(completion(subs[1], addr + SUB_BYTES, SUB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[2], addr + 2 * SUB_BYTES, RCB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[0], addr, SUB_BYTES, SUB_BYTES));
        answers.push_back(completion(subs[2], addr + 2 * SUB_BYTES + RCB_BYTES, MALFORMED_BYTES,
                                     SUB_BYTES - RCB_BYTES));
        malformed_index = 3;
      end
    endcase
    delivered = last * SUB_BYTES + RCB_BYTES;

    // the last three gaps are those the round names, earlier ones are one cycle
    for (int i = 0; i < answers.size(); i++) begin
      int from_end;
      from_end = answers.size() - 1 - i;
      delays.push_back((i == 0) ? 0 : (from_end < 3) ? gaps[2-from_end] : 1);
    end
  endfunction

  function bit all_issued(longint unsigned addr, int unsigned count);
    for (int k = 0; k < count; k++) begin
      if (sub_request(addr, k) == null) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic sweep_round(string what, longint unsigned offset, order_e order, int unsigned gaps[3]);
    kntb_read entry;
    kntb_tlp answers[$];
    int unsigned delays[$];
    byte unsigned expected[$];
    bit answered[int];
    longint unsigned addr;
    longint malformed_at;
    longint ended_at;
    longint last_late;
    longint last_after_ca;
    int destination;
    int rx_before;
    int malformed_index;
    int unsigned needed;
    int unsigned delivered;
    int unsigned waited;
    int unsigned issued_at_end;
    int unsigned late;
    int unsigned after_ca;
    int unsigned completions_after;

    rounds++;
    translate(REQUESTER, BAR_2, offset, destination, addr);
    for (int k = 0; k < SUB_REQUESTS; k++) begin
      env.host[COMPLETER].ignore_addr[addr+k*SUB_BYTES] = 1'b1;
    end
    env.host[COMPLETER].ignored_reads.delete();
    rx_before = env.rx_log[COMPLETER].size();
    begin_step(what, ROUND_LIMIT + SWEEP_ISSUE_LIMIT);

    read(REQUESTER, BAR_2, offset, READ_BYTES, entry);
    entry.expect_status = CPL_CA;
    entry.partial_ok = 1'b1;

    // the sub-requests to be answered have reached host 2
    needed = (order == ORDER_THREE_PARKED) ? 5 : 3;
    waited = 0;
    while (!all_issued(addr, needed) && waited < SWEEP_ISSUE_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (!all_issued(addr, needed)) begin
      kntb_error($sformatf("%s: the first %0d sub-requests did not reach host %0d within %0d cycles", what, needed,
                           COMPLETER, SWEEP_ISSUE_LIMIT));
      return;
    end
    plan_answers(order, addr, gaps, answers, delays, needed, delivered, malformed_index);
    fill_bytes(COMPLETER, addr, delivered, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
    foreach (answers[i]) begin
      wait_cycles(delays[i]);
      env.controller[COMPLETER].send(answers[i]);
      answered[int'(answers[i].hdr.tag)] = 1'b1;
    end

    // the last answer reaches the bridge
    waited = 0;
    while (arrival(answers[answers.size()-1], rx_before) < 0 && waited < ARRIVAL_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    malformed_at = arrival(answers[malformed_index], rx_before);
    ended_at = arrival(answers[answers.size()-1], rx_before);
    if (malformed_at < 0 || ended_at < 0) begin
      kntb_error($sformatf("%s: the answers of host %0d did not reach the bridge within %0d cycles", what, COMPLETER,
                           ARRIVAL_LIMIT));
      return;
    end
    wait_read(entry, 20000);
    wait_cycles(2 * LATE_SUB_CYCLES);

    // host 1: the bytes ahead of the malformed completion, then one ca for the rest
    expect_read(entry, CPL_CA, what);
    if (entry.data.size() != delivered) begin
      kntb_error($sformatf("%s: %0d bytes of data ahead of the ca, expected %0d", what, entry.data.size(), delivered));
    end

    // sub-requests at port 2 after the last answer reached the bridge and after the ca reached host 1. The read ends
    // when its ca is queued, which can be well after the last answer, so only a sub-request that leaves after the ca
    // has reached host 1 has surely left after the end
    issued_at_end = 0;
    late = 0;
    after_ca = 0;
    last_late = ended_at;
    last_after_ca = entry.done_cycle;
    foreach (env.host[COMPLETER].ignored_reads[i]) begin
      longint start;
      start = env.host[COMPLETER].ignored_reads[i].start_cycle;
      if (start <= ended_at) begin
        issued_at_end++;
      end else begin
        late++;
        if (start > last_late) begin
          last_late = start;
        end
      end
      if (start > entry.done_cycle) begin
        after_ca++;
        if (start > last_after_ca) begin
          last_after_ca = start;
        end
      end
    end
    if (issued_at_end < SUB_REQUESTS) begin
      rounds_with_cancel++;
    end
    late_total += late;
    after_ca_total += after_ca;
    if (late > worst_late) begin
      worst_late = late;
    end
    if (last_late - ended_at > worst_late_cycles) begin
      worst_late_cycles = last_late - ended_at;
    end
    if (entry.done_cycle - ended_at > worst_ca_delay) begin
      worst_ca_delay = entry.done_cycle - ended_at;
    end
    if (late > SWEEP_LATE_LIMIT) begin
      rounds_past_probe_limit++;
    end
    $display("%s", {$sformatf("%s: malformed at cycle %0d, last answer at %0d, %0d of %0d sub-requests left by then, ",
                              what, malformed_at, ended_at, issued_at_end, SUB_REQUESTS),
                    $sformatf("%0d after it (the last %0d cycles after it), ca at host %0d %0d cycles after it, ",
                              late, last_late - ended_at, REQUESTER, entry.done_cycle - ended_at),
                    $sformatf("%0d sub-requests after the ca (the last %0d cycles after it)", after_ca,
                              last_after_ca - entry.done_cycle)});
    if (after_ca > SWEEP_NP_CREDITS || last_after_ca > entry.done_cycle + LATE_SUB_CYCLES) begin
      kntb_error($sformatf({"%s: %0d sub-requests left port %0d after the ca reached host %0d, the last %0d cycles ",
                            "after it, at most %0d within %0d cycles may"}, what, after_ca, COMPLETER, REQUESTER,
                           last_after_ca - entry.done_cycle, SWEEP_NP_CREDITS, LATE_SUB_CYCLES));
    end

    // nothing more reaches host 1
    completions_after = env.host[REQUESTER].completions_received;
    wait_cycles(LATE_SUB_CYCLES);
    if (env.host[REQUESTER].completions_received != completions_after) begin
      kntb_error($sformatf("%s: host %0d received %0d more completions after its ca", what, REQUESTER,
                           env.host[REQUESTER].completions_received - completions_after));
    end

    // host 2 answers the rest late, so that their quarantined tags come back before the next rounds need them
    foreach (env.host[COMPLETER].ignored_reads[i]) begin
      kntb_tlp request;
      longint unsigned start;
      request = env.host[COMPLETER].ignored_reads[i];
      if (answered.exists(int'(request.hdr.tag))) begin
        continue;
      end
      start = longint'(request.hdr.addr) & ~longint'(3);
      env.controller[COMPLETER].send(completion(request, start, SUB_BYTES, SUB_BYTES));
    end
    wait_cycles(SETTLE_CYCLES);
    end_step();
  endtask

  task automatic start_sharing(share_e kind);
    share = kind;
    if (kind == SHARE_NONE) begin
      return;
    end
    if (kind == SHARE_SPLIT_READS) begin
      env.host[COMPLETER].set_latency(SLOW_LATENCY_MIN, SLOW_LATENCY_MAX);
    end
    sharing = 1'b1;
    fork
      share_egress(WRITER_LOW);
      share_egress(WRITER_HIGH);
    join_none
    wait_cycles(WARM_CYCLES);
  endtask

  task automatic stop_sharing();
    sharing = 1'b0;
    wait_hosts_idle();
    env.host[COMPLETER].set_latency(20, 200);
  endtask

  virtual task body();
    int unsigned gaps[3];
    int unsigned window;
    order_e order_value;
    string what;
    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    wait_credits();

    window = 0;
    for (int pool = 0; pool < POOLS; pool++) begin
      env.mgmt.split_pool(COMPLETER, POOL_SIZES[pool]);
      for (int kind = SHARE_NONE; kind <= SHARE_SPLIT_READS; kind++) begin
        // with a large pool and nothing else on egress 2 every sub-request leaves before the answers
        if (kind == SHARE_NONE && POOL_SIZES[pool] > 16) begin
          continue;
        end

        // split reads of 4 KB are meant to fill a large pool, and through a small one they take too long
        if (kind == SHARE_SPLIT_READS && POOL_SIZES[pool] <= 16) begin
          continue;
        end

        // with four cells the two-part short reads of hosts 0 and 3 keep host 1 from ever holding sub-requests 1
        // and 2 at once
        if (kind == SHARE_SHORT_READS && POOL_SIZES[pool] < 8) begin
          continue;
        end
        start_sharing(share_e'(kind));
        for (int order = ORDER_PROBE; order <= ORDER_HEAD_BETWEEN; order++) begin
          // five sub-requests need eight pool cells
          if (order == ORDER_THREE_PARKED && POOL_SIZES[pool] < 8) begin
            continue;
          end
          for (int timing = 0; timing < TIMINGS; timing++) begin
            for (int g = 0; g < 3; g++) begin
              gaps[g] = (timing == 0) ? PROBE_GAPS[g] : (timing == 1) ? 0 : $urandom_range(48);
            end
            order_value = order_e'(order);
            what = $sformatf("split-read pool %0d, %s, %s, gaps %0d %0d %0d", POOL_SIZES[pool], share.name(),
                             order_value.name(), gaps[0], gaps[1], gaps[2]);
            sweep_round(what, env.bar2_offset(COMPLETER, 'h2000 * (window % 120 + 1)), order_value, gaps);
            window++;
          end
        end
        stop_sharing();
      end
    end
    $display("%s", {$sformatf("split cancel sweep: %0d rounds, %0d with sub-requests still to issue at the end, ",
                              rounds, rounds_with_cancel),
                    $sformatf("%0d sub-requests after the last answer in all, at most %0d in one round, ", late_total,
                              worst_late),
                    $sformatf("in %0d rounds more than %0d, the latest %0d cycles after it, ", rounds_past_probe_limit,
                              SWEEP_LATE_LIMIT, worst_late_cycles),
                    $sformatf("ca at most %0d cycles after the last answer, %0d sub-requests after the ca in all",
                              worst_ca_delay, after_ca_total)});
    wait_hosts_idle();
  endtask
endclass
