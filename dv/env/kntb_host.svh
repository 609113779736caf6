class kntb_read;
  int port;
  int tag;
  longint unsigned addr;
  int unsigned size;
  kntb_tlp request;
  kntb_cpl_status_e expect_status;
  bit any_error_status;
  bit partial_ok;
  bit status_free;
  bit check_data;
  byte unsigned expect_data[$];
  bit done;
  kntb_cpl_status_e status;
  byte unsigned data[$];
  longint issue_cycle;
  longint done_cycle;
  int unsigned completions;
  int unsigned poisoned_completions;
  longint unsigned next_addr;
  int unsigned remaining;

  function new();
    expect_status = CPL_SC;
    any_error_status = 1'b0;
    partial_ok = 1'b0;
    status_free = 1'b0;
    check_data = 1'b0;
    done = 1'b0;
    status = CPL_SC;
    completions = 0;
    poisoned_completions = 0;
    done_cycle = -1;
  endfunction
endclass

// a read this host answers, in pieces on its read completion boundary
class kntb_cpl_job;
  kntb_tlp request;
  longint ready_cycle;
  longint unsigned current;
  int unsigned remaining;
  longint unsigned dw_start;
  longint unsigned dw_end;
  byte unsigned snapshot[$];
  kntb_cpl_status_e status;
  bit poisoned;
  bit stop_after_first;
  bit zero_length;
endclass

class kntb_host extends kntb_host_if;
  int port;
  kntb_controller controller;
  logic [ID_W-1:0] requester_id;
  logic [ID_W-1:0] completer_id;
  byte unsigned memory[longint unsigned];

  // completer knobs
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned cpl_piece_max;
  int unsigned split_percent;
  int unsigned cpl_queue_limit;
  int unsigned cpl_interleave_window;
  kntb_cpl_status_e status_for_addr[longint unsigned];
  // answer latency of the read at this dw address, in place of the random one
  int unsigned latency_for_addr[longint unsigned];
  bit poison_for_addr[longint unsigned];
  // a piece that starts at this byte address is poisoned
  bit poison_piece_at[longint unsigned];
  // after the first piece of a read at this dw address: an error status for the rest, or nothing more
  kntb_cpl_status_e status_after_first[longint unsigned];
  bit stop_after_first[longint unsigned];
  bit ignore_addr[longint unsigned];
  longint unsigned ignore_from;
  int unsigned ignore_percent;
  // reads answered with UR or CA, and reads whose completions are poisoned, at random
  int unsigned error_percent;
  int unsigned poison_percent;
  kntb_tlp ignored_reads[$];
  bit answer_newest_first;
  bit record_writes;
  bit record_reads;

  // between its own reset event and the release of its port the host ignores what it receives
  bit contained;

  // requester state
  kntb_read outstanding[int];
  // reads sent under another requester ID of the host, by tag
  kntb_read other_id[int];
  int free_tags[$];
  kntb_cpl_job jobs[$];
  kntb_tlp write_log[$];
  kntb_tlp read_log[$];

  // counts
  longint unsigned writes_received;
  longint unsigned write_bytes_received;
  longint unsigned reads_answered;
  longint unsigned completions_received;
  longint unsigned reads_issued;
  longint unsigned reads_completed;
  longint cycle;

  function new(int port, kntb_controller controller);
    this.port = port;
    this.controller = controller;
    requester_id = 16'h0100 * 16'(port + 1);
    completer_id = requester_id;
    latency_min = 20;
    latency_max = 200;
    cpl_piece_max = 0;
    split_percent = 50;
    cpl_queue_limit = 2;
    cpl_interleave_window = 8;
    record_writes = 1'b0;
    record_reads = 1'b0;
    answer_newest_first = 1'b0;
    ignore_from = '1;
    ignore_percent = 0;
    error_percent = 0;
    poison_percent = 0;
    contained = 1'b0;
    cycle = 0;
    reset_state();
  endfunction

  function void reset_state();
    outstanding.delete();
    other_id.delete();
    free_tags.delete();
    for (int tag = 0; tag < 256; tag++) begin
      free_tags.push_back(tag);
    end
    jobs.delete();
    write_log.delete();
    read_log.delete();
    writes_received = 0;
    write_bytes_received = 0;
    reads_answered = 0;
    completions_received = 0;
    reads_issued = 0;
    reads_completed = 0;
  endfunction

  function void clear_memory();
    memory.delete();
  endfunction

  virtual function int port_number();
    return port;
  endfunction

  virtual function bit memory_written(longint unsigned addr);
    return memory.exists(addr);
  endfunction

  virtual function byte unsigned memory_byte(longint unsigned addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return memory_fill(port, addr);
  endfunction

  function void set_latency(int unsigned minimum, int unsigned maximum);
    latency_min = minimum;
    latency_max = maximum;
  endfunction

  // header of a memory request covering size bytes from addr; size 0 is a zero-length read
  static function kntb_tlp_hdr_t request_header(kntb_tlp_type_e tlp_type, longint unsigned addr,
                                                int unsigned size, logic [ID_W-1:0] requester_id);
    kntb_tlp_hdr_t hdr;
    longint unsigned dw_addr;
    longint unsigned end_addr;
    longint unsigned dw_end;
    int unsigned dws;

    hdr = '0;
    hdr.tlp_type = tlp_type;
    hdr.requester_id = requester_id;
    dw_addr = addr & ~longint'(3);
    hdr.addr = dw_addr;
    if (size == 0) begin
      hdr.length = 1;
      return hdr;
    end
    end_addr = addr + size;
    dw_end = (end_addr + 3) & ~longint'(3);
    dws = int'((dw_end - dw_addr) / 4);
    hdr.length = LEN_W'(dws);
    for (int i = 0; i < 4; i++) begin
      hdr.first_be[i] = (dw_addr + i >= addr) && (dw_addr + i < end_addr);
    end
    if (dws > 1) begin
      for (int i = 0; i < 4; i++) begin
        hdr.last_be[i] = (dw_end - 4 + i < end_addr);
      end
    end
    return hdr;
  endfunction

  function kntb_tlp make_write(kntb_bar_e bar, longint unsigned offset, byte unsigned data[$]);
    kntb_tlp tlp;
    longint unsigned addr;
    int unsigned lead;
    addr = bar_base(bar) + offset;
    tlp = new();
    tlp.hdr = request_header(TLP_MWR, addr, data.size(), requester_id);
    tlp.bar_hit = bar_hit_of(bar);
    lead = int'(addr & 3);
    for (int i = 0; i < tlp.wire_bytes(); i++) begin
      if (i < lead || i >= lead + data.size()) begin
        tlp.payload.push_back(8'($urandom));
      end else begin
        tlp.payload.push_back(data[i-lead]);
      end
    end
    return tlp;
  endfunction

  function kntb_tlp write(kntb_bar_e bar, longint unsigned offset, byte unsigned data[$]);
    kntb_tlp tlp;
    tlp = make_write(bar, offset, data);
    controller.send(tlp);
    return tlp;
  endfunction

  function kntb_tlp write_dw(kntb_bar_e bar, longint unsigned offset, int unsigned value);
    byte unsigned data[$];
    for (int i = 0; i < 4; i++) begin
      data.push_back(value[8*i+:8]);
    end
    return write(bar, offset, data);
  endfunction

  function bit tag_available();
    return free_tags.size() > 0;
  endfunction

  // issues a read of size bytes (0 for a zero-length read); null when every tag is in use
  function kntb_read read(kntb_bar_e bar, longint unsigned offset, int unsigned size);
    kntb_tlp tlp;
    tlp = new();
    tlp.hdr = request_header(TLP_MRD, bar_base(bar) + offset, size, requester_id);
    tlp.bar_hit = bar_hit_of(bar);
    return issue(tlp);
  endfunction

  // sends a read request that the caller built
  function kntb_read issue(kntb_tlp tlp);
    kntb_read entry;
    if (free_tags.size() == 0) begin
      return null;
    end
    entry = new();
    entry.port = port;
    entry.tag = free_tags.pop_front();
    tlp.hdr.tag = TAG_W'(entry.tag);
    entry.request = tlp;
    entry.addr = tlp.first_byte_addr();
    entry.size = tlp.byte_count();
    entry.next_addr = entry.addr;
    entry.remaining = entry.size;
    entry.issue_cycle = cycle;
    outstanding[entry.tag] = entry;
    reads_issued++;
    controller.send(tlp);
    return entry;
  endfunction

  // a read under another requester ID, with a tag that a read of the host's own ID may also carry
  function kntb_read issue_as(kntb_tlp tlp, logic [ID_W-1:0] id, int tag);
    kntb_read entry;
    if (other_id.exists(tag)) begin
      return null;
    end
    entry = new();
    entry.port = port;
    entry.tag = tag;
    tlp.hdr.requester_id = id;
    tlp.hdr.tag = TAG_W'(tag);
    entry.request = tlp;
    entry.addr = tlp.first_byte_addr();
    entry.size = tlp.byte_count();
    entry.next_addr = entry.addr;
    entry.remaining = entry.size;
    entry.issue_cycle = cycle;
    other_id[tag] = entry;
    reads_issued++;
    controller.send(tlp);
    return entry;
  endfunction

  function int unsigned outstanding_reads();
    return outstanding.num() + other_id.num();
  endfunction

  function bit idle();
    return outstanding.num() == 0 && other_id.num() == 0 && jobs.size() == 0;
  endfunction

  // a tlp the bridge delivered to this host, in arrival order
  function void receive(kntb_tlp tlp);
    if (contained) begin
      return;
    end
    if (tlp.hdr.tlp_type == TLP_MWR && tlp.wire_bytes() > max_payload_bytes(controller.cfg.max_payload)) begin
      kntb_error($sformatf("host %0d received %s above its max payload size", port, tlp.sprint()));
    end
    if (tlp.hdr.tlp_type == TLP_MRD && 4 * tlp.length_dws() > max_read_bytes(controller.cfg.max_read_request)) begin
      kntb_error($sformatf("host %0d received %s above its max read request size", port, tlp.sprint()));
    end

    // 8-bit tags unless the host allows 10-bit ones, and a 10-bit tag never has its upper bits zero
    if (tlp.hdr.tlp_type == TLP_MRD && (tlp.hdr.tag[9:8] != 2'b00) != controller.cfg.tag10_enable) begin
      kntb_error($sformatf("host %0d received %s with tag %h, 10-bit tags %s", port, tlp.sprint(), tlp.hdr.tag,
                           controller.cfg.tag10_enable ? "enabled" : "disabled"));
    end
    case (tlp.hdr.tlp_type)
      TLP_MWR: apply_write(tlp);
      TLP_MRD: accept_read(tlp);
      TLP_CPL, TLP_CPLD: check_completion(tlp);
      default: kntb_error($sformatf("host %0d received an unexpected %s", port, tlp.sprint()));
    endcase
  endfunction

  function void apply_write(kntb_tlp tlp);
    longint unsigned addr;
    int unsigned dws;
    logic [3:0] be;
    addr = longint'(tlp.hdr.addr) & ~longint'(3);
    dws = tlp.length_dws();
    for (int dw = 0; dw < dws; dw++) begin
      if (dw == 0) begin
        be = tlp.hdr.first_be;
      end else if (dw == dws - 1) begin
        be = tlp.hdr.last_be;
      end else begin
        be = 4'hF;
      end
      for (int i = 0; i < 4; i++) begin
        if (be[i]) begin
          memory[addr+4*dw+i] = tlp.payload[4*dw+i];
          write_bytes_received++;
        end
      end
    end
    writes_received++;
    if (record_writes) begin
      write_log.push_back(tlp);
    end
  endfunction

  function void accept_read(kntb_tlp tlp);
    kntb_cpl_job job;
    longint unsigned addr;
    int unsigned latency;
    addr = longint'(tlp.hdr.addr) & ~longint'(3);
    if (ignore_addr.exists(addr) || addr >= ignore_from ||
        (ignore_percent != 0 && kntb_controller::percent(ignore_percent))) begin
      ignored_reads.push_back(tlp);
      return;
    end
    job = new();
    job.request = tlp;
    job.zero_length = (tlp.length_dws() == 1 && tlp.hdr.first_be == 0);
    job.current = tlp.first_byte_addr();
    job.remaining = tlp.byte_count();
    job.dw_start = addr;
    job.dw_end = addr + 4 * tlp.length_dws();
    for (longint unsigned position = job.dw_start; position < job.dw_end; position++) begin
      job.snapshot.push_back(memory_byte(position));
    end
    job.status = status_for_addr.exists(addr) ? status_for_addr[addr] : CPL_SC;
    job.poisoned = poison_for_addr.exists(addr) ||
                   (poison_percent != 0 && kntb_controller::percent(poison_percent));
    if (error_percent != 0 && kntb_controller::percent(error_percent)) begin
      job.status = kntb_controller::percent(50) ? CPL_UR : CPL_CA;
    end
    job.stop_after_first = stop_after_first.exists(addr);
    if (record_reads) begin
      read_log.push_back(tlp);
    end
    latency = (latency_max > latency_min) ? $urandom_range(latency_max, latency_min) : latency_min;
    if (latency_for_addr.exists(addr)) begin
      latency = latency_for_addr[addr];
    end
    job.ready_cycle = cycle + latency;
    jobs.push_back(job);
  endfunction

  // next completion piece of a job; returns 1 when the job is finished
  function bit next_piece(kntb_cpl_job job);
    kntb_tlp tlp;
    longint unsigned piece_start;
    longint unsigned byte_end;
    longint unsigned piece_end;
    longint unsigned first_boundary;
    longint unsigned last_boundary;
    int unsigned rcb;
    int unsigned limit;
    int unsigned choices;
    int unsigned dws;
    bit final_piece;

    tlp = new();
    tlp.hdr.requester_id = job.request.hdr.requester_id;
    tlp.hdr.tag = job.request.hdr.tag;
    tlp.hdr.completer_id = completer_id;
    tlp.hdr.tc = job.request.hdr.tc;
    tlp.hdr.attr = job.request.hdr.attr;
    tlp.hdr.byte_count = BC_W'(job.remaining);
    tlp.hdr.lower_addr = LA_W'(job.current);
    tlp.hdr.cpl_status = job.status;

    if (job.status != CPL_SC) begin
      tlp.hdr.tlp_type = TLP_CPL;
      controller.send(tlp);
      return 1'b1;
    end

    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.poisoned = job.poisoned || poison_piece_at.exists(job.current);
    piece_start = job.current & ~longint'(3);
    if (job.zero_length) begin
      piece_end = job.dw_end;
      final_piece = 1'b1;
    end else begin
      rcb = rcb_bytes(controller.cfg);
      limit = max_payload_bytes(controller.cfg.max_payload);
      if (cpl_piece_max != 0 && cpl_piece_max < limit) begin
        limit = cpl_piece_max;
      end
      byte_end = job.current + job.remaining;
      first_boundary = (job.current / rcb + 1) * rcb;
      last_boundary = ((piece_start + limit) / rcb) * rcb;
      if (last_boundary >= byte_end) begin
        last_boundary = ((byte_end - 1) / rcb) * rcb;
      end
      final_piece = (job.dw_end - piece_start <= limit);
      if (first_boundary > last_boundary) begin
        if (!final_piece) begin
          kntb_error($sformatf("host %0d cannot split a completion of %0d bytes into pieces of %0d", port,
                               job.remaining, limit));
        end
        final_piece = 1'b1;
      end else if (final_piece && kntb_controller::percent(split_percent)) begin
        final_piece = 1'b0;
      end
      if (final_piece) begin
        piece_end = job.dw_end;
      end else begin
        choices = int'((last_boundary - first_boundary) / rcb);
        piece_end = last_boundary;
        if (kntb_controller::percent(split_percent)) begin
          piece_end = first_boundary + rcb * $urandom_range(choices);
        end
      end
    end

    dws = int'((piece_end - piece_start) / 4);
    tlp.hdr.length = LEN_W'(dws);
    for (longint unsigned position = piece_start; position < piece_start + 4 * dws; position++) begin
      tlp.payload.push_back(job.snapshot[position-job.dw_start]);
    end
    controller.send(tlp);
    if (final_piece || job.stop_after_first) begin
      return 1'b1;
    end
    job.remaining -= int'(piece_end - job.current);
    job.current = piece_end;
    if (status_after_first.exists(job.dw_start)) begin
      job.status = status_after_first[job.dw_start];
    end
    return 1'b0;
  endfunction

  // one cycle of the completer: a piece of a random ready job
  function void step(longint now);
    int ready[$];
    int window;
    int pick;
    cycle = now;
    if (jobs.size() == 0 || controller.pending_class_count(CLS_CPL) >= cpl_queue_limit) begin
      return;
    end
    window = (jobs.size() < cpl_interleave_window) ? jobs.size() : cpl_interleave_window;
    for (int i = 0; i < window; i++) begin
      if (jobs[i].ready_cycle <= now) begin
        ready.push_back(i);
      end
    end
    if (ready.size() == 0) begin
      return;
    end
    pick = answer_newest_first ? ready[ready.size()-1] : ready[$urandom_range(ready.size() - 1)];
    if (next_piece(jobs[pick])) begin
      jobs.delete(pick);
      reads_answered++;
    end
  endfunction

  function void check_completion(kntb_tlp tlp);
    kntb_read entry;
    int unsigned delivered;
    int unsigned skip;
    int unsigned rcb;
    int tag;
    string where;

    completions_received++;
    tag = int'(tlp.hdr.tag);
    where = $sformatf("host %0d completion %s", port, tlp.sprint());
    if (tlp.hdr.requester_id != requester_id && other_id.exists(tag) &&
        tlp.hdr.requester_id == other_id[tag].request.hdr.requester_id) begin
      entry = other_id[tag];
    end else if (!outstanding.exists(tag) || tlp.hdr.requester_id != outstanding[tag].request.hdr.requester_id) begin
      kntb_error($sformatf("%s: no read of this host has that requester ID and tag", where));
      return;
    end else begin
      entry = outstanding[tag];
    end
    entry.completions++;
    if (tlp.hdr.poisoned) begin
      entry.poisoned_completions++;
    end
    if (tlp.hdr.completer_id != controller.cfg.bdf) begin
      kntb_error($sformatf("%s: completer %h, expected the bridge function %h", where, tlp.hdr.completer_id,
                           controller.cfg.bdf));
    end
    if (int'(tlp.hdr.byte_count) != entry.remaining) begin
      kntb_error($sformatf("%s: byte count %0d, %0d bytes still due", where, tlp.hdr.byte_count, entry.remaining));
    end
    if (tlp.hdr.lower_addr != LA_W'(entry.next_addr)) begin
      kntb_error($sformatf("%s: lower address %h, expected %h", where, tlp.hdr.lower_addr, LA_W'(entry.next_addr)));
    end

    if (tlp.hdr.cpl_status != CPL_SC) begin
      if (tlp.hdr.tlp_type != TLP_CPL) begin
        kntb_error($sformatf("%s: an error completion carries data", where));
      end
      if (tlp.hdr.cpl_status != entry.expect_status && !entry.status_free &&
          !(entry.any_error_status && entry.expect_status != CPL_SC)) begin
        kntb_error($sformatf("%s: status %s, expected %s", where, tlp.hdr.cpl_status.name(),
                             entry.expect_status.name()));
      end
      finish_read(entry, tlp.hdr.cpl_status);
      return;
    end

    if (tlp.hdr.tlp_type != TLP_CPLD) begin
      kntb_error($sformatf("%s: a successful completion without data", where));
      finish_read(entry, CPL_SC);
      return;
    end
    if (entry.expect_status != CPL_SC && !entry.status_free && !entry.partial_ok) begin
      kntb_error($sformatf("%s: data, expected status %s", where, entry.expect_status.name()));
    end
    if (tlp.wire_bytes() > max_payload_bytes(controller.cfg.max_payload)) begin
      kntb_error($sformatf("%s: %0d bytes exceed the max payload of this host", where, tlp.wire_bytes()));
    end

    skip = int'(tlp.hdr.lower_addr[1:0]);
    delivered = tlp.wire_bytes() - skip;
    if (delivered > entry.remaining) begin
      delivered = entry.remaining;
    end
    for (int i = 0; i < delivered; i++) begin
      entry.data.push_back(tlp.payload[skip+i]);
      if (entry.check_data && entry.size > 0 && tlp.payload[skip+i] != entry.expect_data[entry.data.size()-1]) begin
        kntb_error($sformatf("%s: byte at %h is %02h, expected %02h", where, entry.next_addr + i,
                             tlp.payload[skip+i], entry.expect_data[entry.data.size()-1]));
        entry.check_data = 1'b0;
      end
    end
    entry.remaining -= delivered;
    entry.next_addr += delivered;
    if (entry.remaining == 0) begin
      finish_read(entry, CPL_SC);
      return;
    end
    rcb = rcb_bytes(controller.cfg);
    if (entry.next_addr % rcb != 0) begin
      kntb_error($sformatf("%s: a piece that is not the last ends at %h, off the read completion boundary", where,
                           entry.next_addr));
    end
  endfunction

  function void finish_read(kntb_read entry, kntb_cpl_status_e status);
    entry.status = status;
    entry.done = 1'b1;
    entry.done_cycle = cycle;
    if (other_id.exists(entry.tag) && other_id[entry.tag] == entry) begin
      other_id.delete(entry.tag);
    end else begin
      outstanding.delete(entry.tag);
      free_tags.push_back(entry.tag);
    end
    reads_completed++;
  endfunction
endclass
