typedef enum int {
  ACTION_DROP,
  ACTION_REGISTER,
  ACTION_POSTED,
  ACTION_READ,
  ACTION_COMPLETION,
  ACTION_LOCAL
} kntb_model_action_e;

// one tlp the bridge is expected to send, with the forms it may take
class kntb_model_expect;
  kntb_tlp choices[$];
  bit [31:0] payload_defined[$];
  bit any_tag;
  bit any_attr;
  bit any_count;
  bit matched;

  function new(kntb_tlp tlp);
    choices.push_back(tlp);
    any_tag = 1'b0;
    any_attr = 1'b0;
    any_count = 1'b0;
    matched = 1'b0;
  endfunction

  function kntb_tlp first();
    return choices[0];
  endfunction

  function string field_diff(kntb_tlp expected, kntb_tlp seen);
    string text;
    kntb_tlp_hdr_t want;
    kntb_tlp_hdr_t got;
    bit [31:0] mask;

    text = "";
    want = expected.hdr;
    got = seen.hdr;
    if (got.tlp_type != want.tlp_type) text = {text, $sformatf(" type %s/%s", want.tlp_type.name(), got.tlp_type.name())};
    if (got.addr != want.addr) text = {text, $sformatf(" addr %h/%h", want.addr, got.addr)};
    if (got.requester_id != want.requester_id) text = {text, $sformatf(" rid %h/%h", want.requester_id, got.requester_id)};
    if (!any_tag && got.tag != want.tag) text = {text, $sformatf(" tag %h/%h", want.tag, got.tag)};
    if (got.length != want.length) text = {text, $sformatf(" len %0d/%0d", want.length, got.length)};
    if (got.first_be != want.first_be) text = {text, $sformatf(" first_be %b/%b", want.first_be, got.first_be)};
    if (got.last_be != want.last_be) text = {text, $sformatf(" last_be %b/%b", want.last_be, got.last_be)};
    if (!any_attr && got.attr != want.attr) text = {text, $sformatf(" attr %b/%b", want.attr, got.attr)};
    if (got.tc != want.tc) text = {text, $sformatf(" tc %0d/%0d", want.tc, got.tc)};
    if (got.poisoned != want.poisoned) text = {text, $sformatf(" poisoned %b/%b", want.poisoned, got.poisoned)};
    if (got.completer_id != want.completer_id) text = {text, $sformatf(" cid %h/%h", want.completer_id, got.completer_id)};
    if (got.cpl_status != want.cpl_status) text = {text, $sformatf(" status %s/%s", want.cpl_status.name(), got.cpl_status.name())};
    if (!any_count && got.byte_count != want.byte_count) text = {text, $sformatf(" bc %0d/%0d", want.byte_count, got.byte_count)};
    if (!any_count && got.lower_addr != want.lower_addr) text = {text, $sformatf(" la %h/%h", want.lower_addr, got.lower_addr)};

    if (seen.payload.size() != expected.payload.size()) begin
      text = {text, $sformatf(" payload bytes %0d/%0d", expected.payload.size(), seen.payload.size())};
    end else begin
      for (int index = 0; index < expected.payload.size(); index++) begin
        mask = (index / 4 < payload_defined.size()) ? payload_defined[index/4] : '1;
        if (((seen.payload[index] ^ expected.payload[index]) & mask[8*(index%4)+:8]) != 0) begin
          text = {text, $sformatf(" payload byte %0d %02h/%02h", index, expected.payload[index], seen.payload[index])};
          break;
        end
      end
    end
    return text;
  endfunction

  // empty when one of the choices equals seen
  function string diff(kntb_tlp seen);
    string text;
    string best;
    best = "";
    foreach (choices[index]) begin
      text = field_diff(choices[index], seen);
      if (text == "") begin
        return "";
      end
      if (index == 0) begin
        best = text;
      end
    end
    return best;
  endfunction

  function bit fits(kntb_tlp seen);
    return diff(seen) == "";
  endfunction
endclass

typedef class kntb_model_item;

// one sub-request of a read, as sent to the destination under a tag of the bridge
class kntb_model_sub;
  kntb_model_item parent;
  int unsigned offset;
  int unsigned bytes;
  bit issued;
  bit [TAG_W-1:0] tag;
  longint issue_cycle;
  int unsigned host_remaining;
  bit host_done;
  longint done_cycle;

  function new(int unsigned offset, int unsigned bytes);
    this.offset = offset;
    this.bytes = bytes;
    parent = null;
    issued = 1'b0;
    tag = '0;
    issue_cycle = 0;
    host_remaining = bytes;
    host_done = 1'b0;
    done_cycle = 0;
  endfunction
endclass

// what one received tlp may turn into
class kntb_model_outcome;
  kntb_model_action_e action;
  int dest;
  kntb_err_code_e error;
  kntb_model_expect pieces[$];
  int unsigned next_piece;
  bit [63:0] translated;

  // a read: one sub-request per piece, issued in any order
  kntb_model_sub subs[$];

  function new(kntb_model_action_e action, int dest, kntb_err_code_e error);
    this.action = action;
    this.dest = dest;
    this.error = error;
    next_piece = 0;
    translated = '0;
  endfunction

  function bit done();
    return next_piece >= pieces.size();
  endfunction

  function bit sends();
    return pieces.size() != 0;
  endfunction

  function bit same_as(kntb_model_outcome other);
    if (action != other.action || dest != other.dest || pieces.size() != other.pieces.size()) begin
      return 1'b0;
    end
    foreach (pieces[index]) begin
      if (!pieces[index].fits(other.pieces[index].first())) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function string describe();
    string text;
    text = $sformatf("%s", action.name());
    if (dest >= 0) begin
      text = {text, $sformatf(" to port %0d", dest)};
    end
    if (error != ERR_NONE) begin
      text = {text, $sformatf(" (%s)", error.name())};
    end
    return text;
  endfunction
endclass

// one tlp received from a host, and what became of it
class kntb_model_item;
  int unsigned serial;
  kntb_tlp tlp;
  int source;
  kntb_model_outcome candidates[$];
  kntb_model_outcome chosen;
  bit retired;
  // a posted write that was sure to leave until a fence of its own port dropped or purged it, the serial that
  // fence got
  int unsigned purge_fence;

  // a non-posted request of the host at source
  bit request;
  int unsigned bytes_requested;
  int unsigned bytes_answered;
  int unsigned error_answers;
  bit answered;
  // a request of a host that may be blocked, whose answer can be discarded
  bit optional;

  // the peer a request that passed its checks was sent toward
  int toward;
  // a request forwarded to dest in sub-requests under tags of the bridge
  int dest;
  bit issued;
  longint issue_cycle;
  bit timed_out;
  bit may_abort;
  // cycle of the error completion that ended a read with sub-requests not yet issued
  longint ended_cycle;
  // earliest cycle at which the bridge can have built its own completion for the request
  longint built_floor;
  kntb_model_sub subs[$];

  // bytes of the read that the destination returned, by offset in the original read
  byte unsigned data[];
  bit data_valid[];
  bit data_poisoned[];
  int unsigned data_serial[];
  kntb_attr_t data_attr[];
  bit [2:0] data_tc[];
  bit [ID_W-1:0] data_completer[];

  // an error status the destination returned for one of the sub-requests, and the offset in the read of
  // the first byte it left unanswered
  bit error_seen;
  int unsigned error_offset;
  bit [7:0] error_statuses;
  int unsigned error_serial;
  kntb_attr_t error_attr;
  bit [ID_W-1:0] error_completer;

  function new(int unsigned serial, kntb_tlp tlp);
    this.serial = serial;
    this.tlp = tlp;
    source = tlp.port;
    chosen = null;
    retired = 1'b0;
    purge_fence = 0;
    request = 1'b0;
    bytes_requested = 0;
    bytes_answered = 0;
    error_answers = 0;
    answered = 1'b0;
    optional = 1'b0;
    toward = -1;
    dest = -1;
    issued = 1'b0;
    issue_cycle = 0;
    timed_out = 1'b0;
    may_abort = 1'b0;
    ended_cycle = 0;
    built_floor = 0;
    error_seen = 1'b0;
    error_offset = 0;
    error_statuses = '0;
    error_serial = 0;
    error_attr = '0;
    error_completer = '0;
  endfunction

  function void size_data(int unsigned bytes);
    data = new[bytes];
    data_valid = new[bytes];
    data_poisoned = new[bytes];
    data_serial = new[bytes];
    data_attr = new[bytes];
    data_tc = new[bytes];
    data_completer = new[bytes];
    foreach (data_valid[index]) begin
      data_valid[index] = 1'b0;
    end
  endfunction

  // bytes the destination still owes over every issued and unissued sub-request
  function int unsigned host_owed();
    int unsigned total;
    total = 0;
    foreach (subs[index]) begin
      total += subs[index].host_done ? 0 : subs[index].host_remaining;
    end
    return total;
  endfunction

  function int unsigned issued_count();
    int unsigned count;
    count = 0;
    foreach (subs[index]) begin
      count += subs[index].issued;
    end
    return count;
  endfunction


  function bit has_drop();
    foreach (candidates[index]) begin
      if (!candidates[index].sends()) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // every remaining candidate sends its tlps to port. A posted write that was partly sent when its pair was
  // purged is not sure, because the egress frees the rest of its head.
  function bit surely_to(int port);
    if (chosen != null && !has_drop()) begin
      return chosen.dest == port && chosen.sends();
    end
    foreach (candidates[index]) begin
      if (candidates[index].dest != port || !candidates[index].sends()) begin
        return 1'b0;
      end
    end
    return candidates.size() != 0;
  endfunction

  function bit may_go_to(int port, kntb_model_action_e action);
    if (chosen != null) begin
      return chosen.dest == port && chosen.action == action && !chosen.done();
    end
    foreach (candidates[index]) begin
      if (candidates[index].dest == port && candidates[index].action == action) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit may_go_to_any_blocked(bit blocked[NUM_PORTS]);
    foreach (candidates[index]) begin
      if (candidates[index].dest >= 0 && blocked[candidates[index].dest] &&
          candidates[index].action inside {ACTION_POSTED, ACTION_READ}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void choose(kntb_model_outcome outcome);
    chosen = outcome;
    candidates.delete();
    candidates.push_back(outcome);
    if (outcome.action == ACTION_READ) begin
      subs = outcome.subs;
      foreach (subs[index]) begin
        subs[index].parent = this;
      end
    end
  endfunction

  function string describe();
    string text;
    text = $sformatf("#%0d %s ->", serial, tlp.sprint());
    foreach (candidates[index]) begin
      text = {text, (index == 0) ? " " : " or ", candidates[index].describe()};
    end
    return text;
  endfunction
endclass
