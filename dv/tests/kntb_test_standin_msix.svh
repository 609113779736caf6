// host 3 takes the reads its initial non-posted credits allow and returns no more, so 32 reads of host 1 reach it
// and 8 wait in buffer 1. Host 2 then writes to host 1 through a token bucket of a quarter byte per cycle and rings
// host 1, which queues the interrupt write behind those writes. A reset of port 3 must end every read with one CA
// within the containment limit, because the CA for a read still in buffer 1 stands in for host 3 and follows only
// host 3's writes, while the interrupt write still follows host 2's writes
class kntb_test_contain_standin_msix extends kntb_test_doorbell_base;
  localparam int REQUESTER = 1;
  localparam int WRITER = 2;
  localparam int COMPLETER = 3;
  localparam int unsigned READS = 40;
  localparam int unsigned COMPLETER_NP_CREDITS = 32;
  localparam int unsigned WRITES = 16;
  localparam int unsigned WRITE_BYTES = 512;
  localparam int unsigned WRITER_RATE = 1;
  localparam int unsigned WRITER_DEPTH = 64;
  localparam int unsigned STALL_NEVER = 'hFFFF;
  localparam int unsigned ANSWER_LATENCY = 20000;

  // cycles from the first read, as in the failing case
  localparam int unsigned READ_SPAN = 101;
  localparam int unsigned WRITE_START = 306;
  localparam int unsigned WRITE_SPAN = 120;
  localparam int unsigned DOORBELL_AT = 427;
  localparam int unsigned EVENT_AT = 799;

  // the writes leave at the bucket rate, about 33,000 cycles for all of them
  localparam int unsigned INTERRUPT_LIMIT = 60000;
  localparam int unsigned PURGE_LIMIT = 4 * CONTAINMENT_CYCLES;

  kntb_port_event_e kind;
  kntb_read reads[$];
  bit reached_completer[$];
  longint unsigned write_targets[$];

  function new(kntb_port_event_e kind = EVENT_FLR);
    super.new();
    this.kind = kind;
    track_memory = 1'b1;
    // interrupt writes land in host 1's memory as well
    exact_memory = 1'b0;
    watchdog_cycles = 150000;
    idle_limit = 60000;
  endfunction

  virtual function void configure();
    env.controller[COMPLETER].tx_hdr_capacity[CLS_NP] = COMPLETER_NP_CREDITS;
    env.host[COMPLETER].set_latency(ANSWER_LATENCY, ANSWER_LATENCY);
    env.host[COMPLETER].record_reads = 1'b1;
  endfunction

  // write log index at which every byte of a write was in place, or -1 if it never arrived
  function int arrival(longint unsigned addr, int unsigned size);
    bit seen[longint unsigned];
    longint unsigned first;
    longint unsigned last;
    foreach (env.host[REQUESTER].write_log[i]) begin
      first = longint'(env.host[REQUESTER].write_log[i].hdr.addr) & ~longint'(3);
      last = first + 4 * env.host[REQUESTER].write_log[i].length_dws();
      for (longint unsigned position = first; position < last; position++) begin
        if (position >= addr && position < addr + size) begin
          seen[position] = 1'b1;
        end
      end
      if (seen.num() == size) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic send_reads(longint start);
    kntb_read entry;
    longint unsigned offset;
    for (int n = 0; n < READS; n++) begin
      while (env.cycle < start + (n * READ_SPAN) / (READS - 1)) begin
        wait_cycles(1);
      end
      offset = env.bar2_offset(COMPLETER, 'h100 * n);
      read(REQUESTER, BAR_2, offset, 4 * $urandom_range(4, 1), entry);
      entry.expect_status = CPL_CA;
      reads.push_back(entry);
    end
  endtask

  task automatic send_writes(longint start);
    byte unsigned data[$];
    longint unsigned offset;
    longint unsigned addr;
    int destination;
    for (int n = 0; n < WRITES; n++) begin
      while (env.cycle < start + WRITE_START + (n * WRITE_SPAN) / (WRITES - 1)) begin
        wait_cycles(1);
      end
      random_bytes(WRITE_BYTES, data);
      offset = env.bar2_offset(REQUESTER, WRITE_BYTES * n);
      translate(WRITER, BAR_2, offset, destination, addr);
      write_targets.push_back(addr);
      void'(write_tracked(WRITER, BAR_2, offset, data));
    end
  endtask

  // reads whose translated address host 3 has seen, before its reset clears the log
  function int unsigned mark_reached();
    int destination;
    longint unsigned addr;
    bit seen[longint unsigned];
    int unsigned count;
    foreach (env.host[COMPLETER].read_log[i]) begin
      seen[longint'(env.host[COMPLETER].read_log[i].hdr.addr) & ~longint'(3)] = 1'b1;
    end
    count = 0;
    reached_completer.delete();
    foreach (reads[n]) begin
      translate(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, 'h100 * n), destination, addr);
      reached_completer.push_back(seen.exists(addr & ~longint'(3)));
      if (reached_completer[n]) begin
        count++;
      end
    end
    return count;
  endfunction

  virtual task body();
    kntb_tlp doorbell;
    longint start;
    longint event_cycle;
    longint seen_cycle;
    longint figure;
    longint worst_sent;
    longint worst_waiting;
    int unsigned arrived;
    int unsigned reached;
    int unsigned aborted;
    int unsigned open_at_limit;
    int unsigned count;
    int interrupt_index;
    int landed;
    int landed_at;
    string what;

    what = $sformatf("stand-in CAs behind an interrupt write, %s of port %0d", kind.name(), COMPLETER);
    env.program_default();
    wait_credits();
    program_vectors(REQUESTER, 32'h1 << bell_vector(WRITER));
    env.mgmt.bucket(REQUESTER, WRITER, WRITER_RATE, WRITER_DEPTH);
    env.mgmt.stall_threshold(COMPLETER, STALL_NEVER);
    skip_memory[COMPLETER] = 1'b1;

    // host 3 keeps the initial non-posted credits it granted and returns none
    while (!env.controller[COMPLETER].initial_granted || env.controller[COMPLETER].return_hdr[CLS_NP] != 0) begin
      wait_cycles(1);
    end
    env.controller[COMPLETER].return_percent[CLS_NP] = 0;
    wait_cycles(16);

    // reads toward host 3, writes toward host 1 and the doorbell behind them
    start = env.cycle;
    fork
      send_reads(start);
      send_writes(start);
    join
    while (env.cycle < start + DOORBELL_AT) begin
      wait_cycles(1);
    end
    doorbell = env.host[WRITER].write_dw(BAR_0, peer(REQUESTER, DB_OUT), 32'h1);
    while (env.cycle < start + EVENT_AT) begin
      wait_cycles(1);
    end

    // the case is reached only with 8 reads held in buffer 1 and the doorbell received
    arrived = 0;
    foreach (reads[n]) begin
      if (reads[n].request.start_cycle > 0) begin
        arrived++;
      end
    end
    reached = mark_reached();
    $display("%s: %0d reads received by port %0d, %0d reached host %0d, %0d %s, doorbell received at cycle %0d", what,
             arrived, REQUESTER, reached, COMPLETER, env.controller[COMPLETER].bridge_hdr_avail[CLS_NP],
             "non-posted credits left toward it", doorbell.start_cycle);
    if (arrived != READS || reached != COMPLETER_NP_CREDITS ||
        env.controller[COMPLETER].bridge_hdr_avail[CLS_NP] != 0) begin
      kntb_error($sformatf("%s: expected all %0d reads in the bridge and %0d of them at host %0d, %s", what, READS,
                           COMPLETER_NP_CREDITS, COMPLETER, "so the case was not reached"));
    end
    if (doorbell.start_cycle <= 0 || env.model.interrupt_writes[REQUESTER] != 0) begin
      kntb_error($sformatf("%s: the doorbell was not received or its interrupt write already left, %s", what,
                           "so the case was not reached"));
    end

    // reset of host 3
    event_cycle = env.cycle;
    #(0.5ns);
    env.port_event(COMPLETER, kind);
    while (env.cycle <= event_cycle + CONTAINMENT_CYCLES) begin
      wait_cycles(1);
    end

    // one CA for every read, within the limit
    open_at_limit = 0;
    foreach (reads[n]) begin
      if (!reads[n].done) begin
        open_at_limit++;
        if (open_at_limit <= 4) begin
          kntb_error($sformatf("%s: read of %0d bytes at %h (tag %0d, %s) not answered %0d cycles after the event",
                               what, reads[n].size, reads[n].addr, reads[n].tag,
                               reached_completer[n] ? "sent to host 3" : "held in buffer 1", CONTAINMENT_CYCLES));
        end
      end
    end

    // late answers are waited for, so that the figure shows how late
    worst_sent = 0;
    worst_waiting = 0;
    aborted = 0;
    foreach (reads[n]) begin
      wait_read(reads[n], INTERRUPT_LIMIT);
      if (!reads[n].done) begin
        continue;
      end
      if (reads[n].status == CPL_CA) begin
        aborted++;
      end
      figure = reads[n].done_cycle - event_cycle;
      if (reached_completer[n] && figure > worst_sent) begin
        worst_sent = figure;
      end
      if (!reached_completer[n] && figure > worst_waiting) begin
        worst_waiting = figure;
      end
    end
    figure = (worst_sent > worst_waiting) ? worst_sent : worst_waiting;
    $display("%s", {$sformatf("%s: %0d of %0d reads ended in a CA, %0d open at the limit, ", what, aborted, READS,
                              open_at_limit),
                    $sformatf("last CA %0d cycles after the event for reads sent to host %0d and %0d for reads held ",
                              worst_sent, COMPLETER, worst_waiting),
                    $sformatf("in buffer %0d", REQUESTER)});
    $display("worst containment figure, %s: %0d cycles (limit %0d)", kind.name(), figure, CONTAINMENT_CYCLES);
    if (figure > CONTAINMENT_CYCLES) begin
      kntb_error($sformatf("%s: last CA %0d cycles after the event, above %0d", what, figure, CONTAINMENT_CYCLES));
    end
    if (aborted != READS) begin
      kntb_error($sformatf("%s: %0d of %0d reads ended in a CA", what, aborted, READS));
    end

    // host 3 returns its credits again and is released
    env.wait_purge_done(COMPLETER, PURGE_LIMIT, seen_cycle);
    if (seen_cycle < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, COMPLETER));
    end
    env.controller[COMPLETER].return_percent[CLS_NP] = 100;
    env.release_port(COMPLETER);

    // the interrupt write follows every write of host 2
    start = env.cycle;
    while (env.model.interrupt_writes[REQUESTER] == 0 && env.cycle - start < INTERRUPT_LIMIT) begin
      wait_cycles(1);
    end
    wait_cycles(INTERRUPT_SETTLE);
    count = interrupts(REQUESTER, bell_vector(WRITER), interrupt_index, 1'b1);
    landed = 0;
    foreach (write_targets[n]) begin
      if (arrival(write_targets[n], WRITE_BYTES) >= 0) begin
        landed++;
      end
    end
    $display("%s: %0d of %0d writes of host %0d reached host %0d, %0d interrupt writes of vector %0d, %s", what,
             landed, WRITES, WRITER, REQUESTER, count, bell_vector(WRITER),
             (interrupt_index < 0) ? "none received" :
             $sformatf("the last at log index %0d, %0d cycles after the event", interrupt_index,
                       env.host[REQUESTER].write_log[interrupt_index].cycle - event_cycle));
    if (count != 1) begin
      kntb_error($sformatf("%s: host %0d received %0d interrupt writes for one doorbell", what, REQUESTER, count));
    end else begin
      foreach (write_targets[n]) begin
        landed_at = arrival(write_targets[n], WRITE_BYTES);
        if (landed_at < 0 || landed_at > interrupt_index) begin
          kntb_error($sformatf("%s: the interrupt write reached host %0d ahead of the write of %0d bytes at %h", what,
                               REQUESTER, WRITE_BYTES, write_targets[n]));
        end
      end
    end
  endtask
endclass

class kntb_test_contain_standin_msix_link extends kntb_test_contain_standin_msix;
  function new();
    super.new(EVENT_LINK_DOWN);
  endfunction
endclass

class kntb_test_contain_standin_msix_hot extends kntb_test_contain_standin_msix;
  function new();
    super.new(EVENT_HOT_RESET);
  endfunction
endclass
