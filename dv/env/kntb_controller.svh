class kntb_controller;
  localparam int unsigned HDR_INC_MAX = (1 << HDR_CREDIT_INC_W) - 1;
  localparam int unsigned DATA_INC_MAX = (1 << DATA_CREDIT_INC_W) - 1;

  virtual kntb_port_if vif;
  int port;

  // receive side knobs
  int unsigned two_start_percent;
  int unsigned idle_percent;
  int unsigned gap_percent;
  bit in_order;

  // transmit side knobs
  int unsigned ready_percent;
  int unsigned tx_hdr_capacity[NUM_CLASSES];
  int unsigned tx_data_capacity[NUM_CLASSES];
  bit tx_hdr_infinite[NUM_CLASSES];
  bit tx_data_infinite[NUM_CLASSES];
  int unsigned consume_percent[NUM_CLASSES];
  int unsigned return_percent[NUM_CLASSES];
  bit withhold[NUM_CLASSES];
  int unsigned credit_start_delay;

  // port events and configuration
  kntb_port_cfg_t cfg;
  bit link_up;
  bit hot_reset;
  bit flr_pulse;
  int unsigned flr_done_count;

  // receive side state
  kntb_tlp pending[NUM_CLASSES][$];
  longint pending_order[NUM_CLASSES][$];
  longint next_order;
  kntb_tlp rx_current;
  int unsigned rx_offset;
  longint unsigned rx_hdr_avail[NUM_CLASSES];
  longint unsigned rx_data_avail[NUM_CLASSES];
  longint unsigned rx_hdr_total[NUM_CLASSES];
  longint unsigned rx_data_total[NUM_CLASSES];
  longint first_credit_cycle;
  longint unsigned rx_beats;
  longint unsigned rx_two_start_beats;
  longint unsigned rx_credit_wait[NUM_CLASSES];
  // highest receive credits held since reset, the level that every idle port returns to
  longint unsigned advertised_hdr[NUM_CLASSES];
  longint unsigned advertised_data[NUM_CLASSES];
  longint last_credit_cycle;
  // from a port event to its release the controller starts again from zero, so credits returned in the cycles
  // before the fence took hold are void
  bit credits_void;
  // the controller goes on sending after a port event with the credits it held, and starts again from zero at
  // the release
  bit keep_credits;

  // transmit side state
  kntb_beat_monitor tx_monitor;
  kntb_tlp sink[NUM_CLASSES][$];
  longint unsigned return_hdr[NUM_CLASSES];
  longint unsigned return_data[NUM_CLASSES];
  longint signed bridge_hdr_avail[NUM_CLASSES];
  longint signed bridge_data_avail[NUM_CLASSES];
  bit initial_granted;
  longint reset_release_cycle;
  // grants driven in the release cycle reach the second rising edge with rst_n high, where the
  // synchronized reset still holds the bridge
  localparam int unsigned LOST_GRANT_CYCLES = 1;
  int unsigned lost_grants;
  // A link down or hot reset restarts the flow control: the bridge's credits are void, the tlps that start in
  // the cycles before its transmit stop are discarded, and the initial credits are granted again once the link
  // is up, from the second cycle after both have ended and never before cycle 9 of the event.
  localparam int unsigned RESTART_STOP_CYCLES = 8;
  localparam int unsigned RESTART_GRANT_CYCLES = 9;
  bit link_hold_driven;
  // tlps at the front of each sink that a link reset discarded, whose consumption returns no credit
  int unsigned void_hdr[NUM_CLASSES];
  // tlps of each class started and finished on the transmit side, so those in flight at a link reset are known
  longint unsigned tx_started[NUM_CLASSES];
  longint unsigned tx_finished[NUM_CLASSES];
  longint restart_cycle;
  longint relink_cycle;
  bit tx_ready_now;
  int unsigned credit_violations;

  // measurement of the transmit side
  longint unsigned tx_beats;
  longint last_tx_cycle;
  bit measuring;
  kntb_class_e measure_class;
  int unsigned measure_units;
  longint unsigned measure_cycles;
  longint unsigned credit_cycles;
  longint unsigned credit_beats;
  longint unsigned measure_bytes[NUM_CLASSES];

  function new(virtual kntb_port_if vif, int port);
    this.vif = vif;
    this.port = port;
    two_start_percent = 50;
    idle_percent = 0;
    gap_percent = 0;
    in_order = 1'b0;
    ready_percent = 100;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tx_hdr_capacity[c] = 64;
      tx_data_capacity[c] = (c == CLS_NP) ? 64 : 1024;
      tx_hdr_infinite[c] = 1'b0;
      tx_data_infinite[c] = 1'b0;
      consume_percent[c] = 100;
      return_percent[c] = 100;
      withhold[c] = 1'b0;
    end
    credit_start_delay = $urandom_range(64, 4);
    cfg = '0;
    cfg.bdf = 16'h1000 + 16'(port) * 16'h0100;
    cfg.max_payload = 3'd2;
    cfg.max_read_request = 3'd2;
    cfg.rcb_128 = 1'b0;
    cfg.tag10_enable = 1'b1;
    link_up = 1'b1;
    hot_reset = 1'b0;
    flr_pulse = 1'b0;
    flr_done_count = 0;
    tx_monitor = new($sformatf("port %0d transmit", port), port);
    credit_violations = 0;
    next_order = 0;
    reset_state();
  endfunction

  // state that a global reset clears on both sides of the link
  function void reset_state();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pending[c].delete();
      pending_order[c].delete();
      sink[c].delete();
      rx_hdr_avail[c] = 0;
      rx_data_avail[c] = 0;
      rx_hdr_total[c] = 0;
      rx_data_total[c] = 0;
      return_hdr[c] = 0;
      return_data[c] = 0;
      bridge_hdr_avail[c] = 0;
      bridge_data_avail[c] = 0;
    end
    rx_current = null;
    rx_offset = 0;
    first_credit_cycle = -1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      advertised_hdr[c] = 0;
      advertised_data[c] = 0;
    end
    last_credit_cycle = -1;
    credits_void = 1'b0;
    keep_credits = 1'b0;
    initial_granted = 1'b0;
    reset_release_cycle = -1;
    link_hold_driven = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      void_hdr[c] = 0;
      tx_started[c] = 0;
      tx_finished[c] = 0;
    end
    restart_cycle = -1;
    relink_cycle = -1;
    tx_monitor.reset();
    rx_beats = 0;
    rx_two_start_beats = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rx_credit_wait[c] = 0;
    end
    tx_beats = 0;
    last_tx_cycle = -1;
    measuring = 1'b0;
    measure_class = CLS_P;
    measure_units = 0;
    clear_measurement();
  endfunction

  function void clear_measurement();
    measure_cycles = 0;
    credit_cycles = 0;
    credit_beats = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      measure_bytes[c] = 0;
    end
  endfunction

  function void send(kntb_tlp tlp);
    kntb_class_e cls;
    cls = tlp.tlp_class_of();
    tlp.port = port;
    if (tlp.has_data() && tlp.payload.size() != tlp.wire_bytes()) begin
      kntb_error($sformatf("port %0d: host built %s with %0d payload bytes", port, tlp.sprint(), tlp.payload.size()));
    end
    pending[cls].push_back(tlp);
    pending_order[cls].push_back(next_order);
    next_order++;
  endfunction

  // a reset of the link or function: the partly sent tlp is cut and receive credits start again from zero
  function void restart_rx();
    credits_void = 1'b1;
    if (keep_credits) begin
      return;
    end
    rx_current = null;
    rx_offset = 0;
    credits_void = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rx_hdr_avail[c] = 0;
      rx_data_avail[c] = 0;
    end
  endfunction

  // tlps not started yet are lost, as on a link that goes down
  function void drop_pending();
    if (keep_credits) begin
      return;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pending[c].delete();
      pending_order[c].delete();
    end
  endfunction

  // the release starts the credits of the link again
  function void readmit_rx();
    if (keep_credits) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        rx_hdr_avail[c] = 0;
        rx_data_avail[c] = 0;
      end
    end
    credits_void = 1'b0;
  endfunction

  function int unsigned pending_count();
    return pending[CLS_P].size() + pending[CLS_NP].size() + pending[CLS_CPL].size() + (rx_current != null);
  endfunction

  function int unsigned pending_class_count(kntb_class_e cls);
    return pending[cls].size();
  endfunction

  // counted here from the length, with 0 as 1,024 dws, so that a tlp of 256 data credits waits for all of them
  static function int unsigned credit_data(kntb_tlp tlp);
    return tlp.has_data() ? (tlp.length_dws() + 3) / 4 : 0;
  endfunction

  function bit rx_credit_ok(kntb_tlp tlp);
    kntb_class_e cls;
    cls = tlp.tlp_class_of();
    return rx_hdr_avail[cls] >= 1 && rx_data_avail[cls] >= credit_data(tlp);
  endfunction

  // oldest head that has credits; reads and completions never pass an older posted write
  function int choose_class();
    int best;
    longint best_order;
    longint posted_order;
    best = -1;
    best_order = 0;
    posted_order = (pending[CLS_P].size() > 0) ? pending_order[CLS_P][0] : -1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pending[c].size() == 0) begin
        continue;
      end
      if (c != CLS_P && posted_order >= 0 && posted_order < pending_order[c][0]) begin
        continue;
      end
      if (best < 0 || pending_order[c][0] < best_order) begin
        if (rx_credit_ok(pending[c][0])) begin
          best = c;
          best_order = pending_order[c][0];
        end else if (in_order) begin
          return -1;
        end
      end
    end
    return best;
  endfunction

  function kntb_tlp take_next();
    int cls;
    kntb_tlp tlp;
    cls = choose_class();
    if (cls < 0) begin
      return null;
    end
    tlp = pending[cls].pop_front();
    void'(pending_order[cls].pop_front());
    rx_hdr_avail[cls] -= 1;
    rx_data_avail[cls] -= credit_data(tlp);
    return tlp;
  endfunction

  static function bit percent(int unsigned chance);
    return ($urandom_range(99) < chance);
  endfunction

  // places up to 64 payload bytes of the current tlp from byte start; returns the end byte
  function int unsigned place_payload(ref kntb_beat_t data, input int unsigned start);
    int unsigned count;
    count = rx_current.payload.size() - rx_offset;
    if (count > BEAT_BYTES - start) begin
      count = BEAT_BYTES - start;
    end
    for (int i = 0; i < count; i++) begin
      data[8*(start+i)+:8] = rx_current.payload[rx_offset+i];
    end
    rx_offset += count;
    if (rx_offset == rx_current.payload.size()) begin
      rx_current = null;
    end
    return start + count;
  endfunction

  // starts a tlp in a slot and returns the byte where its part of the beat ends
  function int unsigned start_in_slot(kntb_tlp tlp, int slot, longint cycle, ref kntb_beat_t data,
                                      ref logic [NUM_SLOTS-1:0] sop, ref kntb_tlp_hdr_t [NUM_SLOTS-1:0] hdr,
                                      ref kntb_bar_hit_t [NUM_SLOTS-1:0] bar_hit);
    tlp.start_cycle = cycle;
    sop[slot] = 1'b1;
    hdr[slot] = tlp.hdr;
    bar_hit[slot] = tlp.bar_hit;
    if (!tlp.has_data()) begin
      return (slot + 1) * SLOT_BYTES;
    end
    rx_current = tlp;
    rx_offset = 0;
    return place_payload(data, slot * SLOT_BYTES);
  endfunction

  // one receive beat, driven for the next rising edge
  function void drive_rx(longint cycle);
    kntb_beat_t data;
    logic [NUM_SLOTS-1:0] sop;
    kntb_tlp_hdr_t [NUM_SLOTS-1:0] hdr;
    kntb_bar_hit_t [NUM_SLOTS-1:0] bar_hit;
    int unsigned end_byte;
    bit valid;
    kntb_tlp tlp;

    data = '0;
    sop = '0;
    hdr = '0;
    bar_hit = '0;
    valid = 1'b0;
    end_byte = 0;

    if (!vif.rst_n || !link_up) begin
      rx_current = null;
    end else if (rx_current != null) begin
      if (!percent(gap_percent)) begin
        valid = 1'b1;
        end_byte = place_payload(data, 0);
        if (rx_current == null && end_byte <= SLOT_BYTES && percent(two_start_percent)) begin
          tlp = take_next();
          if (tlp != null) begin
            void'(start_in_slot(tlp, 1, cycle, data, sop, hdr, bar_hit));
          end
        end
      end
    end else if (!percent(idle_percent)) begin
      tlp = take_next();
      if (tlp != null) begin
        valid = 1'b1;
        end_byte = start_in_slot(tlp, 0, cycle, data, sop, hdr, bar_hit);
        if (rx_current == null && end_byte <= SLOT_BYTES && percent(two_start_percent)) begin
          tlp = take_next();
          if (tlp != null) begin
            void'(start_in_slot(tlp, 1, cycle, data, sop, hdr, bar_hit));
          end
        end
      end
    end

    // cycles in which a head waited for receive credits
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pending[c].size() > 0 && !rx_credit_ok(pending[c][0])) begin
        rx_credit_wait[c]++;
      end
    end

    if (valid) begin
      rx_beats++;
      if (sop[1]) begin
        rx_two_start_beats++;
      end
    end
    vif.rx_valid = valid;
    vif.rx_data = data;
    vif.rx_sop = sop;
    vif.rx_hdr = hdr;
    vif.rx_bar_hit = bar_hit;
  endfunction

  // transmit credits and ready, driven for the next rising edge
  function void drive_tx(longint cycle);
    kntb_credit_inc_t [NUM_CLASSES-1:0] grant;
    kntb_credit_infinite_t [NUM_CLASSES-1:0] infinite;
    int unsigned hdr_inc;
    int unsigned data_inc;
    bit hold;
    bit granting;

    grant = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      infinite[c].hdr = tx_hdr_infinite[c];
      infinite[c].data = tx_data_infinite[c];
    end

    if (!vif.rst_n) begin
      tx_ready_now = 1'b0;
    end else begin
      hold = !link_up || hot_reset;
      if (hold && !link_hold_driven) begin
        restart_cycle = cycle;
        relink_cycle = -1;
        initial_granted = 1'b0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          return_hdr[c] = 0;
          return_data[c] = 0;
          bridge_hdr_avail[c] = 0;
          bridge_data_avail[c] = 0;
          void_hdr[c] = sink[c].size() + int'(tx_started[c] - tx_finished[c]);
        end
      end
      if (!hold && link_hold_driven) begin
        relink_cycle = cycle;
      end
      link_hold_driven = hold;
      if (restart_cycle < 0) begin
        granting = reset_release_cycle >= 0 && cycle >= reset_release_cycle + credit_start_delay;
      end else begin
        granting = relink_cycle >= 0 && cycle > relink_cycle && cycle >= relink_cycle + credit_start_delay &&
                   cycle >= restart_cycle + RESTART_GRANT_CYCLES;
      end
      if (!initial_granted && granting) begin
        initial_granted = 1'b1;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          return_hdr[c] += tx_hdr_capacity[c];
          return_data[c] += tx_data_capacity[c];
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (withhold[c] || !percent(return_percent[c])) begin
          continue;
        end
        // the bridge ignores increments until the initial credits after a link reset
        if (restart_cycle >= 0 && !initial_granted) begin
          continue;
        end
        hdr_inc = (return_hdr[c] > HDR_INC_MAX) ? HDR_INC_MAX : int'(return_hdr[c]);
        data_inc = (return_data[c] > DATA_INC_MAX) ? DATA_INC_MAX : int'(return_data[c]);
        return_hdr[c] -= hdr_inc;
        return_data[c] -= data_inc;
        grant[c].hdr = HDR_CREDIT_INC_W'(hdr_inc);
        grant[c].data = DATA_CREDIT_INC_W'(data_inc);
        if (cycle <= reset_release_cycle + LOST_GRANT_CYCLES - 1) begin
          // taken by a rising edge while the bridge logic is still in reset, so it is lost and
          // granted again
          return_hdr[c] += hdr_inc;
          return_data[c] += data_inc;
          lost_grants++;
        end else begin
          bridge_hdr_avail[c] += hdr_inc;
          bridge_data_avail[c] += data_inc;
        end
      end
      tx_ready_now = percent(ready_percent);
    end

    vif.tx_ready = tx_ready_now;
    vif.tx_credit = grant;
    vif.tx_credit_infinite = infinite;
    vif.port_cfg = cfg;
    vif.link_up = link_up;
    vif.hot_reset = hot_reset;
    vif.flr = flr_pulse;
    flr_pulse = 1'b0;
  endfunction

  // credits the bridge holds toward this host, as this side counts them
  function bit bridge_has_credit(kntb_class_e cls, int unsigned data_units);
    bit hdr_ok;
    bit data_ok;
    hdr_ok = tx_hdr_infinite[cls] || bridge_hdr_avail[cls] >= 1;
    data_ok = tx_data_infinite[cls] || bridge_data_avail[cls] >= data_units;
    return hdr_ok && data_ok;
  endfunction

  // receive credits returned by the bridge in this cycle
  function void sample_rx_credit(longint cycle);
    kntb_credit_inc_t [NUM_CLASSES-1:0] inc;
    if (vif.flr_done === 1'b1) begin
      flr_done_count++;
    end
    inc = vif.rx_credit;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (inc[c].hdr == 0 && inc[c].data == 0) begin
        continue;
      end
      if (!vif.rst_n) begin
        kntb_error($sformatf("port %0d cycle %0d: receive credits returned while in reset", port, cycle));
        continue;
      end
      if (first_credit_cycle < 0) begin
        first_credit_cycle = cycle;
      end
      rx_hdr_total[c] += inc[c].hdr;
      rx_data_total[c] += inc[c].data;
      if (credits_void) begin
        continue;
      end
      rx_hdr_avail[c] += inc[c].hdr;
      rx_data_avail[c] += inc[c].data;
      last_credit_cycle = cycle;
      if (rx_hdr_avail[c] > advertised_hdr[c]) begin
        advertised_hdr[c] = rx_hdr_avail[c];
      end
      if (rx_data_avail[c] > advertised_data[c]) begin
        advertised_data[c] = rx_data_avail[c];
      end
    end
  endfunction

  // transmit beat taken in this cycle; tlps it completed go to done
  function void sample_tx(longint cycle, ref kntb_tlp done[$]);
    kntb_tlp finished[$];
    kntb_class_e cls;
    int unsigned units;

    if (!vif.rst_n) begin
      if (vif.tx_valid === 1'b1) begin
        kntb_error($sformatf("port %0d cycle %0d: transmit valid while in reset", port, cycle));
      end
      return;
    end
    // cycles in which the bridge could send: inside a tlp, or holding credits for the measured one
    if (measuring) begin
      measure_cycles++;
      if (tx_ready_now && (tx_monitor.busy() || bridge_has_credit(measure_class, measure_units))) begin
        credit_cycles++;
        if (vif.tx_valid === 1'b1) begin
          credit_beats++;
        end
      end
    end

    if (vif.tx_valid !== 1'b1 || !tx_ready_now) begin
      if (vif.tx_valid !== 1'b0 && vif.tx_valid !== 1'b1) begin
        kntb_error($sformatf("port %0d cycle %0d: transmit valid is unknown", port, cycle));
      end
      return;
    end
    tx_beats++;
    last_tx_cycle = cycle;

    // credits are charged at the start of each tlp, except for those the controller discards at a link reset
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (vif.tx_sop[slot] !== 1'b1) begin
        continue;
      end
      cls = tlp_class(vif.tx_hdr[slot].tlp_type);
      units = tlp_has_data(vif.tx_hdr[slot].tlp_type) ? int'(data_credits(vif.tx_hdr[slot].length)) : 0;
      tx_started[cls] += 1;
      if (link_hold_driven || (restart_cycle >= 0 && cycle <= restart_cycle + RESTART_STOP_CYCLES)) begin
        void_hdr[cls] += 1;
        continue;
      end
      if (!bridge_has_credit(cls, units)) begin
        credit_violations++;
        kntb_error($sformatf("port %0d cycle %0d: bridge sent %s without credits (%0d headers, %0d data units held)",
                             port, cycle, vif.tx_hdr[slot].tlp_type.name(), bridge_hdr_avail[cls],
                             bridge_data_avail[cls]));
      end
      bridge_hdr_avail[cls] -= 1;
      bridge_data_avail[cls] -= units;
    end

    tx_monitor.take_beat(vif.tx_data, vif.tx_sop, vif.tx_hdr, '0, cycle, finished);
    foreach (finished[i]) begin
      cls = finished[i].tlp_class_of();
      tx_finished[cls] += 1;
      if (measuring) begin
        measure_bytes[cls] += finished[i].payload.size();
      end
      sink[cls].push_back(finished[i]);
      done.push_back(finished[i]);
    end
  endfunction

  // the host frees receive buffer space; returns the tlps it consumed in this cycle
  function void consume(ref kntb_tlp consumed[$]);
    kntb_tlp tlp;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (sink[c].size() == 0 || withhold[c] || !percent(consume_percent[c])) begin
        continue;
      end
      tlp = sink[c].pop_front();
      if (void_hdr[c] > 0) begin
        void_hdr[c] -= 1;
      end else begin
        return_hdr[c] += 1;
        return_data[c] += credit_data(tlp);
      end
      consumed.push_back(tlp);
    end
  endfunction
endclass
