// host 2 keeps reads of 1 to 64 dws queued toward host 0 while hosts 1 and 3 write to host 2 in most cycles, with
// the token buckets at their reset values. Host 2 takes posted writes slower than they come, so the writes back up
// to the caps of buffers 1 and 3 and into hosts 1 and 3. Host 0 then withholds every credit and is blocked at a low
// stall threshold, in three rounds at 64, 96 and 128, or is reset. Every read of host 2 toward host 0 that ends in a completer abort must get it within
// the containment limit of the block or the event, because a completion the bridge builds waits only for the posted
// writes of its own source toward the requester
class kntb_test_block_ca_order extends kntb_test_block_base;
  localparam int COMPLETER = 0;
  localparam int WRITER_LOW = 1;
  localparam int REQUESTER = 2;
  localparam int WRITER_HIGH = 3;
  localparam int unsigned BLOCK_ROUNDS = 3;
  localparam int unsigned BLOCK_THRESHOLDS[BLOCK_ROUNDS] = '{64, 96, 128};
  localparam int unsigned READ_DEPTH = 24;
  localparam int unsigned MAX_READ_DWS = 64;
  localparam int unsigned WARM_CYCLES = 1500;
  localparam int unsigned WRITE_DEPTH = 16;
  // share of cycles in which host 2 takes a posted write
  localparam int unsigned POSTED_CONSUME_PERCENT = 35;
  localparam int unsigned SHORT_TIMEOUT = 28750;

  bit reset_instead;
  kntb_port_event_e kind;
  bit reading;
  kntb_read reads[$];
  int unsigned rounds;
  longint worst;

  function new(bit reset_instead = 1'b0, kntb_port_event_e kind = EVENT_FLR);
    super.new();
    this.reset_instead = reset_instead;
    this.kind = kind;
    rounds = reset_instead ? 1 : BLOCK_ROUNDS;
    watchdog_cycles = 600000;
  endfunction

  virtual function void configure();
    env.host[COMPLETER].set_latency(40, 400);
    env.host[COMPLETER].cpl_interleave_window = 16;
    env.controller[REQUESTER].consume_percent[CLS_P] = POSTED_CONSUME_PERCENT;
  endfunction

  task automatic write_toward_requester(int source);
    byte unsigned data[$];
    int n;
    random_bytes(WRITE_BYTES, data);
    n = 0;
    while (writing) begin
      throttle(source, WRITE_DEPTH);
      if (!writing) begin
        break;
      end
      void'(env.host[source].write(BAR_2, env.bar2_offset(REQUESTER, WRITE_BYTES * (n % 64)), data));
      n++;
    end
  endtask

  task automatic keep_reading();
    kntb_read entry;
    longint unsigned offset;
    int unsigned size;
    int n;
    n = 0;
    while (reading) begin
      throttle(REQUESTER, READ_DEPTH);
      if (!reading) begin
        break;
      end
      offset = env.bar2_offset(COMPLETER, 'h200 * (n % 128) + 4 * $urandom_range(3));
      size = fit_dws(offset, 4 * $urandom_range(MAX_READ_DWS, 1), 4 * MAX_READ_DWS);
      entry = env.host[REQUESTER].read(BAR_2, offset, size);
      if (entry == null) begin
        wait_cycles(1);
        continue;
      end
      entry.status_free = 1'b1;
      reads.push_back(entry);
      toward[COMPLETER].push_back(entry);
      n++;
    end
  endtask

  virtual task body();
    string what;
    env.program_default();
    env.mgmt.timeout_cycles(COMPLETER, SHORT_TIMEOUT);
    env.mgmt.stall_threshold(REQUESTER, STALL_NEVER);
    wait_credits();
    if (!reset_instead) begin
      env.model.port_may_block(COMPLETER);
    end
    skip_memory[COMPLETER] = 1'b1;
    skip_memory[REQUESTER] = 1'b1;
    worst = 0;
    for (int round = 0; round < rounds; round++) begin
      what = reset_instead ? $sformatf("reads toward a host reset by %s under writes toward the requester", kind.name()) :
          $sformatf("reads toward a host blocked at stall threshold %0d under writes toward the requester",
                    BLOCK_THRESHOLDS[round]);
      one_round(round, what);
    end
    $display("worst CA of %0d rounds: %0d cycles after the %s (limit %0d)", rounds, worst,
             reset_instead ? "event" : "block", CONTAINMENT_CYCLES);
  endtask

  task automatic one_round(int round, string what);
    longint from;
    longint reference;
    longint deadline;
    longint figure_worst;
    bit blocked;
    int unsigned flr_before;
    int unsigned aborted;
    int unsigned answered;
    int unsigned open_at_deadline;
    int unsigned queued_writes;

    reads.delete();
    toward[COMPLETER].delete();
    if (!reset_instead) begin
      env.mgmt.stall_threshold(COMPLETER, BLOCK_THRESHOLDS[round]);
    end

    // writes toward host 2 and reads toward host 0
    writing = 1'b1;
    fork
      write_toward_requester(WRITER_LOW);
      write_toward_requester(WRITER_HIGH);
    join_none
    reading = 1'b1;
    fork
      keep_reading();
    join_none
    wait_cycles(WARM_CYCLES);
    queued_writes = env.controller[WRITER_LOW].pending_count() + env.controller[WRITER_HIGH].pending_count();

    // the block or the event on host 0
    if (reset_instead) begin
      flr_before = env.controller[COMPLETER].flr_done_count;
      reading = 1'b0;
      contain(COMPLETER, kind);
      reference = event_at[COMPLETER];
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.controller[COMPLETER].withhold[c] = 1'b1;
      end
      wait_blocked(COMPLETER, blocked);
      reading = 1'b0;
      if (!blocked) begin
        kntb_error($sformatf("%s: host %0d was not blocked within %0d cycles", what, COMPLETER, BLOCK_LIMIT));
        writing = 1'b0;
        return;
      end
      // counted from the later of the two status reads around the block
      reference = blocked_return;
    end

    // answered within the limit, whatever the writes toward host 2 keep doing
    deadline = reference + CONTAINMENT_CYCLES;
    foreach (reads[i]) begin
      if (reads[i].request.start_cycle > reference && reads[i].request.start_cycle + CONTAINMENT_CYCLES > deadline) begin
        deadline = reads[i].request.start_cycle + CONTAINMENT_CYCLES;
      end
    end
    // CONTAIN_STATUS is polled from the event on, because a first poll after the limit can only
    // show the purge done later than the limit
    fork
      if (reset_instead) begin
        wait_purges(NUM_PORTS'(1) << COMPLETER, MEASURE_LIMIT);
      end
      begin
        while (env.cycle <= deadline) begin
          wait_cycles(1);
        end
        open_at_deadline = 0;
        foreach (reads[i]) begin
          if (!reads[i].done) begin
            open_at_deadline++;
          end
        end
      end
    join
    writing = 1'b0;
    foreach (reads[i]) begin
      wait_read(reads[i], 2 * SHORT_TIMEOUT);
    end

    // figure of every completer abort, from the block or the event, or from the read's arrival if later
    figure_worst = 0;
    aborted = 0;
    answered = 0;
    foreach (reads[i]) begin
      if (!reads[i].done || reads[i].done_cycle <= reference) begin
        continue;
      end
      if (reads[i].status == CPL_SC) begin
        answered++;
        continue;
      end
      if (reads[i].status != CPL_CA) begin
        kntb_error($sformatf("%s: read of %0d bytes at %h ended with %s", what, reads[i].size, reads[i].addr,
                             reads[i].status.name()));
        continue;
      end
      aborted++;
      from = (reads[i].request.start_cycle > reference) ? reads[i].request.start_cycle : reference;
      if (reads[i].done_cycle - from > figure_worst) begin
        figure_worst = reads[i].done_cycle - from;
      end
      if (reads[i].done_cycle - from > CONTAINMENT_CYCLES) begin
        if (aborted <= 4 || reads[i].done_cycle - from == figure_worst) begin
          kntb_error($sformatf({"%s: read of host %0d toward host %0d (%0d bytes at %h, tag %0d, sent at cycle %0d) ",
                                "got its CA %0d cycles after the %s, above %0d"}, what, REQUESTER, COMPLETER,
                               reads[i].size, reads[i].addr, reads[i].tag, reads[i].issue_cycle,
                               reads[i].done_cycle - from, reset_instead ? "event" : "block", CONTAINMENT_CYCLES));
        end
      end
    end
    $display("%s", {$sformatf("%s: %s at cycle %0d, %0d writes waiting at hosts %0d and %0d before it, ", what,
                              reset_instead ? "event" : "block seen", reference, queued_writes, WRITER_LOW,
                              WRITER_HIGH),
                    $sformatf("%0d reads answered and %0d aborted after it, %0d open at the limit, ", answered,
                              aborted, open_at_deadline),
                    $sformatf("worst CA %0d cycles after the %s (limit %0d)", figure_worst,
                              reset_instead ? "event" : "block", CONTAINMENT_CYCLES)});
    if (figure_worst > worst) begin
      worst = figure_worst;
    end
    if (aborted == 0) begin
      kntb_error($sformatf("%s: no read ended in a CA, so the case was not reached", what));
    end
    if (open_at_deadline != 0) begin
      kntb_error($sformatf("%s: %0d reads of host %0d open %0d cycles after the %s", what, open_at_deadline,
                           REQUESTER, CONTAINMENT_CYCLES, reset_instead ? "event" : "block"));
    end

    // the usual containment figure, and the release
    if (reset_instead) begin
      measure_containment(COMPLETER, kind, flr_before, what);
      wait_hosts_idle();
      readmit(COMPLETER);
    end else begin
      release_block(COMPLETER, what);
      wait_hosts_idle();
    end
  endtask
endclass

class kntb_test_contain_ca_order extends kntb_test_block_ca_order;
  function new();
    super.new(1'b1, EVENT_FLR);
  endfunction
endclass
