// host memory is checked at final_check through host[] when the handles are set, and on demand through
// check_memory. The testbench calls set_cycle every cycle, port_event on a link down, hot reset or
// function-level reset, and port_release when management readmits the port.
class kntb_ref_model;
  localparam int unsigned TAG_GENERATION_LSB = 8;
  localparam int unsigned HISTORY_LIMIT = 256;
  localparam int unsigned RECENT_LIMIT = 4096;
  localparam int unsigned ERROR_CODES = 16;
  localparam int unsigned FORBIDDEN_KEPT = 64;
  localparam int unsigned MAX_TLP_PAYLOAD = 512;
  localparam longint CONTAINMENT_LIMIT = 2048;
  // a sub-request granted before the cancel of its ended read reached the egress may still leave after the
  // read's error completion. The specification sets no bound, because the completer's credits can hold it, so
  // this one is a limit of the testbench.
  localparam longint LATE_SUB_CYCLES = 256;
  // one pass over the tracker, by which an error completion may follow the start of a quarantine
  localparam longint QUARANTINE_SLACK = 256;
  // cycles from port_event to the earliest build of a completer abort for a request toward the port that
  // arrived before it: the bridge sees the event two cycles after the pins, and port_event may come one cycle
  // before the pins change
  localparam longint UNAVAILABLE_CYCLES = 1;

  kntb_host_if host[NUM_PORTS];
  kntb_port_cfg_t cfg[NUM_PORTS];
  kntb_model_regs regs;
  kntb_model_memory memory;

  // cycles from the execution of a management write to the reg_write call
  longint lookup_write_window;
  // cycles by which the last beat of a peer's write must precede the header of a request to order the bridge's
  // own completion behind it; a write still in the peer's ingress may be passed
  longint internal_order_margin;
  // a completer abort for a read sent to a host is accepted after this many cycles, three quarters of
  // the shortest completion timeout (50 us), because the timeout tick is a quarter of the period
  longint timeout_floor_cycles;
  // cycles after port_event in which a tlp may still start toward the port: the specification's 8 cycles from
  // the event on the pins, and one more because the testbench may call port_event a cycle before the pins change
  longint contain_grace_cycles;
  // a forwarded completion may be poisoned without poisoned data, when the test injects memory errors
  bit allow_poison;
  // reads toward a fenced port end as the containment rules give, not in data or a CA at will
  bit strict_containment;
  // interrupt writes toward a host are accepted inside the message address window its test opened; their
  // number and order are checked by that test
  bit [63:0] interrupt_base[NUM_PORTS];
  bit [63:0] interrupt_size[NUM_PORTS];
  int unsigned interrupt_writes[NUM_PORTS];
  // pair counters of the register map: payload bytes and tlps each egress sent, by the buffer they came from
  // (the destination itself for the internal source)
  longint unsigned stat_bytes[NUM_PORTS][NUM_PORTS];
  longint unsigned stat_tlps[NUM_PORTS][NUM_PORTS];
  // record failures in failures[] instead of reporting them, for the self-test
  bit count_failures;
  string failures[$];
  int unsigned failure_count;

  longint now;
  int unsigned next_serial;

  kntb_model_regs history[$];
  longint history_cycle[$];
  kntb_model_item recent[$];

  kntb_model_item posted[NUM_PORTS][NUM_PORTS][$];
  kntb_model_item reads[NUM_PORTS][$];
  kntb_model_item requests[NUM_PORTS][$];
  kntb_model_item returns[NUM_PORTS][$];
  kntb_model_sub tags[NUM_PORTS][int unsigned];
  int unsigned delivered[NUM_PORTS][NUM_PORTS];
  kntb_model_outcome forbidden[NUM_PORTS][$];
  int forbidden_source[NUM_PORTS][$];
  bit contained[NUM_PORTS];
  longint contained_cycle[NUM_PORTS];
  // cycles of every port event, because a write can wait in its ingress while any purge walks its buffer
  longint purge_starts[$];
  // serial of the first tlp received after each fence of a port, and the cycle of the fence
  int unsigned fence_serials[NUM_PORTS][$];
  longint fence_cycles[NUM_PORTS][$];
  // serial of the first tlp received after the fence that the last release of a port ended
  int unsigned closed_serial[NUM_PORTS];
  // cycle in which each forwarded completion was received
  longint completion_cycle[int unsigned];
  // the write that behind_purged_write last found, for the report
  kntb_model_item last_purged;
  bit may_block[NUM_PORTS];
  // reads toward a blocked port that reached the bridge before the block, and the cycle by which each must end
  kntb_model_item block_reads[$];
  longint block_deadlines[$];
  int block_ports[$];
  longint block_seen[$];

  int unsigned received_count;
  int unsigned sent_count;
  int unsigned matched_count;
  int unsigned dropped_count;
  int unsigned register_count;
  int unsigned errors_low[NUM_PORTS][ERROR_CODES];
  int unsigned errors_high[NUM_PORTS][ERROR_CODES];

  function new();
    regs = new();
    memory = new();
    lookup_write_window = 64;
    internal_order_margin = 64;
    timeout_floor_cycles = 21562;
    contain_grace_cycles = 9;
    allow_poison = 1'b0;
    strict_containment = 1'b1;
    count_failures = 1'b0;
    failure_count = 0;
    now = 0;
    next_serial = 1;
    received_count = 0;
    sent_count = 0;
    matched_count = 0;
    dropped_count = 0;
    register_count = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      host[port] = null;
      cfg[port] = '0;
      contained[port] = 1'b0;
      contained_cycle[port] = 0;
      closed_serial[port] = 0;
      may_block[port] = 1'b0;
      interrupt_base[port] = '0;
      interrupt_size[port] = '0;
      interrupt_writes[port] = 0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        stat_bytes[other][port] = 0;
        stat_tlps[other][port] = 0;
      end
      for (int source = 0; source < NUM_PORTS; source++) begin
        delivered[port][source] = 0;
      end
      for (int code = 0; code < ERROR_CODES; code++) begin
        errors_low[port][code] = 0;
        errors_high[port][code] = 0;
      end
    end
  endfunction

  function void fail(string text);
    failure_count++;
    if (count_failures) begin
      failures.push_back(text);
    end else begin
      $error("model: %s", text);
    end
  endfunction

  function void set_cycle(longint cycle);
    if (cycle > now) begin
      now = cycle;
      if (block_reads.size() != 0) begin
        check_block_reads();
      end
    end
  endfunction

  function void port_cfg(int port, kntb_port_cfg_t cfg);
    this.cfg[port] = cfg;
  endfunction

  // register writes
  function void reg_write(int view, int unsigned offset, int unsigned data, bit [3:0] be);
    kntb_model_regs previous;
    previous = regs.copy();
    if (view < 0) begin
      void'(regs.mgmt_write(offset, data, be));
    end else begin
      void'(regs.bar0_write(view, kntb_model_regs::MANAGEMENT, offset, data, be));
    end
    if (regs.same_as(previous)) begin
      return;
    end
    history.push_back(previous);
    history_cycle.push_back(now);
    while (history.size() > HISTORY_LIMIT || (history.size() > 0 && history_cycle[0] + 4 * lookup_write_window < now)) begin
      void'(history.pop_front());
      void'(history_cycle.pop_front());
    end
    revisit_recent();
  endfunction

  // expected value, defined bits and response (0 okay, 2 slverr, -1 either) of a management read now
  function int predict_mgmt_read(int unsigned address, output bit [31:0] value, output bit [31:0] defined);
    int response;
    regs.mgmt_read(address, value, defined, response);
    return response;
  endfunction

  // a tlp whose header came shortly before the write may have seen it already
  function void revisit_recent();
    kntb_model_outcome outcome;
    foreach (recent[index]) begin
      if (recent[index].tlp.start_cycle + lookup_write_window < now || recent[index].chosen != null ||
          recent[index].answered) begin
        continue;
      end
      if (recent[index].tlp.bar_hit.bar0) begin
        if (recent[index].tlp.hdr.tlp_type == TLP_MRD) begin
          add_register_choice(recent[index], regs);
        end
        continue;
      end
      if (!(recent[index].tlp.hdr.tlp_type inside {TLP_MRD, TLP_MWR})) begin
        continue;
      end
      outcome = decide(recent[index], regs);
      add_candidate(recent[index], outcome);
    end
  endfunction

  // states the lookup of a tlp with this header cycle may have used
  function void states_for(longint start_cycle, ref kntb_model_regs states[$]);
    states.delete();
    states.push_back(regs);
    foreach (history[index]) begin
      if (history_cycle[index] >= start_cycle) begin
        states.push_back(history[index]);
      end
    end
  endfunction

  // outcome building
  static function int unsigned dws_of(kntb_tlp_hdr_t hdr);
    return (hdr.length == 0) ? 1024 : int'(hdr.length);
  endfunction

  function kntb_tlp local_completion(kntb_tlp request, kntb_cpl_status_e status);
    kntb_tlp tlp;
    tlp = new();
    tlp.port = request.port;
    tlp.hdr.tlp_type = TLP_CPL;
    tlp.hdr.requester_id = request.hdr.requester_id;
    tlp.hdr.tag = request.hdr.tag;
    tlp.hdr.tc = request.hdr.tc;
    tlp.hdr.completer_id = cfg[request.port].bdf;
    tlp.hdr.cpl_status = status;
    tlp.hdr.byte_count = BC_W'(request.byte_count());
    tlp.hdr.lower_addr = LA_W'(request.first_byte_addr());
    return tlp;
  endfunction

  function kntb_model_outcome local_outcome(kntb_tlp request, kntb_cpl_status_e status, kntb_err_code_e error);
    kntb_model_outcome outcome;
    kntb_model_expect wanted;
    outcome = new(ACTION_LOCAL, request.port, error);
    wanted = new(local_completion(request, status));
    wanted.any_attr = 1'b1;
    wanted.any_count = !(request.hdr.tlp_type inside {TLP_MRD, TLP_MRDLK});
    outcome.pieces.push_back(wanted);
    return outcome;
  endfunction

  function kntb_model_outcome posted_outcome(kntb_tlp request, int dest, bit [63:0] translated);
    kntb_model_outcome outcome;
    kntb_model_expect wanted;
    kntb_tlp piece;
    int unsigned total;
    int unsigned piece_bytes;
    int unsigned size;

    outcome = new(ACTION_POSTED, dest, ERR_NONE);
    outcome.translated = translated;
    size = max_payload_bytes(cfg[dest].max_payload);
    total = dws_of(request.hdr) * 4;
    for (int unsigned offset = 0; offset < total; offset += size) begin
      piece_bytes = (total - offset < size) ? total - offset : size;
      piece = new();
      piece.port = dest;
      piece.hdr.tlp_type = TLP_MWR;
      piece.hdr.addr = (offset == 0) ? translated : {translated[63:2], 2'b00} + offset;
      piece.hdr.requester_id = cfg[dest].bdf;
      piece.hdr.length = piece_bytes / 4;
      piece.hdr.first_be = (offset == 0) ? request.hdr.first_be : 4'hF;
      piece.hdr.last_be = (offset + piece_bytes == total) ? request.hdr.last_be : 4'hF;
      if (piece_bytes == 4 && offset != 0) begin
        // a one-dw piece carries its enables in first_be
        piece.hdr.first_be = request.hdr.last_be;
        piece.hdr.last_be = 4'h0;
      end
      piece.hdr.attr = request.hdr.attr;
      piece.hdr.tc = request.hdr.tc;
      piece.hdr.poisoned = request.hdr.poisoned;
      for (int unsigned index = 0; index < piece_bytes; index++) begin
        piece.payload.push_back(request.payload[offset+index]);
      end
      wanted = new(piece);
      outcome.pieces.push_back(wanted);
    end
    return outcome;
  endfunction

  static function int unsigned read_request_bytes(bit [2:0] code);
    return (code > 3'd5) ? 4096 : 128 << code;
  endfunction

  static function int unsigned payload_bytes(bit [2:0] code);
    return (code > 3'd2) ? 512 : 128 << code;
  endfunction

  // a read leaves whole up to the destination's max read request size, and above it in sub-requests that end
  // on addresses aligned to that size
  function kntb_model_outcome read_outcome(kntb_tlp request, int dest, bit [63:0] translated);
    kntb_model_outcome outcome;
    kntb_model_expect wanted;
    kntb_model_sub sub;
    kntb_tlp tlp;
    bit [63:0] base;
    bit [63:0] piece_end;
    int unsigned dws;
    int unsigned limit;
    int unsigned offset;
    int unsigned piece_dws;
    int unsigned dw;

    outcome = new(ACTION_READ, dest, ERR_NONE);
    outcome.translated = translated;
    dws = dws_of(request.hdr);
    limit = read_request_bytes(cfg[dest].max_read_request);
    base = {translated[63:2], 2'b00};
    offset = 0;
    dw = 0;
    while (dw < dws) begin
      if (dws * 4 <= limit) begin
        piece_dws = dws;
      end else begin
        piece_end = ((base + 4 * dw) / limit + 1) * limit;
        piece_dws = int'((piece_end - (base + 4 * dw)) / 4);
        if (piece_dws > dws - dw) begin
          piece_dws = dws - dw;
        end
      end
      tlp = new();
      tlp.port = dest;
      tlp.hdr.tlp_type = TLP_MRD;
      tlp.hdr.addr = (dw == 0) ? translated : base + 4 * dw;
      tlp.hdr.requester_id = cfg[dest].bdf;
      tlp.hdr.length = LEN_W'(piece_dws);
      tlp.hdr.first_be = (dw == 0) ? request.hdr.first_be : 4'hF;
      tlp.hdr.last_be = (dw + piece_dws == dws) ? request.hdr.last_be : 4'hF;
      if (piece_dws == 1 && dws > 1) begin
        // a one-dw sub-request carries its enables in first_be
        tlp.hdr.first_be = (dw == 0) ? request.hdr.first_be : request.hdr.last_be;
        tlp.hdr.last_be = 4'h0;
      end
      tlp.hdr.attr = request.hdr.attr;
      tlp.hdr.tc = request.hdr.tc;
      tlp.hdr.poisoned = request.hdr.poisoned;
      wanted = new(tlp);
      wanted.any_tag = 1'b1;
      outcome.pieces.push_back(wanted);
      sub = new(offset, tlp.byte_count());
      outcome.subs.push_back(sub);
      offset += sub.bytes;
      dw += piece_dws;
    end
    return outcome;
  endfunction

  // the outcome of a request outside bar0 under one register state
  function kntb_model_outcome decide(kntb_model_item item, kntb_model_regs state);
    kntb_tlp tlp;
    bit posted_request;
    int dest;
    bit [63:0] translated;
    kntb_err_code_e error;
    kntb_model_outcome drop;
    int target;

    tlp = item.tlp;
    posted_request = tlp_class(tlp.hdr.tlp_type) == CLS_P;
    if (tlp.hdr.tlp_type inside {TLP_MRD, TLP_MWR} && (tlp.bar_hit.bar2 || tlp.bar_hit.bar4)) begin
      state.lookup(item.source, !tlp.bar_hit.bar2, tlp.hdr.addr, dws_of(tlp.hdr), tlp.hdr.requester_id, dest,
                   translated, error, target);
      if (error == ERR_NONE) begin
        item.toward = dest;
      end
      if (error == ERR_NONE && contained[dest]) begin
        if (posted_request) begin
          drop = new(ACTION_DROP, -1, ERR_NONE);
          return drop;
        end
        return local_outcome(tlp, CPL_CA, ERR_NONE);
      end
      if (error == ERR_NONE) begin
        return posted_request ? posted_outcome(tlp, dest, translated) : read_outcome(tlp, dest, translated);
      end
      if (error == ERR_PARTITION) begin
        remember_forbidden(item, posted_request ? posted_outcome(tlp, target, translated) :
                                                  read_outcome(tlp, target, translated));
      end
    end else begin
      error = ERR_UNSUPPORTED;
    end
    if (posted_request) begin
      drop = new(ACTION_DROP, -1, error);
      return drop;
    end
    return local_outcome(tlp, CPL_UR, error);
  endfunction

  // requests the partition matrix turned away, to name them if they arrive anyway
  function void remember_forbidden(kntb_model_item item, kntb_model_outcome outcome);
    forbidden[outcome.dest].push_back(outcome);
    forbidden_source[outcome.dest].push_back(item.source);
    if (forbidden[outcome.dest].size() > FORBIDDEN_KEPT) begin
      void'(forbidden[outcome.dest].pop_front());
      void'(forbidden_source[outcome.dest].pop_front());
    end
  endfunction

  function void check_forbidden(kntb_tlp t);
    kntb_model_outcome outcome;
    for (int index = 0; index < forbidden[t.port].size(); index++) begin
      outcome = forbidden[t.port][index];
      foreach (outcome.pieces[piece]) begin
        if (outcome.pieces[piece].fits(t)) begin
          fail($sformatf("request from port %0d reached port %0d, which the partition matrix forbids for it: %s",
                         forbidden_source[t.port][index], t.port, t.sprint()));
          return;
        end
      end
    end
  endfunction

  // list upkeep
  static function void insert_sorted(ref kntb_model_item list[$], input kntb_model_item item);
    int position;
    foreach (list[index]) begin
      if (list[index] == item) begin
        return;
      end
    end
    position = list.size();
    while (position > 0 && list[position-1].serial > item.serial) begin
      position--;
    end
    list.insert(position, item);
  endfunction

  static function void remove_item(ref kntb_model_item list[$], input kntb_model_item item);
    foreach (list[index]) begin
      if (list[index] == item) begin
        list.delete(index);
        return;
      end
    end
  endfunction

  function void link(kntb_model_item item, kntb_model_outcome outcome);
    if (outcome.action == ACTION_POSTED) begin
      insert_sorted(posted[item.source][outcome.dest], item);
    end else if (outcome.action == ACTION_READ) begin
      insert_sorted(reads[outcome.dest], item);
    end
  endfunction

  function void unlink(kntb_model_item item);
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      remove_item(posted[item.source][dest], item);
      remove_item(reads[dest], item);
    end
  endfunction

  function void add_candidate(kntb_model_item item, kntb_model_outcome outcome);
    foreach (item.candidates[index]) begin
      if (item.candidates[index].same_as(outcome)) begin
        return;
      end
    end
    foreach (item.candidates[index]) begin
      if (item.candidates[index].action == ACTION_POSTED) begin
        remember_write(item, item.candidates[index], 1'b0);
      end
    end
    item.candidates.push_back(outcome);
    link(item, outcome);
    if (outcome.action == ACTION_POSTED) begin
      remember_write(item, outcome, 1'b0);
    end
  endfunction

  function void choose(kntb_model_item item, kntb_model_outcome outcome);
    if (item.chosen == outcome) begin
      return;
    end
    item.choose(outcome);
    unlink(item);
    if (!outcome.done()) begin
      link(item, outcome);
    end
  endfunction

  function void count_error(int port, kntb_model_item item);
    bit seen[ERROR_CODES];
    bit same;
    foreach (seen[code]) begin
      seen[code] = 1'b0;
    end
    same = 1'b1;
    foreach (item.candidates[index]) begin
      seen[item.candidates[index].error] = 1'b1;
      if (item.candidates[index].error != item.candidates[0].error) begin
        same = 1'b0;
      end
    end
    for (int code = 1; code < ERROR_CODES; code++) begin
      if (seen[code]) begin
        errors_high[port][code]++;
        if (same) begin
          errors_low[port][code]++;
        end
      end
    end
  endfunction

  // bounds on the errors of one code counted for port since reset
  function void expected_errors(int port, kntb_err_code_e code, output int unsigned low, output int unsigned high);
    low = errors_low[port][code];
    high = errors_high[port][code];
  endfunction

  // host memory
  function void remember_write(kntb_model_item item, kntb_model_outcome outcome, bit certain);
    int unsigned total;
    int unsigned dws;
    int unsigned dw;
    bit [3:0] enables;
    bit [63:0] base;

    if (may_block[outcome.dest]) begin
      return;
    end
    dws = dws_of(item.tlp.hdr);
    total = dws * 4;
    base = {outcome.translated[63:2], 2'b00};
    for (int unsigned index = 0; index < total; index++) begin
      dw = index / 4;
      enables = (dw == 0) ? item.tlp.hdr.first_be : (dw == dws - 1) ? item.tlp.hdr.last_be : 4'hF;
      if (!enables[index%4]) begin
        continue;
      end
      memory.write_byte(outcome.dest, item.source, item.serial, base + index, item.tlp.payload[index],
                        certain && !item.tlp.hdr.poisoned, delivered[outcome.dest]);
    end
  endfunction

  function void check_memory(int port, longint unsigned addr, byte unsigned data[]);
    string expected;
    foreach (data[index]) begin
      if (memory.check_byte(port, addr + index, data[index], expected) < 0) begin
        fail($sformatf("host %0d memory at %h holds %02h, expected%s", port, addr + index, data[index], expected));
      end
    end
  endfunction

  function void check_host_memories();
    string expected;
    longint unsigned address;
    longint unsigned number;
    int unsigned mismatches;

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (host[port] == null) begin
        continue;
      end
      mismatches = 0;
      if (memory.pages[port].first(number)) do begin
        for (int unsigned index = 0; index < kntb_model_page::BYTES; index++) begin
          address = (number << PAGE_LOG2) + index;
          if (!memory.tracked(port, address)) begin
            continue;
          end
          if (!host[port].memory_written(address)) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf("host %0d memory at %h was never written, a forwarded write was due", port, address));
            end
            continue;
          end
          if (memory.check_byte(port, address, host[port].memory_byte(address), expected) < 0) begin
            mismatches++;
            if (mismatches <= 4) begin
              fail($sformatf("host %0d memory at %h holds %02h, expected%s", port, address,
                             host[port].memory_byte(address), expected));
            end
          end
        end
      end while (memory.pages[port].next(number));
      if (mismatches > 4) begin
        fail($sformatf("host %0d memory: %0d bytes differ in all", port, mismatches));
      end
    end
  endfunction

  // containment of port x: reads toward x end in their data or in one completer abort, writes toward x
  // and everything host x had sent may be purged, and nothing more reaches host x until it is released
  function void port_event(int port);
    kntb_model_item item;
    kntb_model_outcome drop;

    contained[port] = 1'b1;
    contained_cycle[port] = now;
    purge_starts.push_back(now);
    fence_serials[port].push_back(next_serial);
    fence_cycles[port].push_back(now);
    memory.forget(port);

    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int index = 0; index < requests[source].size(); index++) begin
        item = requests[source][index];
        if (source == port || item.answered) begin
          continue;
        end
        if (item.issued && item.dest == port) begin
          item.may_abort = 1'b1;
        end else if (!item.issued && item.may_go_to(port, ACTION_READ)) begin
          add_candidate(item, local_outcome(item.tlp, CPL_CA, ERR_NONE));
          // a block of the port may have answered the request long before this event
          if (!may_block[port] && item.built_floor < now + UNAVAILABLE_CYCLES) begin
            item.built_floor = now + UNAVAILABLE_CYCLES;
          end
        end
      end
      // a register read of another host may be stamped behind a posted write of x that the purge removes, and
      // then ends in a completer abort
      if (source != port && posted[port][source].size() != 0) begin
        for (int index = 0; index < requests[source].size(); index++) begin
          item = requests[source][index];
          if (!item.answered && item.tlp.bar_hit.bar0 && item.tlp.hdr.tlp_type == TLP_MRD) begin
            add_candidate(item, local_outcome(item.tlp, CPL_CA, ERR_NONE));
          end
        end
      end
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (source != port && dest != port) begin
          continue;
        end
        for (int index = 0; index < posted[source][dest].size(); index++) begin
          item = posted[source][dest][index];
          if (!item.has_drop()) begin
            // a write still in the ingress at the fence is dropped there, and a completion received after it
            // is then treated as one queued behind a purged write, so both cases count
            if (source == port && item.chosen == null) begin
              item.purge_fence = next_serial;
            end
            drop = new(ACTION_DROP, -1, ERR_NONE);
            add_candidate(item, drop);
          end
        end
      end
    end

    // requests of host x need no answer now, though those already queued may still leave before the purge, so
    // they are kept among the reads that may still leave until the purge time has passed
    while (requests[port].size() > 0) begin
      item = requests[port].pop_front();
      item.answered = 1'b1;
      item.ended_cycle = now + CONTAINMENT_LIMIT - LATE_SUB_CYCLES;
      if (!item.has_drop()) begin
        drop = new(ACTION_DROP, -1, ERR_NONE);
        add_candidate(item, drop);
      end
    end
    tags[port].delete();
  endfunction

  function bit has_request(kntb_tlp t);
    foreach (requests[t.port][index]) begin
      if (requests[t.port][index].tlp.hdr.requester_id == t.hdr.requester_id &&
          requests[t.port][index].tlp.hdr.tag == t.hdr.tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a request or write of a contained host leaves only while its purge may still be running
  function void check_purged_source(kntb_model_item item, kntb_tlp t);
    if (contained[item.source] && now > contained_cycle[item.source] + CONTAINMENT_LIMIT) begin
      fail($sformatf("tlp of port %0d sent %0d cycles after its containment: %s", item.source,
                     now - contained_cycle[item.source], t.sprint()));
    end
  endfunction

  function void count_pair(int source, int dest, kntb_tlp t);
    stat_bytes[source][dest] += t.wire_bytes();
    stat_tlps[source][dest]++;
  endfunction

  function void allow_interrupts(int port, bit [63:0] base, bit [63:0] size);
    interrupt_base[port] = base;
    interrupt_size[port] = size;
  endfunction

  // an msi-x write: one dw with all enables from the bridge function, traffic class 0 and no attributes
  function bit interrupt_write(kntb_tlp t);
    if (t.hdr.addr < interrupt_base[t.port] || t.hdr.addr >= interrupt_base[t.port] + interrupt_size[t.port]) begin
      return 1'b0;
    end
    if (t.hdr.length != 1 || t.hdr.first_be != 4'hF || t.hdr.last_be != 4'h0 || t.hdr.tag != 0 || t.hdr.tc != 0 ||
        t.hdr.attr != '0 || t.hdr.requester_id != cfg[t.port].bdf || t.hdr.poisoned) begin
      fail($sformatf("interrupt write to port %0d not in the form the interface specification gives: %s", t.port,
                     t.sprint()));
    end
    interrupt_writes[t.port]++;
    count_pair(t.port, t.port, t);
    return 1'b1;
  endfunction

  // a host that withholds credits may be blocked from now on: requests toward it may end in a completer abort,
  // writes toward it may be dropped, and its own requests may go unanswered
  function void port_may_block(int port);
    kntb_model_item item;
    may_block[port] = 1'b1;
    memory.forget(port);
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int index = 0; index < requests[source].size(); index++) begin
        item = requests[source][index];
        if (source == port) begin
          item.optional = 1'b1;
        end else if (!item.answered) begin
          blocked_outcomes(item);
        end
      end
      for (int index = 0; index < posted[source][port].size(); index++) begin
        blocked_outcomes(posted[source][port][index]);
      end
    end
  endfunction

  // the test has seen host x blocked by this cycle. Every read toward x that reached the bridge before then ends
  // with x's answer or one CA within the containment limit, also when all its sub-requests had left
  function void port_blocked(int port, longint seen_cycle);
    kntb_model_item item;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (source == port) begin
        continue;
      end
      for (int index = 0; index < requests[source].size(); index++) begin
        item = requests[source][index];
        if (item.answered || item.tlp.hdr.tlp_type != TLP_MRD || item.tlp.bar_hit.bar0) begin
          continue;
        end
        if ((item.issued && item.dest == port) || (!item.issued && item.may_go_to(port, ACTION_READ))) begin
          block_reads.push_back(item);
          block_deadlines.push_back(seen_cycle + CONTAINMENT_LIMIT);
          block_ports.push_back(port);
          block_seen.push_back(seen_cycle);
        end
      end
    end
  endfunction

  function void check_block_reads();
    for (int index = block_reads.size() - 1; index >= 0; index--) begin
      if (!block_reads[index].answered && now <= block_deadlines[index]) begin
        continue;
      end
      if (!block_reads[index].answered) begin
        fail($sformatf({"read #%0d of port %0d toward port %0d, outstanding at the block seen at cycle %0d, ",
                        "not ended %0d cycles later (%0d of %0d bytes answered): %s"}, block_reads[index].serial,
                       block_reads[index].source, block_ports[index], block_seen[index], CONTAINMENT_LIMIT,
                       block_reads[index].bytes_answered, block_reads[index].bytes_requested,
                       block_reads[index].describe()));
      end
      block_reads.delete(index);
      block_deadlines.delete(index);
      block_ports.delete(index);
      block_seen.delete(index);
    end
  endfunction

  function bit may_block_toward(kntb_model_item item);
    foreach (item.candidates[index]) begin
      if (item.candidates[index].dest >= 0 && may_block[item.candidates[index].dest] &&
          item.candidates[index].action inside {ACTION_POSTED, ACTION_READ}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the outcomes a block adds to a request or write toward a host that may be blocked
  function void blocked_outcomes(kntb_model_item item);
    kntb_model_outcome drop;
    if (item.request) begin
      if (item.issued && may_block[item.dest]) begin
        item.may_abort = 1'b1;
      end else if (!item.issued && may_block_toward(item)) begin
        add_candidate(item, local_outcome(item.tlp, CPL_CA, ERR_NONE));
      end
    end else if (!item.has_drop()) begin
      drop = new(ACTION_DROP, -1, ERR_NONE);
      add_candidate(item, drop);
    end
  endfunction

  // the host gives up every read it still waits for, as at its own completion timeout, and may send new reads on
  // their tags. A blocked host receives nothing more of a read it sent before the block, so once the host has let
  // such a read go any completion for it is wrong
  function void abandon_requests(int port);
    for (int index = requests[port].size() - 1; index >= 0; index--) begin
      if (!requests[port][index].answered) begin
        requests[port].delete(index);
      end
    end
  endfunction

  function void port_release(int port);
    contained[port] = 1'b0;
    if (fence_serials[port].size() != 0) begin
      closed_serial[port] = fence_serials[port][$];
    end
    revisit_released(port);
  endfunction

  // a write or read toward a port that reached the bridge before the last fence of that port is purged, also
  // when it reaches its queue late, so none of it leaves once the port has been released
  function void check_closed(kntb_model_item item, int dest, kntb_tlp t);
    if (!contained[dest] && item.serial < closed_serial[dest]) begin
      fail($sformatf("#%0d reached port %0d after its release, but arrived before its containment at cycle %0d: %s",
                     item.serial, dest, contained_cycle[dest], t.sprint()));
    end
  endfunction

  // a request or write toward the port whose header came shortly before the release may be looked up after the
  // port became available again, so it may also be forwarded
  function void revisit_released(int port);
    kntb_model_outcome outcome;
    foreach (recent[index]) begin
      if (recent[index].tlp.start_cycle + lookup_write_window < now || recent[index].chosen != null ||
          recent[index].answered || contained[recent[index].source] || recent[index].tlp.bar_hit.bar0 ||
          !(recent[index].tlp.hdr.tlp_type inside {TLP_MRD, TLP_MWR})) begin
        continue;
      end
      outcome = decide(recent[index], regs);
      if (outcome.dest == port && outcome.action inside {ACTION_POSTED, ACTION_READ}) begin
        add_candidate(recent[index], outcome);
      end
    end
  endfunction

  // received tlps
  function void observe_rx(kntb_tlp t);
    kntb_model_item item;

    set_cycle(t.cycle);
    received_count++;
    item = new(next_serial++, t.copy());
    recent.push_back(item);
    while (recent.size() > RECENT_LIMIT ||
           (recent.size() > 0 && recent[0].tlp.start_cycle + lookup_write_window < now)) begin
      void'(recent.pop_front());
    end

    if (contained[t.port]) begin
      dropped_count++;
    end else if (t.hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) begin
      receive_completion(item);
    end else if (t.hdr.tlp_type inside {TLP_MRD, TLP_MWR} && t.bar_hit.bar0) begin
      receive_register_access(item);
    end else begin
      receive_request(item);
    end
  endfunction

  function void receive_request(kntb_model_item item);
    kntb_model_regs states[$];
    kntb_model_outcome outcome;

    states_for(item.tlp.start_cycle, states);
    if (item.tlp.hdr.tlp_type == TLP_OTHER) begin
      outcome = new(ACTION_DROP, -1, ERR_UNSUPPORTED);
      item.candidates.push_back(outcome);
      item.candidates.push_back(local_outcome(item.tlp, CPL_UR, ERR_UNSUPPORTED));
    end else if (item.tlp.has_data() && dws_of(item.tlp.hdr) * 4 > MAX_TLP_PAYLOAD) begin
      // dropped at the receive stage, before any lookup
      outcome = new(ACTION_DROP, -1, ERR_MALFORMED);
      item.candidates.push_back(outcome);
    end else begin
      foreach (states[index]) begin
        outcome = decide(item, states[index]);
        if (index == 0) begin
          item.candidates.push_back(outcome);
          link(item, outcome);
        end else begin
          add_candidate(item, outcome);
        end
      end
    end
    count_error(item.source, item);

    if (item.candidates.size() == 1 && item.candidates[0].action == ACTION_POSTED) begin
      remember_write(item, item.candidates[0], 1'b1);
    end else begin
      foreach (item.candidates[index]) begin
        if (item.candidates[index].action == ACTION_POSTED) begin
          remember_write(item, item.candidates[index], 1'b0);
        end
      end
    end

    if (tlp_class(item.tlp.hdr.tlp_type) != CLS_P) begin
      item.request = 1'b1;
      item.bytes_requested = item.tlp.byte_count();
      requests[item.source].push_back(item);
      if (may_block[item.source]) begin
        item.optional = 1'b1;
      end
      if (may_block[item.source] || item.may_go_to_any_blocked(may_block)) begin
        blocked_outcomes(item);
      end
    end else if (may_block_toward(item)) begin
      blocked_outcomes(item);
    end
    if (tlp_class(item.tlp.hdr.tlp_type) == CLS_P && item.candidates.size() == 1 && !item.candidates[0].sends()) begin
      dropped_count++;
    end
  endfunction

  function void add_register_choice(kntb_model_item item, kntb_model_regs state);
    kntb_tlp choice;
    kntb_model_expect wanted;
    bit [31:0] value;
    bit [31:0] defined;
    bit mapped;

    if (item.candidates.size() == 0 || item.candidates[0].action != ACTION_LOCAL ||
        item.candidates[0].pieces[0].first().hdr.tlp_type != TLP_CPLD) begin
      return;
    end
    wanted = item.candidates[0].pieces[0];
    choice = wanted.first().copy();
    for (int dw = 0; dw < dws_of(item.tlp.hdr); dw++) begin
      state.bar0_read(item.source, item.tlp.hdr.addr[15:0] + 4 * dw, value, defined, mapped);
      for (int lane = 0; lane < 4; lane++) begin
        choice.payload[4*dw+lane] = value[8*lane+:8];
      end
    end
    foreach (wanted.choices[index]) begin
      if (wanted.field_diff(wanted.choices[index], choice) == "") begin
        return;
      end
    end
    wanted.choices.push_back(choice);
  endfunction

  function void receive_register_access(kntb_model_item item);
    kntb_model_regs states[$];
    kntb_model_outcome outcome;
    kntb_model_expect wanted;
    kntb_tlp reply;
    int unsigned dws;
    bit [31:0] value;
    bit [31:0] defined;
    bit [31:0] data;
    bit [3:0] be;
    bit mapped;
    kntb_err_code_e error;
    kntb_err_code_e word_error;

    dws = dws_of(item.tlp.hdr);
    error = ERR_NONE;
    register_count++;

    if (item.tlp.hdr.tlp_type == TLP_MWR) begin
      item.retired = 1'b1;
      if (dws > 2) begin
        outcome = new(ACTION_DROP, -1, ERR_BAR0_ACCESS);
      end else begin
        for (int dw = 0; dw < dws; dw++) begin
          for (int lane = 0; lane < 4; lane++) begin
            data[8*lane+:8] = item.tlp.payload[4*dw+lane];
          end
          be = (dw == 0) ? item.tlp.hdr.first_be : item.tlp.hdr.last_be;
          word_error = regs.bar0_write(item.source, item.source, item.tlp.hdr.addr[15:0] + 4 * dw, data, be);
          foreach (history[index]) begin
            void'(history[index].bar0_write(item.source, item.source, item.tlp.hdr.addr[15:0] + 4 * dw, data, be));
          end
          if (word_error != ERR_NONE) begin
            error = word_error;
          end
        end
        outcome = new(ACTION_REGISTER, -1, error);
      end
      item.choose(outcome);
      count_error(item.source, item);
      return;
    end

    item.request = 1'b1;
    item.bytes_requested = item.tlp.byte_count();
    requests[item.source].push_back(item);
    if (dws > 2) begin
      item.candidates.push_back(local_outcome(item.tlp, CPL_CA, ERR_BAR0_ACCESS));
      count_error(item.source, item);
      return;
    end

    reply = local_completion(item.tlp, CPL_SC);
    reply.hdr.tlp_type = TLP_CPLD;
    reply.hdr.length = dws;
    wanted = new(reply);
    wanted.any_attr = 1'b1;
    for (int dw = 0; dw < dws; dw++) begin
      regs.bar0_read(item.source, item.tlp.hdr.addr[15:0] + 4 * dw, value, defined, mapped);
      if (!mapped) begin
        error = ERR_BAR0_ACCESS;
      end
      for (int lane = 0; lane < 4; lane++) begin
        reply.payload.push_back(value[8*lane+:8]);
      end
      wanted.payload_defined.push_back(defined);
    end
    outcome = new(ACTION_LOCAL, item.source, error);
    outcome.pieces.push_back(wanted);
    item.candidates.push_back(outcome);
    count_error(item.source, item);

    states_for(item.tlp.start_cycle, states);
    foreach (states[index]) begin
      if (index > 0) begin
        add_register_choice(item, states[index]);
      end
    end
  endfunction

  static function int unsigned completion_bytes(kntb_tlp_hdr_t hdr);
    int unsigned room;
    if (hdr.tlp_type != TLP_CPLD) begin
      return 0;
    end
    room = dws_of(hdr) * 4 - hdr.lower_addr[1:0];
    return (hdr.byte_count < room) ? hdr.byte_count : room;
  endfunction

  // a dropped completion counts as unexpected, for certain or only perhaps
  function void drop_completion(kntb_model_item item, bit certain);
    kntb_model_outcome outcome;
    outcome = new(ACTION_DROP, -1, ERR_UNEXPECTED);
    item.candidates.push_back(outcome);
    if (!certain) begin
      outcome = new(ACTION_DROP, -1, ERR_NONE);
      item.candidates.push_back(outcome);
    end
    item.chosen = item.candidates[0];
    item.retired = 1'b1;
    count_error(item.source, item);
    dropped_count++;
  endfunction

  // a completion from the destination of a sub-request: its bytes join the data of the original read
  function void receive_completion(kntb_model_item item);
    kntb_model_outcome malformed;
    kntb_model_sub sub;
    kntb_model_item read;
    kntb_tlp_hdr_t hdr;
    int unsigned tag;
    int unsigned bytes;
    int unsigned start;
    int unsigned skip;

    hdr = item.tlp.hdr;
    tag = hdr.tag;
    if (!tags[item.source].exists(tag)) begin
      drop_completion(item, 1'b1);
      return;
    end
    sub = tags[item.source][tag];
    read = sub.parent;

    // a read that has ended discards what comes after, and an error ends it at the first byte it left
    // unanswered, so data of earlier sub-requests still counts
    start = sub.offset + sub.bytes - sub.host_remaining;
    if (read.answered || (read.error_seen && start >= read.error_offset)) begin
      if (hdr.cpl_status != CPL_SC || completion_bytes(hdr) >= sub.host_remaining) begin
        sub.host_done = 1'b1;
        tags[item.source].delete(tag);
      end
      drop_completion(item, 1'b0);
      return;
    end

    if (hdr.cpl_status != CPL_SC) begin
      sub.host_done = 1'b1;
      tags[item.source].delete(tag);
      read.error_statuses[hdr.cpl_status] = 1'b1;
      if (!read.error_seen || start < read.error_offset) begin
        read.error_offset = start;
        read.error_serial = item.serial;
        read.error_attr = hdr.attr;
        read.error_completer = hdr.completer_id;
      end
      read.error_seen = 1'b1;
      item.chosen = new(ACTION_COMPLETION, read.source, ERR_NONE);
      return;
    end
    if (hdr.tlp_type != TLP_CPLD || hdr.byte_count != sub.host_remaining) begin
      drop_completion(item, 1'b1);
      return;
    end

    // every completion but the last of a sub-request ends on the completer's own boundary; one that does not is
    // dropped as malformed and ends the read as a CA in its place would
    bytes = completion_bytes(hdr);
    if (bytes < sub.host_remaining && (int'(hdr.lower_addr) + bytes) % (cfg[item.source].rcb_128 ? 128 : 64) != 0)
    begin
      sub.host_done = 1'b1;
      sub.done_cycle = now;
      tags[item.source].delete(tag);
      read.error_statuses[CPL_CA] = 1'b1;
      if (!read.error_seen || start < read.error_offset) begin
        read.error_offset = start;
        read.error_serial = item.serial;
        read.error_attr = hdr.attr;
        read.error_completer = hdr.completer_id;
      end
      read.error_seen = 1'b1;
      malformed = new(ACTION_DROP, -1, ERR_MALFORMED);
      item.candidates.push_back(malformed);
      item.chosen = item.candidates[0];
      item.retired = 1'b1;
      count_error(item.source, item);
      dropped_count++;
      return;
    end

    skip = hdr.lower_addr[1:0];
    for (int unsigned index = 0; index < bytes && start + index < read.data.size(); index++) begin
      read.data[start+index] = item.tlp.payload[skip+index];
      read.data_valid[start+index] = 1'b1;
      read.data_poisoned[start+index] = hdr.poisoned;
      read.data_serial[start+index] = item.serial;
      read.data_attr[start+index] = hdr.attr;
      read.data_tc[start+index] = hdr.tc;
      read.data_completer[start+index] = hdr.completer_id;
    end
    completion_cycle[item.serial] = item.tlp.cycle;
    sub.host_remaining -= bytes;
    if (sub.host_remaining == 0) begin
      sub.host_done = 1'b1;
      sub.done_cycle = now;
      tags[item.source].delete(tag);
    end
    item.chosen = new(ACTION_COMPLETION, read.source, ERR_NONE);
  endfunction

  // transmitted tlps
  function void observe_tx(kntb_tlp t);
    set_cycle(t.cycle);
    sent_count++;
    check_tlp_rules(t);
    if (contained[t.port] && t.start_cycle > contained_cycle[t.port] + contain_grace_cycles) begin
      fail($sformatf("tlp started toward port %0d after its containment at cycle %0d: %s", t.port,
                     contained_cycle[t.port], t.sprint()));
      return;
    end
    if ((contained[t.port] || may_block[t.port]) && t.hdr.tlp_type inside {TLP_CPL, TLP_CPLD} &&
        !has_request(t)) begin
      // the host of a contained port has forgotten its reads
      return;
    end
    case (t.hdr.tlp_type)
      TLP_MWR: begin
        if (!interrupt_write(t)) begin
          match_posted(t);
        end
      end
      TLP_MRD: match_read(t);
      TLP_CPL, TLP_CPLD: match_completion(t);
      default: fail($sformatf("unexpected type sent: %s", t.sprint()));
    endcase
  endfunction

  function void check_tlp_rules(kntb_tlp t);
    int unsigned bytes;
    bytes = t.wire_bytes();
    if (t.has_data() && t.payload.size() != bytes) begin
      fail($sformatf("payload of %0d bytes for length %0d: %s", t.payload.size(), t.hdr.length, t.sprint()));
    end
    if (t.has_data() && bytes > max_payload_bytes(cfg[t.port].max_payload)) begin
      fail($sformatf("payload of %0d bytes over the max payload size %0d of port %0d: %s", bytes,
                     max_payload_bytes(cfg[t.port].max_payload), t.port, t.sprint()));
    end
    if (t.hdr.tlp_type inside {TLP_MRD, TLP_MWR} && (t.hdr.addr % 4096) + dws_of(t.hdr) * 4 > 4096) begin
      fail($sformatf("request crosses a 4 KB boundary: %s", t.sprint()));
    end
    if (t.hdr.tlp_type == TLP_MRD) begin
      if (cfg[t.port].tag10_enable && t.hdr.tag[TAG_W-1:TAG_GENERATION_LSB] == 0) begin
        fail($sformatf("10-bit tag with generation 00: %s", t.sprint()));
      end
      if (!cfg[t.port].tag10_enable && t.hdr.tag[TAG_W-1:TAG_GENERATION_LSB] != 0) begin
        fail($sformatf("10-bit tag to a host without 10-bit tags: %s", t.sprint()));
      end
    end
  endfunction

  // a request sent to port that no state of the partition matrix allows
  function void check_partition(kntb_tlp t);
    kntb_model_regs states[$];
    states_for(t.start_cycle - 2 * lookup_write_window, states);
    foreach (states[index]) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (source != t.port && states[index].partition[source][t.port]) begin
          return;
        end
      end
    end
    fail($sformatf("request reached port %0d, which the partition matrix closes to every source: %s", t.port,
                   t.sprint()));
  endfunction

  function void check_posted_ahead(int source, int dest, int unsigned later_serial, kntb_tlp sent, bit relaxed,
                                   bit id_based, bit [15:0] id);
    if (relaxed) begin
      return;
    end
    for (int index = 0; index < posted[source][dest].size(); index++) begin
      kntb_model_item write;
      write = posted[source][dest][index];
      if (write.serial >= later_serial) begin
        break;
      end
      if (!write.surely_to(dest) || (id_based && write.tlp.hdr.requester_id != id)) begin
        continue;
      end
      fail($sformatf("%s passed posted write #%0d of pair %0d->%0d still due: sent %s, write %s",
                     sent.hdr.tlp_type.name(), write.serial, source, dest, sent.sprint(), write.tlp.sprint()));
      return;
    end
  endfunction

  // a write still in its ingress may go either way against a built completion, and while a purge walks the
  // buffer of its port it can wait there until the walk ends, which is within the containment limit
  function bit purge_between(longint arrived, longint built);
    foreach (purge_starts[index]) begin
      if (purge_starts[index] <= built && purge_starts[index] + CONTAINMENT_LIMIT >= arrived) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a CA that stands in for the answer of the peer a request was sent toward follows that peer's writes alone
  function void check_local_order(kntb_model_item request, kntb_tlp sent);
    longint built;
    bit stand_in;
    int peer_port;
    built = (request.built_floor > request.tlp.start_cycle) ? request.built_floor : request.tlp.start_cycle;
    peer_port = request.toward;
    stand_in = sent.hdr.cpl_status == CPL_CA && peer_port >= 0 && peer_port != request.source;
    for (int peer = 0; peer < NUM_PORTS; peer++) begin
      if (peer == request.source || (stand_in && peer != peer_port)) begin
        continue;
      end
      for (int index = 0; index < posted[peer][request.source].size(); index++) begin
        kntb_model_item write;
        write = posted[peer][request.source][index];
        if (write.tlp.cycle + internal_order_margin >= built) begin
          break;
        end
        if (write.surely_to(request.source) && !purge_between(write.tlp.cycle, built)) begin
          fail($sformatf({"bridge completion passed posted write #%0d from port %0d that reached the bridge %0d cycles ",
                          "before the request (built at cycle %0d or later): sent %s, write %s"},
                         write.serial, peer, request.tlp.start_cycle - write.tlp.cycle, built, sent.sprint(),
                         write.tlp.sprint()));
          return;
        end
      end
    end
  endfunction

  // difference between seen and the next tlp of the first candidate of item that sends it to dest
  static function string closest_diff(kntb_model_item item, kntb_model_action_e action, int dest, kntb_tlp seen);
    foreach (item.candidates[index]) begin
      if (item.candidates[index].action == action && item.candidates[index].dest == dest &&
          !item.candidates[index].done()) begin
        return item.candidates[index].pieces[item.candidates[index].next_piece].diff(seen);
      end
    end
    return " (nothing of this kind due)";
  endfunction

  function void match_posted(kntb_tlp t);
    kntb_model_item found;
    kntb_model_outcome found_outcome;
    kntb_model_item blocker;
    kntb_model_item nearest;
    kntb_model_outcome drop;
    bit found_blocked;
    bit purged;
    int dest;

    dest = t.port;
    found = null;
    found_outcome = null;
    blocker = null;
    nearest = null;
    found_blocked = 1'b0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      kntb_model_item source_blocker;
      source_blocker = null;
      for (int index = 0; index < posted[source][dest].size(); index++) begin
        kntb_model_item write;
        kntb_model_outcome hit;
        write = posted[source][dest][index];
        hit = null;
        if (nearest == null) begin
          nearest = write;
        end
        foreach (write.candidates[choice]) begin
          kntb_model_outcome outcome;
          outcome = write.candidates[choice];
          if (outcome.action == ACTION_POSTED && outcome.dest == dest && !outcome.done() &&
              outcome.pieces[outcome.next_piece].fits(t)) begin
            hit = outcome;
            break;
          end
        end
        if (hit != null) begin
          if (found == null || (found_blocked && source_blocker == null) ||
              (found_blocked == (source_blocker != null) && write.serial < found.serial)) begin
            found = write;
            found_outcome = hit;
            found_blocked = source_blocker != null;
            if (found_blocked) begin
              blocker = source_blocker;
            end
          end
          break;
        end
        if (source_blocker == null && (write.surely_to(dest) || (write.chosen != null && !write.has_drop()))) begin
          source_blocker = write;
        end
      end
    end

    if (found == null) begin
      check_partition(t);
      check_forbidden(t);
      if (nearest != null) begin
        fail($sformatf("unexpected write at port %0d: %s, first due is #%0d with diff (want/got)%s", dest,
                       t.sprint(), nearest.serial, closest_diff(nearest, ACTION_POSTED, dest, t)));
      end else begin
        fail($sformatf("unexpected write at port %0d, none due: %s", dest, t.sprint()));
      end
      return;
    end
    if (found_blocked) begin
      fail($sformatf("posted write reordered at port %0d: sent #%0d %s while earlier #%0d of the pair is due: %s",
                     dest, found.serial, t.sprint(), blocker.serial, blocker.tlp.sprint()));
    end

    // the purge frees the rest of a write whose first pieces left after the event, so its drop is kept
    purged = found.has_drop() && (contained[found.source] || contained[dest] || may_block[dest]);
    choose(found, found_outcome);
    if (purged && found_outcome.next_piece + 1 < found_outcome.pieces.size()) begin
      drop = new(ACTION_DROP, -1, ERR_NONE);
      add_candidate(found, drop);
    end
    check_purged_source(found, t);
    check_closed(found, dest, t);
    count_pair(found.source, dest, t);
    found_outcome.pieces[found_outcome.next_piece].matched = 1'b1;
    found_outcome.next_piece++;
    matched_count++;
    if (found_outcome.done()) begin
      found.retired = 1'b1;
      remove_item(posted[found.source][dest], found);
      if (found.serial > delivered[dest][found.source]) begin
        delivered[dest][found.source] = found.serial;
      end
    end
  endfunction

  function void match_read(kntb_tlp t);
    kntb_model_item found;
    kntb_model_outcome found_outcome;
    kntb_model_sub sub;
    int found_piece;
    int dest;

    dest = t.port;
    found = null;
    found_outcome = null;
    found_piece = -1;
    for (int index = reads[dest].size() - 1; index >= 0; index--) begin
      if (reads[dest][index].answered && reads[dest][index].ended_cycle + LATE_SUB_CYCLES < now) begin
        reads[dest].delete(index);
      end
    end
    // reads still open first, then the late sub-requests of ended ones
    for (int index = 0; index < 2 * reads[dest].size() && found == null; index++) begin
      kntb_model_item read;
      read = reads[dest][index % reads[dest].size()];
      if (read.answered != (index >= reads[dest].size())) begin
        continue;
      end
      foreach (read.candidates[choice]) begin
        kntb_model_outcome outcome;
        outcome = read.candidates[choice];
        if (outcome.action != ACTION_READ || outcome.dest != dest) begin
          continue;
        end
        foreach (outcome.pieces[piece]) begin
          if (!outcome.subs[piece].issued && outcome.pieces[piece].fits(t)) begin
            found_piece = piece;
            break;
          end
        end
        if (found_piece >= 0) begin
          found = read;
          found_outcome = outcome;
          break;
        end
      end
    end

    if (found == null) begin
      check_partition(t);
      check_forbidden(t);
      if (reads[dest].size() > 0) begin
        fail($sformatf("unexpected read at port %0d: %s, oldest due is #%0d with diff (want/got)%s", dest,
                       t.sprint(), reads[dest][0].serial, closest_diff(reads[dest][0], ACTION_READ, dest, t)));
      end else begin
        fail($sformatf("unexpected read at port %0d, none due: %s", dest, t.sprint()));
      end
      return;
    end

    if (found.chosen != found_outcome) begin
      choose(found, found_outcome);
      found.size_data(found.bytes_requested);
    end
    sub = found_outcome.subs[found_piece];
    found_outcome.pieces[found_piece].matched = 1'b1;
    found_outcome.next_piece++;
    matched_count++;
    if (found_outcome.done()) begin
      remove_item(reads[dest], found);
    end
    check_purged_source(found, t);
    check_closed(found, dest, t);
    count_pair(found.source, dest, t);
    check_posted_ahead(found.source, dest, found.serial, t, 1'b0, found.tlp.hdr.attr.ido, found.tlp.hdr.requester_id);

    if (tags[dest].exists(t.hdr.tag) && !tags[dest][t.hdr.tag].host_done &&
        !tags[dest][t.hdr.tag].parent.answered &&
        !(tags[dest][t.hdr.tag].parent.error_seen &&
          tags[dest][t.hdr.tag].offset >= tags[dest][t.hdr.tag].parent.error_offset)) begin
      fail($sformatf("tag %h reused at port %0d while #%0d is outstanding: %s", t.hdr.tag, dest,
                     tags[dest][t.hdr.tag].parent.serial, t.sprint()));
    end

    // a timed-out entry stays in quarantine for at least three timeout ticks, so its tag cannot come back
    // sooner while the destination still owes its bytes
    if (tags[dest].exists(t.hdr.tag) && !tags[dest][t.hdr.tag].host_done && tags[dest][t.hdr.tag].parent.timed_out &&
        now - tags[dest][t.hdr.tag].parent.ended_cycle < timeout_floor_cycles - QUARANTINE_SLACK) begin
      fail($sformatf("tag %h reused at port %0d %0d cycles after the timeout of #%0d, inside its quarantine: %s",
                     t.hdr.tag, dest, now - tags[dest][t.hdr.tag].parent.ended_cycle,
                     tags[dest][t.hdr.tag].parent.serial, t.sprint()));
    end
    sub.issued = 1'b1;
    sub.tag = t.hdr.tag;
    sub.issue_cycle = now;
    tags[dest][t.hdr.tag] = sub;
    if (!found.issued) begin
      found.issued = 1'b1;
      found.dest = dest;
      found.issue_cycle = now;
    end
    // a block of the destination may end the read with a completer abort whenever it comes
    if (contained[dest] || may_block[dest]) begin
      found.may_abort = 1'b1;
    end
  endfunction

  // the requester's address of the next byte a completion of read must carry
  static function longint unsigned next_address(kntb_model_item read);
    return read.tlp.first_byte_addr() + read.bytes_answered;
  endfunction

  // what is wrong with t as the next completion of a forwarded read, empty when nothing is
  function string forwarded_problem(kntb_model_item read, kntb_tlp t, output int unsigned last_serial);
    string text;
    longint unsigned address;
    int unsigned remaining;
    int unsigned bytes;
    int unsigned skip;
    int unsigned rcb;
    int unsigned offset;
    bit poisoned;
    bit zero_length;

    text = "";
    last_serial = 0;
    remaining = read.bytes_requested - read.bytes_answered;
    address = next_address(read);
    zero_length = read.tlp.hdr.first_be == 0;
    if (t.hdr.completer_id != cfg[read.source].bdf) text = {text, $sformatf(" cid %h/%h", cfg[read.source].bdf, t.hdr.completer_id)};
    if (t.hdr.byte_count != remaining) text = {text, $sformatf(" bc %0d/%0d", remaining, t.hdr.byte_count)};
    if (t.hdr.lower_addr != LA_W'(address)) text = {text, $sformatf(" la %h/%h", LA_W'(address), t.hdr.lower_addr)};
    if (t.hdr.cpl_status != CPL_SC) begin
      return text;
    end
    if (t.hdr.tlp_type != TLP_CPLD) begin
      return {text, " a successful completion without data"};
    end

    bytes = completion_bytes(t.hdr);
    skip = t.hdr.lower_addr[1:0];
    if (bytes == 0) begin
      return {text, " no payload byte counts"};
    end
    if (t.hdr.byte_count <= dws_of(t.hdr) * 4 - skip && dws_of(t.hdr) * 4 - skip - t.hdr.byte_count >= 4) begin
      text = {text, $sformatf(" %0d dws carry %0d bytes", dws_of(t.hdr), t.hdr.byte_count)};
    end
    rcb = cfg[read.source].rcb_128 ? 128 : 64;
    if (bytes < remaining && (address + bytes) % rcb != 0) begin
      text = {text, $sformatf(" a piece that is not the last ends at %h, off the %0d-byte boundary", address + bytes, rcb)};
    end
    if (address % 4096 + bytes > 4096) begin
      text = {text, $sformatf(" the piece at %h of %0d bytes crosses 4 KB", address, bytes)};
    end
    if (t.hdr.tc != read.tlp.hdr.tc && t.hdr.tc != read.data_tc[read.bytes_answered]) begin
      text = {text, $sformatf(" tc %0d/%0d", read.tlp.hdr.tc, t.hdr.tc)};
    end

    poisoned = 1'b0;
    for (int unsigned index = 0; index < bytes && index < remaining; index++) begin
      offset = read.bytes_answered + index;
      if (!read.data_valid[offset]) begin
        return {text, $sformatf(" byte %0d of the read not yet returned by the destination", offset)};
      end
      poisoned |= read.data_poisoned[offset];
      if (read.data_serial[offset] > last_serial) begin
        last_serial = read.data_serial[offset];
      end
      if (!zero_length && t.payload[skip+index] != read.data[offset]) begin
        text = {text, $sformatf(" payload byte %0d of the read %02h/%02h", offset, read.data[offset],
                                t.payload[skip+index])};
        break;
      end
    end
    if (t.hdr.poisoned != poisoned && !(t.hdr.poisoned && allow_poison)) begin
      text = {text, $sformatf(" poisoned %b/%b", poisoned, t.hdr.poisoned)};
    end
    return text;
  endfunction

  function int unsigned fence_after(int port, int unsigned serial);
    for (int index = 0; index < fence_serials[port].size(); index++) begin
      if (fence_serials[port][index] > serial) begin
        return fence_serials[port][index];
      end
    end
    return 0;
  endfunction

  // whether the completion that brought byte offset of read was stamped behind a posted write of its completer
  // toward the requester that the next fence of the completer purged: 2 surely, 1 perhaps, 0 not. A write that
  // is still due when such a completion leaves has been purged, because the completion could not pass it.
  function int behind_purged_write(kntb_model_item read, int unsigned offset);
    kntb_model_item write;
    int unsigned serial;
    int unsigned fence;
    int result;
    bit certain;

    if (offset >= read.data_valid.size() || !read.data_valid[offset]) begin
      return 0;
    end
    serial = read.data_serial[offset];
    result = 0;
    for (int index = 0; index < posted[read.dest][read.source].size(); index++) begin
      write = posted[read.dest][read.source][index];
      if (write.serial >= serial) begin
        break;
      end
      fence = fence_after(read.dest, write.serial);
      if (!write.has_drop() || fence == 0 || serial >= fence) begin
        continue;
      end

      // a write that may have been dropped before the fence, or partly sent, or that may have gone elsewhere,
      // and a completion that may pass it
      certain = write.purge_fence == fence && write.chosen == null && !read.data_attr[offset].ro &&
                !(read.data_attr[offset].ido && write.tlp.hdr.requester_id != read.data_completer[offset]);
      foreach (write.candidates[choice]) begin
        if (write.candidates[choice].sends() &&
            (write.candidates[choice].action != ACTION_POSTED || write.candidates[choice].dest != read.source)) begin
          certain = 1'b0;
        end
      end
      if (certain) begin
        last_purged = write;
        return 2;
      end
      result = 1;
    end
    return result;
  endfunction

  // a completer abort that only the containment of the destination can explain must answer a byte that the
  // destination did not return before its fence, or one whose completion was stamped behind a purged write. The
  // bytes up to the next read completion boundary of the requester leave in one piece, because a tail that ends
  // off it is joined to the next completion, so any of them decides.
  function bit containment_abort_due(kntb_model_item read);
    longint unsigned first_addr;
    int unsigned limit;
    int unsigned rcb;
    if (!strict_containment || may_block[read.dest]) begin
      return 1'b1;
    end
    rcb = cfg[read.source].rcb_128 ? 128 : 64;
    first_addr = read.tlp.first_byte_addr();
    limit = int'(((first_addr + read.bytes_answered) / rcb + 1) * rcb - first_addr);
    if (limit > read.bytes_requested) begin
      limit = read.bytes_requested;
    end
    for (int unsigned offset = read.bytes_answered; offset < limit; offset++) begin
      if (offset >= read.data_valid.size() || !read.data_valid[offset] || !queued_completion(read, offset) ||
          behind_purged_write(read, offset) != 0) begin
        return 1'b1;
      end
    end
    return read.bytes_answered >= read.bytes_requested;
  endfunction

  // a completion received whole before the fence of its completer is forwarded, also when it then waits in its
  // ingress behind the purge of another port. One whose last beat came after port_event may have been cut by the
  // fence, because the pins change a cycle later and the ingress takes beats for two more cycles.
  function bit queued_completion(kntb_model_item read, int unsigned offset);
    int unsigned serial;
    serial = read.data_serial[offset];
    for (int index = 0; index < fence_serials[read.dest].size(); index++) begin
      if (fence_serials[read.dest][index] > serial) begin
        return completion_cycle.exists(serial) && completion_cycle[serial] < fence_cycles[read.dest][index];
      end
    end
    return 1'b1;
  endfunction

  // an error completion of a forwarded read is due after an error status from the destination, after a
  // timeout of an outstanding sub-request, or after containment of the destination
  function string error_problem(kntb_model_item read, kntb_tlp t);
    bit timeout_due;
    string text;
    int unsigned last_serial;

    text = forwarded_problem(read, t, last_serial);
    if (t.hdr.tlp_type != TLP_CPL) begin
      text = {text, " an error completion carries data"};
    end
    timeout_due = 1'b0;
    // a sub-request whose last bytes arrived after its timeout was due may have timed out before they came
    foreach (read.subs[index]) begin
      if (read.subs[index].issued && now - read.subs[index].issue_cycle >= timeout_floor_cycles &&
          (!read.subs[index].host_done ||
           read.subs[index].done_cycle - read.subs[index].issue_cycle >= timeout_floor_cycles)) begin
        timeout_due = 1'b1;
      end
    end
    if (!read.error_statuses[t.hdr.cpl_status] &&
        !(t.hdr.cpl_status == CPL_CA && (timeout_due || read.may_abort))) begin
      text = {text, $sformatf(" status %s, no such error due", t.hdr.cpl_status.name())};
    end else if (!read.error_statuses[t.hdr.cpl_status] && !timeout_due && !containment_abort_due(read)) begin
      text = {text, $sformatf(" CA, but byte %0d of the read came from port %0d in #%0d before its fence behind no purged write",
                              read.bytes_answered, read.dest, read.data_serial[read.bytes_answered])};
    end
    return text;
  endfunction

  // reads that went out with the same sub-requests may have been issued under each other's tags
  function bit same_issue(kntb_model_item first, kntb_model_item second);
    if (first.chosen == null || second.chosen == null || first.subs.size() != second.subs.size() ||
        first.dest != second.dest) begin
      return 1'b0;
    end
    foreach (first.subs[index]) begin
      if (first.subs[index].issued != second.subs[index].issued ||
          first.chosen.pieces[index].first().hdr != second.chosen.pieces[index].first().hdr) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void swap_state(kntb_model_item first, kntb_model_item second);
    kntb_model_item keep;
    keep = new(0, first.tlp);
    keep.subs = first.subs;
    keep.data = first.data;
    keep.data_valid = first.data_valid;
    keep.data_poisoned = first.data_poisoned;
    keep.data_serial = first.data_serial;
    keep.data_attr = first.data_attr;
    keep.data_tc = first.data_tc;
    keep.data_completer = first.data_completer;
    keep.error_seen = first.error_seen;
    keep.error_offset = first.error_offset;
    keep.error_statuses = first.error_statuses;
    keep.error_serial = first.error_serial;
    keep.error_attr = first.error_attr;
    keep.error_completer = first.error_completer;
    move_state(second, first);
    move_state(keep, second);
  endfunction

  static function void move_state(kntb_model_item from, kntb_model_item to);
    to.subs = from.subs;
    foreach (to.subs[index]) begin
      to.subs[index].parent = to;
    end
    to.chosen.subs = to.subs;
    to.data = from.data;
    to.data_valid = from.data_valid;
    to.data_poisoned = from.data_poisoned;
    to.data_serial = from.data_serial;
    to.data_attr = from.data_attr;
    to.data_tc = from.data_tc;
    to.data_completer = from.data_completer;
    to.error_seen = from.error_seen;
    to.error_offset = from.error_offset;
    to.error_statuses = from.error_statuses;
    to.error_serial = from.error_serial;
    to.error_attr = from.error_attr;
    to.error_completer = from.error_completer;
  endfunction

  function bit try_swap(kntb_model_item read, kntb_tlp t);
    kntb_model_item other;
    int unsigned last_serial;
    if (read.bytes_answered != 0) begin
      return 1'b0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < requests[port].size(); index++) begin
        other = requests[port][index];
        if (other == read || !other.issued || other.bytes_answered != 0 || !same_issue(read, other)) begin
          continue;
        end
        swap_state(read, other);
        if ((t.hdr.cpl_status == CPL_SC ? forwarded_problem(read, t, last_serial) : error_problem(read, t)) == "") begin
          return 1'b1;
        end
        swap_state(read, other);
      end
    end
    return 1'b0;
  endfunction

  function void match_completion(kntb_tlp t);
    kntb_model_item request;
    kntb_model_outcome hit;
    string problem;
    int unsigned last_serial;
    int port;
    bit any_request;

    port = t.port;
    any_request = 1'b0;
    for (int index = 0; index < requests[port].size(); index++) begin
      request = requests[port][index];
      if (request.tlp.hdr.requester_id != t.hdr.requester_id || request.tlp.hdr.tag != t.hdr.tag) begin
        continue;
      end
      any_request = 1'b1;

      // the bridge's own answer
      foreach (request.candidates[choice]) begin
        if (request.candidates[choice].action == ACTION_LOCAL && !request.candidates[choice].done() &&
            request.candidates[choice].pieces[0].fits(t)) begin
          hit = request.candidates[choice];
          choose(request, hit);
          hit.pieces[0].matched = 1'b1;
          hit.next_piece = 1;
          matched_count++;
          count_pair(port, port, t);
          check_local_order(request, t);
          answer(request, t);
          return;
        end
      end
      if (!request.issued) begin
        continue;
      end

      // a piece of what the destination returned, or the one error completion of the read
      last_serial = 0;
      if (t.hdr.cpl_status == CPL_SC) begin
        problem = forwarded_problem(request, t, last_serial);
      end else begin
        problem = error_problem(request, t);
      end
      if (problem != "" && try_swap(request, t)) begin
        problem = (t.hdr.cpl_status == CPL_SC) ? forwarded_problem(request, t, last_serial) : "";
      end
      if (problem != "") begin
        fail($sformatf("wrong completion for #%0d at port %0d (want/got)%s: %s", request.serial, port, problem,
                       t.sprint()));
      end
      if (t.hdr.cpl_status == CPL_SC && strict_containment) begin
        check_unmarked(request, t);
      end
      matched_count++;
      count_pair(request.dest, port, t);
      if (t.hdr.cpl_status == CPL_SC) begin
        if (last_serial != 0) begin
          check_posted_ahead(request.dest, port, last_serial, t, request.data_attr[request.bytes_answered].ro,
                             request.data_attr[request.bytes_answered].ido,
                             request.data_completer[request.bytes_answered]);
        end
      end else if (request.error_statuses[t.hdr.cpl_status] && !request.may_abort) begin
        check_posted_ahead(request.dest, port, request.error_serial, t, request.error_attr.ro, request.error_attr.ido,
                           request.error_completer);
      end
      answer(request, t);
      return;
    end

    if (any_request) begin
      for (int index = 0; index < requests[port].size(); index++) begin
        request = requests[port][index];
        if (request.tlp.hdr.requester_id != t.hdr.requester_id || request.tlp.hdr.tag != t.hdr.tag) begin
          continue;
        end
        foreach (request.candidates[choice]) begin
          if (request.candidates[choice].action == ACTION_LOCAL) begin
            fail($sformatf("wrong completion for #%0d at port %0d (want/got)%s: %s", request.serial, port,
                           request.candidates[choice].pieces[0].diff(t), t.sprint()));
            choose(request, request.candidates[choice]);
            request.candidates[choice].next_piece = 1;
            answer(request, t);
            return;
          end
        end
      end
      fail($sformatf("completion at port %0d that no answer was due for: %s", port, t.sprint()));
    end else begin
      fail($sformatf("completion at port %0d for no outstanding request: %s", port, t.sprint()));
    end
  endfunction

  // no byte stamped behind a write that a fence of its completer purged leaves as data
  function void check_unmarked(kntb_model_item request, kntb_tlp t);
    int unsigned bytes;
    bytes = completion_bytes(t.hdr);
    for (int unsigned index = 0; index < bytes && request.bytes_answered + index < request.bytes_requested; index++) begin
      if (behind_purged_write(request, request.bytes_answered + index) == 2) begin
        fail($sformatf("completion for #%0d at port %0d delivers byte %0d of #%0d as data, stamped behind write #%0d (%s) that the fence of port %0d purged: %s",
                       request.serial, t.port, request.bytes_answered + index,
                       request.data_serial[request.bytes_answered + index], last_purged.serial,
                       last_purged.tlp.sprint(), request.dest, t.sprint()));
        return;
      end
    end
  endfunction

  // every request ends in exactly its byte count of good completions or one error completion
  function void answer(kntb_model_item request, kntb_tlp t);
    int unsigned bytes;
    int unsigned remaining;

    remaining = request.bytes_requested - request.bytes_answered;
    if (t.hdr.cpl_status != CPL_SC) begin
      request.error_answers++;
      request.answered = 1'b1;
      request.ended_cycle = now;
      if (request.issued && !request.error_statuses[t.hdr.cpl_status] && !request.may_abort) begin
        request.timed_out = 1'b1;
      end
    end else if (t.hdr.tlp_type != TLP_CPLD) begin
      request.answered = 1'b1;
    end else begin
      bytes = completion_bytes(t.hdr);
      if (bytes > remaining) begin
        bytes = remaining;
      end
      request.bytes_answered += bytes;
      request.answered = request.bytes_answered == request.bytes_requested;
    end
    if (request.answered) begin
      remove_item(requests[request.source], request);
      unlink(request);
      if (t.hdr.cpl_status != CPL_SC && request.chosen != null && request.chosen.action == ACTION_READ &&
          !request.chosen.done()) begin
        insert_sorted(reads[request.dest], request);
      end
    end
  endfunction

  // end of test
  function int unsigned outstanding(bit report);
    bit counted[int unsigned];
    kntb_model_item item;
    int unsigned count;

    count = 0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        for (int index = 0; index < posted[source][dest].size(); index++) begin
          item = posted[source][dest][index];
          if (item.has_drop() || counted.exists(item.serial)) begin
            continue;
          end
          counted[item.serial] = 1'b1;
          count++;
          if (report) begin
            fail($sformatf("posted write never sent: %s", item.describe()));
          end
        end
      end
      for (int index = 0; index < requests[source].size(); index++) begin
        item = requests[source][index];
        if ((item.has_drop() && item.chosen == null) || item.optional) begin
          continue;
        end
        count++;
        if (!report) begin
          continue;
        end
        if (item.issued) begin
          fail($sformatf("request not answered (%0d of %0d bytes, %0d of %0d sub-requests sent to port %0d, first as tag %h, host owes %0d): %s",
                         item.bytes_answered, item.bytes_requested, item.issued_count(), item.subs.size(), item.dest,
                         item.subs[0].tag, item.host_owed(), item.describe()));
        end else begin
          fail($sformatf("request not answered: %s", item.describe()));
        end
      end
    end
    return count;
  endfunction

  function bit idle();
    return outstanding(1'b0) == 0;
  endfunction

  function void final_check();
    int unsigned left;
    left = outstanding(1'b1);
    check_host_memories();
    $display("model: %0d received, %0d sent, %0d predicted, %0d matched, %0d outstanding, %0d dropped, %0d register accesses",
             received_count, sent_count, matched_count + left, matched_count, left, dropped_count, register_count);
    $display("model: %0d bytes of host memory checked, %0d failures", memory.bytes_checked, failure_count);
  endfunction
endclass
