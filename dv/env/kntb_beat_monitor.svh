class kntb_beat_monitor;
  string name;
  int port;
  bit check_zero_fill;
  int unsigned violations;
  int unsigned fill_violations;
  int unsigned tlp_count;
  longint unsigned beat_count;

  kntb_tlp current;
  int unsigned current_remaining;

  function new(string name, int port);
    this.name = name;
    this.port = port;
    check_zero_fill = 1'b1;
    violations = 0;
    fill_violations = 0;
    tlp_count = 0;
    beat_count = 0;
    current = null;
    current_remaining = 0;
  endfunction

  function void reset();
    current = null;
    current_remaining = 0;
  endfunction

  function bit busy();
    return current != null;
  endfunction

  function void violation(string text, longint cycle);
    violations++;
    kntb_error($sformatf("%s cycle %0d: beat rule broken, %s", name, cycle, text));
  endfunction

  function kntb_tlp start_tlp(kntb_tlp_hdr_t hdr, kntb_bar_hit_t bar_hit, longint cycle);
    kntb_tlp tlp;
    tlp = new();
    tlp.hdr = hdr;
    tlp.bar_hit = bar_hit;
    tlp.port = port;
    tlp.start_cycle = cycle;
    tlp.cycle = cycle;
    return tlp;
  endfunction

  // takes one transferred beat and appends the tlps whose last byte it held
  function void take_beat(kntb_beat_t data, logic [NUM_SLOTS-1:0] sop, kntb_tlp_hdr_t [NUM_SLOTS-1:0] hdr,
                          kntb_bar_hit_t [NUM_SLOTS-1:0] bar_hit, longint cycle, ref kntb_tlp done[$]);
    int unsigned used_end;
    int unsigned position;
    int unsigned take;
    bit [BEAT_BYTES-1:0] used;
    kntb_tlp tlp;

    beat_count++;
    used = '0;
    used_end = 0;

    // continuation of a tlp from earlier beats
    if (current != null) begin
      if (sop[0]) begin
        violation($sformatf("start in slot 0 while %0d bytes of %s are due", current_remaining,
                            current.sprint()), cycle);
        current = null;
      end else begin
        take = (current_remaining > BEAT_BYTES) ? BEAT_BYTES : current_remaining;
        for (int i = 0; i < take; i++) begin
          current.payload.push_back(data[8*i+:8]);
          used[i] = 1'b1;
        end
        used_end = take;
        current_remaining -= take;
        if (current_remaining == 0) begin
          current.cycle = cycle;
          done.push_back(current);
          tlp_count++;
          current = null;
        end
      end
    end

    // slot 0 start
    if (sop[0]) begin
      tlp = start_tlp(hdr[0], bar_hit[0], cycle);
      used_end = SLOT_BYTES;
      if (tlp.has_data()) begin
        take = tlp.wire_bytes();
        if (take > BEAT_BYTES) begin
          take = BEAT_BYTES;
        end
        for (int i = 0; i < take; i++) begin
          tlp.payload.push_back(data[8*i+:8]);
          used[i] = 1'b1;
        end
        if (take > used_end) begin
          used_end = take;
        end
        current_remaining = tlp.wire_bytes() - take;
      end else begin
        current_remaining = 0;
      end
      if (current_remaining == 0) begin
        done.push_back(tlp);
        tlp_count++;
      end else begin
        current = tlp;
      end
    end

    // slot 1 start
    if (sop[1]) begin
      if (used_end > SLOT_BYTES || current != null) begin
        violation($sformatf("start in slot 1 over payload that reaches byte %0d", used_end), cycle);
        current = null;
      end
      tlp = start_tlp(hdr[1], bar_hit[1], cycle);
      if (tlp.has_data()) begin
        take = tlp.wire_bytes();
        if (take > SLOT_BYTES) begin
          take = SLOT_BYTES;
        end
        for (int i = 0; i < take; i++) begin
          tlp.payload.push_back(data[8*(SLOT_BYTES+i)+:8]);
          used[SLOT_BYTES+i] = 1'b1;
        end
        current_remaining = tlp.wire_bytes() - take;
      end else begin
        current_remaining = 0;
      end
      if (current_remaining == 0) begin
        done.push_back(tlp);
        tlp_count++;
      end else begin
        current = tlp;
      end
    end

    if (sop == '0 && used == '0) begin
      violation("valid beat carries neither payload nor a start", cycle);
    end

    // unused bytes are zero
    if (check_zero_fill) begin
      for (position = 0; position < BEAT_BYTES; position++) begin
        if (!used[position] && data[8*position+:8] != 8'h00) begin
          // one report a direction is enough; the rest are counted
          fill_violations++;
          if (fill_violations > 1) begin
            break;
          end
          violation($sformatf("unused byte %0d is %02h, not zero, in a beat with starts %b (%s, %s)", position,
                              data[8*position+:8], sop, hdr[0].tlp_type.name(), hdr[1].tlp_type.name()), cycle);
          break;
        end
      end
    end
  endfunction
endclass
