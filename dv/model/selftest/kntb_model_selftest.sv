module kntb_model_selftest;
  import kntb_pkg::*;
  import kntb_model_selftest_pkg::*;

  localparam logic [15:0] BDF[NUM_PORTS] = '{16'h0100, 16'h0200, 16'h0300, 16'h0400};
  localparam logic [2:0] MPS_CODE[NUM_PORTS] = '{3'd1, 3'd0, 3'd2, 3'd0};
  localparam bit TAG10[NUM_PORTS] = '{1'b1, 1'b1, 1'b0, 1'b1};

  localparam logic [63:0] BAR0_BASE = 64'h9000_0000;
  localparam logic [63:0] BAR2_BASE = 64'h8000_0000;
  localparam logic [63:0] BAR4_BASE = 64'hA000_0000;
  localparam logic [63:0] SLOT = 64'h10_0000;
  localparam logic [15:0] HOST_RID = 16'h0008;
  localparam logic [15:0] PEER_RID = 16'h0010;

  localparam kntb_bar_hit_t HIT_NONE = 3'b000;
  localparam kntb_bar_hit_t HIT_BAR0 = 3'b001;
  localparam kntb_bar_hit_t HIT_BAR2 = 3'b010;
  localparam kntb_bar_hit_t HIT_BAR4 = 3'b100;

  localparam kntb_attr_t ATTR_NONE = 3'b000;
  localparam kntb_attr_t ATTR_RO = 3'b010;

  int checks;
  int wrong;

  function automatic bit contains(string text, string word);
    for (int start = 0; start + word.len() <= text.len(); start++) begin
      if (text.substr(start, start + word.len() - 1) == word) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic kntb_ref_model build_model();
    kntb_ref_model model;
    kntb_port_cfg_t cfg;

    model = new();
    model.count_failures = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg = '0;
      cfg.bdf = BDF[port];
      cfg.max_payload = MPS_CODE[port];
      cfg.max_read_request = 3'd2;
      cfg.tag10_enable = TAG10[port];
      model.port_cfg(port, cfg);
    end

    // partition: 0 reaches 1 and 2, 1 and 2 reach 0, nobody reaches 3
    model.reg_write(-1, 'h10, 32'h6, 4'hF);
    model.reg_write(-1, 'h14, 32'h1, 4'hF);
    model.reg_write(-1, 'h18, 32'h1, 4'hF);

    // bar2 windows of host 0
    model.reg_write(0, 'h1808, 32'h0000_0000, 4'hF);
    model.reg_write(0, 'h180C, 32'h0000_0010, 4'hF);
    model.reg_write(0, 'h1810, 32'h2000_0000, 4'hF);
    model.reg_write(0, 'h1814, 32'h0000_0000, 4'hF);
    model.reg_write(0, 'h1818, 32'h3000_0000, 4'hF);
    model.reg_write(0, 'h181C, 32'h0000_0000, 4'hF);
    model.reg_write(0, 'h1824, 32'hE, 4'hF);
    model.set_cycle(1000);
    return model;
  endfunction

  function automatic kntb_tlp request(int port, kntb_tlp_type_e kind, logic [63:0] addr, logic [15:0] rid,
                                      logic [9:0] tag, int dws, logic [3:0] first_be, logic [3:0] last_be,
                                      kntb_bar_hit_t bar, longint cycle, int seed);
    kntb_tlp tlp;
    tlp = new();
    tlp.port = port;
    tlp.hdr.tlp_type = kind;
    tlp.hdr.addr = addr;
    tlp.hdr.requester_id = rid;
    tlp.hdr.tag = tag;
    tlp.hdr.length = dws;
    tlp.hdr.first_be = first_be;
    tlp.hdr.last_be = last_be;
    tlp.bar_hit = bar;
    tlp.cycle = cycle;
    tlp.start_cycle = cycle;
    if (tlp.has_data()) begin
      for (int index = 0; index < 4 * dws; index++) begin
        tlp.payload.push_back(8'((seed + 7 * index) & 'hFF));
      end
    end
    return tlp;
  endfunction

  function automatic kntb_tlp completion(int port, logic [15:0] rid, logic [9:0] tag, logic [15:0] cid,
                                         kntb_cpl_status_e status, int byte_count, int lower_addr, int dws,
                                         longint cycle, int seed);
    kntb_tlp tlp;
    tlp = new();
    tlp.port = port;
    tlp.hdr.tlp_type = (dws == 0) ? TLP_CPL : TLP_CPLD;
    tlp.hdr.requester_id = rid;
    tlp.hdr.tag = tag;
    tlp.hdr.completer_id = cid;
    tlp.hdr.cpl_status = status;
    tlp.hdr.byte_count = byte_count;
    tlp.hdr.lower_addr = lower_addr;
    tlp.hdr.length = dws;
    tlp.cycle = cycle;
    tlp.start_cycle = cycle;
    for (int index = 0; index < 4 * dws; index++) begin
      tlp.payload.push_back(8'((seed + 5 * index) & 'hFF));
    end
    return tlp;
  endfunction

  // a piece of a forwarded write as the interface specification defines it
  function automatic kntb_tlp write_piece(int port, logic [63:0] addr, int dws, logic [3:0] first_be,
                                          logic [3:0] last_be, kntb_tlp original, int offset, longint cycle);
    kntb_tlp tlp;
    tlp = new();
    tlp.port = port;
    tlp.hdr.tlp_type = TLP_MWR;
    tlp.hdr.addr = addr;
    tlp.hdr.requester_id = BDF[port];
    tlp.hdr.length = dws;
    tlp.hdr.first_be = first_be;
    tlp.hdr.last_be = last_be;
    tlp.hdr.attr = original.hdr.attr;
    tlp.hdr.tc = original.hdr.tc;
    tlp.cycle = cycle;
    tlp.start_cycle = cycle;
    for (int index = 0; index < 4 * dws; index++) begin
      tlp.payload.push_back(original.payload[offset+index]);
    end
    return tlp;
  endfunction

  function automatic void check(bit condition, string name);
    checks++;
    if (!condition) begin
      wrong++;
      $display("selftest: check failed: %s", name);
    end
  endfunction

  function automatic void show(kntb_ref_model model);
    foreach (model.failures[index]) begin
      $display("  model reported: %s", model.failures[index]);
    end
  endfunction

  function automatic void expect_clean(kntb_ref_model model, string name);
    check(model.failures.size() == 0, {name, ": no failure reported"});
    if (model.failures.size() != 0) begin
      show(model);
    end
    model.failures.delete();
  endfunction

  function automatic void expect_failure(kntb_ref_model model, string name, string word);
    bit found;
    found = 1'b0;
    foreach (model.failures[index]) begin
      if (contains(model.failures[index], word)) begin
        found = 1'b1;
      end
    end
    check(found, {name, ": reported '", word, "'"});
    if (!found) begin
      show(model);
    end
    model.failures.delete();
  endfunction

  // payload of a completer, the same function of the address within a 1 MB slot on every side
  function automatic byte unsigned pattern(logic [63:0] address);
    return 8'((address[19:0] * 13 + 5) & 'hFF);
  endfunction

  // a completion from host 2 carrying bytes from address (an offset in its slot)
  function automatic kntb_tlp host_data(logic [9:0] tag, int byte_count, logic [63:0] address, int bytes,
                                        longint cycle);
    kntb_tlp tlp;
    int dws;
    dws = (address % 4 + bytes + 3) / 4;
    tlp = completion(2, BDF[2], tag, BDF[2], CPL_SC, byte_count, address[6:0], dws, cycle, 0);
    for (int index = 0; index < 4 * dws; index++) begin
      tlp.payload[index] = pattern((address & ~64'h3) + index);
    end
    return tlp;
  endfunction

  // a completion the bridge forwards to host 0, carrying bytes from address
  function automatic kntb_tlp piece_to(logic [9:0] tag, int byte_count, logic [63:0] address, int bytes,
                                       longint cycle);
    kntb_tlp tlp;
    int dws;
    dws = (address % 4 + bytes + 3) / 4;
    tlp = completion(0, HOST_RID, tag, BDF[0], CPL_SC, byte_count, address[6:0], dws, cycle, 0);
    for (int index = 0; index < 4 * dws; index++) begin
      tlp.payload[index] = pattern((address & ~64'h3) + index);
    end
    return tlp;
  endfunction

  // a 2 KB read from 0x520 toward port 2 (512-byte reads) leaves as five sub-requests
  function automatic kntb_ref_model split_read_model(output kntb_tlp read, output kntb_tlp subs[5]);
    kntb_ref_model model;
    logic [63:0] starts[6] = '{'h520, 'h600, 'h800, 'hA00, 'hC00, 'hD20};
    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h520, HOST_RID, 10'h0A0, 512, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    for (int index = 0; index < 5; index++) begin
      subs[index] = request(2, TLP_MRD, 64'h2000_0000 + starts[index], BDF[2], 10'(8'h40 + index),
                            (starts[index+1] - starts[index]) / 4, 4'hF, 4'hF, HIT_NONE, 1020 + index, 0);
    end
    return model;
  endfunction

  // sub-requests in any order, completions parked until the earlier bytes are in, pieces re-split to the
  // requester's 256-byte payloads on its 64-byte boundary
  function automatic void case_split_read();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp subs[5];
    kntb_tlp whole;
    kntb_tlp wrong;

    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[4-index]);
    end
    expect_clean(model, "split read: five sub-requests in reverse order");

    // the completer answers sub-request 1 first, in two pieces on its boundary
    model.observe_rx(host_data(10'h041, 512, 'h600, 256, 1100));
    model.observe_rx(host_data(10'h041, 256, 'h700, 256, 1101));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h600, 256, 1110));
    expect_failure(model, "split read: parked data sent first", "wrong completion");

    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h041, 512, 'h600, 512, 1100));
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1101));
    model.observe_rx(host_data(10'h042, 512, 'h800, 512, 1102));
    model.observe_rx(host_data(10'h044, 288, 'hC00, 288, 1103));
    model.observe_rx(host_data(10'h043, 512, 'hA00, 128, 1104));
    model.observe_rx(host_data(10'h043, 384, 'hA80, 384, 1105));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    expect_clean(model, "split read: first piece up to the boundary");
    wrong = piece_to(10'h0A0, 2048 - 224, 'h600, 256, 1201);
    wrong.payload[5] ^= 8'h10;
    model.observe_tx(wrong);
    expect_failure(model, "split read: wrong data", "payload byte");
    model.observe_tx(piece_to(10'h0A0, 2048 - 480, 'h700, 192, 1202));
    model.observe_tx(piece_to(10'h0A0, 2048 - 672, 'h7C0, 256, 1203));
    expect_clean(model, "split read: pieces across sub-requests");
    model.observe_tx(piece_to(10'h0A0, 2048 - 928, 'h8C0, 256, 1204));
    model.observe_tx(piece_to(10'h0A0, 2048 - 1184, 'h9C0, 256, 1205));
    model.observe_tx(piece_to(10'h0A0, 2048 - 1440, 'hAC0, 256, 1206));
    model.observe_tx(piece_to(10'h0A0, 2048 - 1696, 'hBC0, 256, 1207));
    model.observe_tx(piece_to(10'h0A0, 2048 - 1952, 'hCC0, 96, 1208));
    expect_clean(model, "split read: last pieces");
    check(model.idle(), "split read: idle after the last piece");

    // a piece that ends off the boundary before the end of the read
    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1100));
    model.observe_rx(host_data(10'h041, 512, 'h600, 512, 1101));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    model.observe_tx(piece_to(10'h0A0, 2048 - 224, 'h600, 144, 1201));
    expect_failure(model, "split read: piece off the boundary", "off the 64-byte boundary");

    // a read sent whole above the max read request size, or cut elsewhere, is caught
    model = split_read_model(read, subs);
    whole = request(2, TLP_MRD, 64'h2000_0520, BDF[2], 10'h040, 512, 4'hF, 4'hF, HIT_NONE, 1020, 0);
    model.observe_tx(whole);
    expect_failure(model, "split read: sent whole", "unexpected read");
    model = split_read_model(read, subs);
    whole = request(2, TLP_MRD, 64'h2000_0520, BDF[2], 10'h040, 128, 4'hF, 4'hF, HIT_NONE, 1020, 0);
    model.observe_tx(whole);
    expect_failure(model, "split read: cut off the aligned address", "unexpected read");
  endfunction

  // an error status on sub-request 2 ends the read with one completion of that status for the bytes not sent
  function automatic void case_split_read_error();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp subs[5];
    kntb_tlp error;

    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1100));
    model.observe_rx(completion(2, BDF[2], 10'h042, BDF[2], CPL_UR, 512, 'h00, 0, 1101, 0));
    model.observe_rx(host_data(10'h041, 512, 'h600, 512, 1102));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    error = completion(0, HOST_RID, 10'h0A0, BDF[0], CPL_CA, 2048 - 224, 'h00, 0, 1201, 0);
    model.observe_tx(error);
    expect_failure(model, "split read error: status other than received", "no such error due");

    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1100));
    model.observe_rx(completion(2, BDF[2], 10'h042, BDF[2], CPL_UR, 512, 'h00, 0, 1101, 0));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    error = completion(0, HOST_RID, 10'h0A0, BDF[0], CPL_UR, 2048 - 224, 'h00, 0, 1201, 0);
    model.observe_tx(error);
    expect_clean(model, "split read error: one UR for the rest");
    model.observe_rx(host_data(10'h041, 512, 'h600, 512, 1202));
    model.observe_tx(piece_to(10'h0A0, 2048 - 224, 'h600, 256, 1210));
    expect_failure(model, "split read error: data after the error", "no outstanding request");
    check(model.idle(), "split read error: idle");
    check(model.errors_high[2][ERR_UNEXPECTED] == 1 && model.errors_low[2][ERR_UNEXPECTED] == 0,
          "split read error: the late data may count as unexpected");

    // the error of a later sub-request comes back before the data of the first, which still leaves ahead of it
    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(completion(2, BDF[2], 10'h042, BDF[2], CPL_UR, 512, 'h00, 0, 1100, 0));
    model.observe_rx(host_data(10'h041, 512, 'h600, 512, 1101));
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1102));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    model.observe_tx(piece_to(10'h0A0, 2048 - 224, 'h600, 256, 1201));
    model.observe_tx(piece_to(10'h0A0, 2048 - 480, 'h700, 256, 1202));
    error = completion(0, HOST_RID, 10'h0A0, BDF[0], CPL_UR, 2048 - 736, 'h00, 0, 1203, 0);
    model.observe_tx(error);
    expect_clean(model, "split read error: earlier data arriving after the error still leaves first");
    check(model.idle(), "split read error: idle after the late earlier data");

    // a UR on the first sub-request ends the read, a sub-request granted before the cancel may still leave
    // shortly after, and one long after is caught
    model = split_read_model(read, subs);
    model.observe_tx(subs[0]);
    model.observe_tx(subs[1]);
    model.observe_rx(completion(2, BDF[2], 10'h040, BDF[2], CPL_UR, 224, 'h20, 0, 1100, 0));
    error = completion(0, HOST_RID, 10'h0A0, BDF[0], CPL_UR, 2048, 'h20, 0, 1201, 0);
    model.observe_tx(error);
    expect_clean(model, "split read error on the head: one UR for the whole read");
    model.set_cycle(1230);
    model.observe_tx(subs[2]);
    expect_clean(model, "split read error on the head: a late sub-request");
    model.set_cycle(1600);
    model.observe_tx(subs[3]);
    expect_failure(model, "split read error on the head: a sub-request long after the end", "unexpected read");

    // timeout of the middle sub-request after the first has been sent
    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1100));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    error = completion(0, HOST_RID, 10'h0A0, BDF[0], CPL_CA, 2048 - 224, 'h00, 0, 2000, 0);
    model.set_cycle(2000);
    model.observe_tx(error);
    expect_failure(model, "split read timeout: too early", "no such error due");
    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1100));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    model.set_cycle(40000);
    error.hdr.byte_count = 2048;
    model.observe_tx(error);
    expect_failure(model, "split read timeout: wrong byte count", "bc");
    model = split_read_model(read, subs);
    foreach (subs[index]) begin
      model.observe_tx(subs[index]);
    end
    model.observe_rx(host_data(10'h040, 224, 'h520, 224, 1100));
    model.observe_tx(piece_to(10'h0A0, 2048, 'h520, 224, 1200));
    model.set_cycle(40000);
    error.hdr.byte_count = 2048 - 224;
    model.observe_tx(error);
    expect_clean(model, "split read timeout: one CA for the rest");
  endfunction

  // no piece but the last of a read ends off the requester's 128-byte boundary, however many reads of the same
  // completer hold tails
  function automatic void case_tails_held();
    kntb_ref_model model;
    kntb_port_cfg_t cfg;
    int reads[2] = '{3, 9};
    foreach (reads[choice]) begin
      model = build_model();
      cfg = model.cfg[0];
      cfg.rcb_128 = 1'b1;
      model.port_cfg(0, cfg);
      for (int k = 0; k < reads[choice]; k++) begin
        model.observe_rx(request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h1000 * k, HOST_RID, 10'(10'h0C0 + k), 64,
                                 4'hF, 4'hF, HIT_BAR2, 1010 + k, 0));
        model.observe_tx(request(2, TLP_MRD, 64'h2000_0000 + 'h1000 * k, BDF[2], 10'(8'h40 + k), 64, 4'hF, 4'hF,
                                 HIT_NONE, 1030 + k, 0));
        model.observe_rx(host_data(10'(8'h40 + k), 256, 'h1000 * k, 64, 1100 + k));
      end
      model.observe_tx(piece_to(10'(10'h0C0 + reads[choice] - 1), 256, 'h1000 * (reads[choice] - 1), 64, 1200));
      expect_failure(model, $sformatf("tails held: an off-boundary piece with %0d tails held", reads[choice]),
                     "off the 128-byte boundary");
    end
  endfunction

  // the tag of a timed-out read whose bytes are still owed comes back only after its quarantine
  function automatic void case_quarantine_reuse();
    kntb_ref_model model;
    kntb_tlp read;
    longint reuse_cycles[2] = '{1500, 25000};
    foreach (reuse_cycles[choice]) begin
      model = build_model();
      read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h100, HOST_RID, 10'h0B0, 16, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
      model.observe_rx(read);
      model.observe_tx(request(2, TLP_MRD, 64'h2000_0100, BDF[2], 10'h050, 16, 4'hF, 4'hF, HIT_NONE, 1020, 0));
      model.set_cycle(30000);
      model.observe_tx(completion(0, HOST_RID, 10'h0B0, BDF[0], CPL_CA, 64, 'h00, 0, 30000, 0));
      expect_clean(model, "quarantine: the timeout");
      read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h300, HOST_RID, 10'h0B1, 16, 4'hF, 4'hF, HIT_BAR2,
                     30000 + reuse_cycles[choice] - 20, 0);
      model.observe_rx(read);
      model.observe_tx(request(2, TLP_MRD, 64'h2000_0300, BDF[2], 10'h050, 16, 4'hF, 4'hF, HIT_NONE,
                               30000 + reuse_cycles[choice], 0));
      if (choice == 0) begin
        expect_failure(model, "quarantine: tag reused inside it", "inside its quarantine");
      end else begin
        expect_clean(model, "quarantine: tag reused after it");
      end
    end
  endfunction

  // poisoned data leaves marked in every piece that holds some of it, and only there
  function automatic void case_poisoned_piece();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp data;
    kntb_tlp piece;

    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h100, HOST_RID, 10'h0B0, 128, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0100, BDF[2], 10'h050, 128, 4'hF, 4'hF, HIT_NONE, 1020, 0));
    model.observe_rx(host_data(10'h050, 512, 'h100, 256, 1100));
    data = host_data(10'h050, 256, 'h200, 256, 1101);
    data.hdr.poisoned = 1'b1;
    model.observe_rx(data);
    model.observe_tx(piece_to(10'h0B0, 512, 'h100, 256, 1200));
    expect_clean(model, "poisoned data: clean piece");
    piece = piece_to(10'h0B0, 256, 'h200, 256, 1201);
    model.observe_tx(piece);
    expect_failure(model, "poisoned data: piece not marked", "poisoned");
  endfunction

  // a host that may be blocked: a read toward it may end in a completer abort, a write toward it may be
  // dropped, and its own read may go unanswered
  function automatic void case_block();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp write;
    kntb_tlp own;

    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h200, HOST_RID, 10'h0C0, 2, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    write = request(0, TLP_MWR, BAR2_BASE + 2 * SLOT + 'h300, HOST_RID, 0, 2, 4'hF, 4'hF, HIT_BAR2, 1011, 3);
    own = request(2, TLP_MRD, BAR2_BASE + 'h100, PEER_RID, 10'h0C1, 1, 4'hF, 4'h0, HIT_BAR2, 1012, 0);
    model.observe_rx(read);
    model.observe_rx(write);
    model.observe_rx(own);
    model.final_check();
    expect_failure(model, "block not announced", "not answered");

    model = build_model();
    model.observe_rx(read);
    model.observe_rx(write);
    model.observe_rx(own);
    model.set_cycle(1020);
    model.port_may_block(2);
    model.observe_tx(completion(0, HOST_RID, 10'h0C0, BDF[0], CPL_CA, 8, 'h00, 0, 1030, 0));
    expect_clean(model, "read toward a blocked host aborted");
    model.final_check();
    expect_clean(model, "write toward a blocked host dropped and its own read unanswered");

    // a read whose only sub-request left before the block still ends within the containment limit of the block
    model = build_model();
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0200, BDF[2], 10'h007, 2, 4'hF, 4'hF, HIT_NONE, 1015, 0));
    model.set_cycle(1020);
    model.port_may_block(2);
    model.port_blocked(2, 1100);
    model.set_cycle(1100 + 2048);
    expect_clean(model, "issued read toward a blocked host open at the limit");
    model.set_cycle(1100 + 2049);
    expect_failure(model, "issued read toward a blocked host open past the limit", "not ended");

    model = build_model();
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0200, BDF[2], 10'h007, 2, 4'hF, 4'hF, HIT_NONE, 1015, 0));
    model.set_cycle(1020);
    model.port_may_block(2);
    model.port_blocked(2, 1100);
    model.observe_tx(completion(0, HOST_RID, 10'h0C0, BDF[0], CPL_CA, 8, 'h00, 0, 3000, 0));
    model.set_cycle(4000);
    expect_clean(model, "issued read toward a blocked host aborted within the limit");
  endfunction

  // interrupt writes inside the opened window, and the pair counters of what was sent
  function automatic void case_interrupts_and_counters();
    kntb_ref_model model;
    kntb_tlp write;
    kntb_tlp msi;

    model = build_model();
    model.allow_interrupts(1, 64'hFEE0_0000, 'h200);
    msi = request(1, TLP_MWR, 64'hFEE0_0010, BDF[1], 0, 1, 4'hF, 4'h0, HIT_NONE, 1010, 9);
    model.observe_tx(msi);
    expect_clean(model, "interrupt write");
    check(model.interrupt_writes[1] == 1 && model.stat_tlps[1][1] == 1 && model.stat_bytes[1][1] == 4,
          "interrupt write counted for the internal source");
    msi.hdr.tc = 3'd2;
    model.observe_tx(msi);
    expect_failure(model, "interrupt write with a traffic class", "interrupt write");
    msi = request(1, TLP_MWR, 64'hFEE0_0400, BDF[1], 0, 1, 4'hF, 4'h0, HIT_NONE, 1012, 9);
    model.observe_tx(msi);
    expect_failure(model, "write outside the window", "unexpected write");

    write = request(0, TLP_MWR, BAR2_BASE + SLOT + 'h1040, HOST_RID, 0, 64, 4'hF, 4'h7, HIT_BAR2, 1020, 3);
    model.observe_rx(write);
    model.observe_tx(write_piece(1, 64'h10_0000_1040, 32, 4'hF, 4'hF, write, 0, 1030));
    model.observe_tx(write_piece(1, 64'h10_0000_10C0, 32, 4'hF, 4'h7, write, 128, 1031));
    expect_clean(model, "counted write");
    check(model.stat_tlps[0][1] == 2 && model.stat_bytes[0][1] == 256, "write pieces counted for their source");
  endfunction

  // a 256-byte write to a port with 128-byte payloads leaves as two pieces
  function automatic void case_write_split();
    kntb_ref_model model;
    kntb_tlp write;
    byte unsigned data[];

    model = build_model();
    write = request(0, TLP_MWR, BAR2_BASE + SLOT + 'h1040, HOST_RID, 0, 64, 4'hF, 4'h7, HIT_BAR2, 1010, 3);
    write.hdr.tc = 3'd2;
    write.hdr.attr = ATTR_RO;
    model.observe_rx(write);
    check(!model.idle(), "write split: model waits for the pieces");
    model.observe_tx(write_piece(1, 64'h10_0000_1040, 32, 4'hF, 4'hF, write, 0, 1020));
    model.observe_tx(write_piece(1, 64'h10_0000_10C0, 32, 4'hF, 4'h7, write, 128, 1021));
    expect_clean(model, "write split");
    check(model.idle(), "write split: idle after both pieces");

    data = new[4];
    data = '{write.payload[0], write.payload[1], write.payload[2], write.payload[3]};
    model.check_memory(1, 64'h10_0000_1040, data);
    expect_clean(model, "write split memory");
    data[2] = data[2] ^ 8'h01;
    model.check_memory(1, 64'h10_0000_1040, data);
    expect_failure(model, "write split memory", "memory");

    // the last dw of the write has its byte 3 disabled and stays unchecked
    data = new[1];
    data[0] = 8'hEE;
    model.check_memory(1, 64'h10_0000_113F, data);
    expect_clean(model, "write split disabled byte");
    model.final_check();
    expect_clean(model, "write split final");
  endfunction

  function automatic void case_wrong_payload();
    kntb_ref_model model;
    kntb_tlp write;
    kntb_tlp piece;

    model = build_model();
    write = request(0, TLP_MWR, BAR2_BASE + SLOT, HOST_RID, 0, 2, 4'hF, 4'hF, HIT_BAR2, 1010, 9);
    model.observe_rx(write);
    piece = write_piece(1, 64'h10_0000_0000, 2, 4'hF, 4'hF, write, 0, 1020);
    piece.payload[5] = piece.payload[5] ^ 8'h80;
    model.observe_tx(piece);
    expect_failure(model, "wrong payload", "unexpected write");
    model.final_check();
    expect_failure(model, "wrong payload final", "never sent");
  endfunction

  function automatic void case_reordered_writes();
    kntb_ref_model model;
    kntb_tlp first;
    kntb_tlp second;

    model = build_model();
    first = request(0, TLP_MWR, BAR2_BASE + SLOT, HOST_RID, 0, 1, 4'hF, 4'h0, HIT_BAR2, 1010, 1);
    second = request(0, TLP_MWR, BAR2_BASE + SLOT + 'h100, HOST_RID, 0, 1, 4'hF, 4'h0, HIT_BAR2, 1011, 2);
    model.observe_rx(first);
    model.observe_rx(second);
    model.observe_tx(write_piece(1, 64'h10_0000_0100, 1, 4'hF, 4'h0, second, 0, 1020));
    expect_failure(model, "reordered writes", "reordered");
    model.observe_tx(write_piece(1, 64'h10_0000_0000, 1, 4'hF, 4'h0, first, 0, 1021));
    expect_clean(model, "reordered writes, late first");
  endfunction

  // a write toward a port the partition matrix forbids is dropped, so its arrival is flagged
  function automatic void case_forbidden_destination();
    kntb_ref_model model;
    kntb_tlp write;

    model = build_model();
    write = request(0, TLP_MWR, BAR2_BASE + 3 * SLOT + 'h40, HOST_RID, 0, 1, 4'hF, 4'h0, HIT_BAR2, 1010, 4);
    model.observe_rx(write);
    check(model.idle(), "forbidden destination: nothing due");
    model.observe_tx(write_piece(3, 64'h3000_0040, 1, 4'hF, 4'h0, write, 0, 1020));
    expect_failure(model, "forbidden destination", "forbids for it");
    check(model.errors_low[0][ERR_PARTITION] == 1, "forbidden destination: one partition error counted");
  endfunction

  function automatic void case_read_and_split_completion();
    kntb_ref_model model;
    kntb_port_cfg_t cfg;
    kntb_tlp read;
    kntb_tlp sent;
    kntb_tlp first;
    kntb_tlp second;
    kntb_tlp returned;

    model = build_model();
    cfg = model.cfg[0];
    cfg.rcb_128 = 1'b1;
    model.port_cfg(0, cfg);
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h438, HOST_RID, 10'h021, 4, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    read.hdr.tc = 3'd1;
    model.observe_rx(read);

    sent = request(2, TLP_MRD, 64'h2000_0438, BDF[2], 10'h007, 4, 4'hF, 4'hF, HIT_NONE, 1020, 0);
    sent.hdr.tc = 3'd1;
    model.observe_tx(sent);
    expect_clean(model, "read forwarded");

    // the completer splits on its own 64-byte boundary at 0x440, and the tail off the requester's 128-byte
    // boundary is joined to the next completion
    first = host_data(10'h007, 16, 'h438, 8, 1100);
    first.hdr.tc = 3'd1;
    second = host_data(10'h007, 8, 'h440, 8, 1101);
    second.hdr.tc = 3'd1;
    model.observe_rx(first);
    model.observe_rx(second);
    returned = piece_to(10'h021, 16, 'h438, 16, 1200);
    returned.hdr.tc = 3'd1;
    model.observe_tx(returned);
    expect_clean(model, "split completion joined");
    check(model.idle(), "split completion: idle");

    model = build_model();
    model.port_cfg(0, cfg);
    model.observe_rx(read);
    model.observe_tx(sent);
    model.observe_rx(first);
    returned = piece_to(10'h021, 16, 'h438, 8, 1200);
    returned.hdr.tc = 3'd1;
    model.observe_tx(returned);
    expect_failure(model, "piece off the boundary", "off the 128-byte boundary");
  endfunction

  // a completion that ends off its completer's own boundary and is not the last is malformed: the read ends in
  // one CA for every byte, and the rest from the completer is dropped
  function automatic void case_off_boundary_completion();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp sent;
    string what[2] = '{"malformed completion answered with CA", "malformed completion forwarded as data"};
    foreach (what[choice]) begin
      model = build_model();
      read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h404, HOST_RID, 10'h022, 4, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
      model.observe_rx(read);
      sent = request(2, TLP_MRD, 64'h2000_0404, BDF[2], 10'h008, 4, 4'hF, 4'hF, HIT_NONE, 1020, 0);
      model.observe_tx(sent);
      model.observe_rx(host_data(10'h008, 16, 'h404, 8, 1100));
      model.observe_rx(host_data(10'h008, 8, 'h40C, 8, 1101));
      if (choice == 0) begin
        model.observe_tx(completion(0, HOST_RID, 10'h022, BDF[0], CPL_CA, 16, 'h04, 0, 1200, 0));
        expect_clean(model, what[choice]);
        check(model.idle(), {what[choice], ": idle"});
        check(model.errors_low[2][ERR_MALFORMED] == 1, {what[choice], ": one malformed completion counted"});
        check(model.errors_low[2][ERR_UNEXPECTED] == 1, {what[choice], ": the rest counted as unexpected"});
      end else begin
        model.observe_tx(piece_to(10'h022, 16, 'h404, 8, 1200));
        expect_failure(model, what[choice], "not yet returned");
      end
    end
  endfunction

  function automatic void case_completion_order_and_count();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp first;
    kntb_tlp second;
    kntb_tlp returned;

    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h400, HOST_RID, 10'h025, 4, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0400, BDF[2], 10'h009, 4, 4'hF, 4'hF, HIT_NONE, 1020, 0));
    first = completion(2, BDF[2], 10'h009, 16'h0300, CPL_SC, 16, 'h00, 2, 1100, 40);
    second = completion(2, BDF[2], 10'h009, 16'h0300, CPL_SC, 8, 'h08, 2, 1101, 80);
    model.observe_rx(first);
    model.observe_rx(second);

    returned = second.copy();
    returned.port = 0;
    returned.hdr.requester_id = HOST_RID;
    returned.hdr.tag = 10'h025;
    returned.hdr.completer_id = BDF[0];
    model.observe_tx(returned);
    expect_failure(model, "completions reordered", "wrong completion");
    expect_clean(model, "completions reordered, no more");

    model = build_model();
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0400, BDF[2], 10'h009, 4, 4'hF, 4'hF, HIT_NONE, 1020, 0));
    model.observe_rx(first);
    returned = first.copy();
    returned.port = 0;
    returned.hdr.requester_id = HOST_RID;
    returned.hdr.tag = 10'h025;
    returned.hdr.completer_id = BDF[0];
    returned.hdr.byte_count = 12;
    model.observe_tx(returned);
    expect_failure(model, "wrong byte count", "wrong completion");
  endfunction

  function automatic void case_bridge_completions();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp reply;

    model = build_model();

    // a read into the own slot misses and gets UR with the read's byte count and lower address
    read = request(0, TLP_MRD, BAR2_BASE + 'h10, HOST_RID, 10'h022, 1, 4'hC, 4'h0, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    reply = completion(0, HOST_RID, 10'h022, BDF[0], CPL_UR, 2, 'h12, 0, 1020, 0);
    model.observe_tx(reply);
    expect_clean(model, "miss answered with UR");
    check(model.errors_low[0][ERR_XLATE_MISS] == 1, "miss counted");

    // bar0 port info of port 0
    read = request(0, TLP_MRD, BAR0_BASE + 'h4, HOST_RID, 10'h023, 1, 4'hF, 4'h0, HIT_BAR0, 1030, 0);
    model.observe_rx(read);
    reply = completion(0, HOST_RID, 10'h023, BDF[0], CPL_SC, 4, 'h04, 1, 1040, 0);
    reply.payload = '{8'h40, 8'h20, 8'h00, 8'h01};
    model.observe_tx(reply);
    expect_clean(model, "port info read");

    // two dws of the bar2 window of slot 1
    read = request(0, TLP_MRD, BAR0_BASE + 'h1808, HOST_RID, 10'h024, 2, 4'hF, 4'hF, HIT_BAR0, 1050, 0);
    model.observe_rx(read);
    reply = completion(0, HOST_RID, 10'h024, BDF[0], CPL_SC, 8, 'h08, 2, 1060, 0);
    reply.payload = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h10, 8'h00, 8'h00, 8'h00};
    model.observe_tx(reply);
    expect_clean(model, "window base read");

    // a wrong register value is caught
    read = request(0, TLP_MRD, BAR0_BASE + 'h0, HOST_RID, 10'h026, 1, 4'hF, 4'h0, HIT_BAR0, 1070, 0);
    model.observe_rx(read);
    reply = completion(0, HOST_RID, 10'h026, BDF[0], CPL_SC, 4, 'h00, 1, 1080, 0);
    reply.payload = '{8'h42, 8'h54, 8'h4E, 8'h4C};
    model.observe_tx(reply);
    expect_failure(model, "wrong identity", "wrong completion");

    // a read of three dws from bar0 gets CA
    read = request(0, TLP_MRD, BAR0_BASE + 'h0, HOST_RID, 10'h027, 3, 4'hF, 4'hF, HIT_BAR0, 1090, 0);
    model.observe_rx(read);
    reply = completion(0, HOST_RID, 10'h027, BDF[0], CPL_CA, 12, 'h00, 0, 1100, 0);
    model.observe_tx(reply);
    expect_clean(model, "long bar0 read");
    check(model.idle(), "bridge completions: idle");
  endfunction

  // a host rewrites its own segment and the next tlp uses the new entry
  function automatic void case_segment_write();
    kntb_ref_model model;
    kntb_tlp entry;
    kntb_tlp write;

    model = build_model();
    entry = request(1, TLP_MWR, BAR0_BASE + 'h1018, PEER_RID, 0, 2, 4'hF, 4'hF, HIT_BAR0, 1010, 0);
    entry.payload = '{8'h01, 8'h50, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h00};
    model.observe_rx(entry);
    write = request(1, TLP_MWR, BAR4_BASE + 'h3010, PEER_RID, 0, 2, 4'hF, 4'hF, HIT_BAR4, 1011, 21);
    model.observe_rx(write);
    model.observe_tx(write_piece(0, 64'h1_0000_5010, 2, 4'hF, 4'hF, write, 0, 1020));
    expect_clean(model, "segment write");
    check(model.idle(), "segment write: idle");
  endfunction

  function automatic void case_read_passes_write();
    kntb_ref_model model;
    kntb_tlp write;
    kntb_tlp read;

    model = build_model();
    write = request(0, TLP_MWR, BAR2_BASE + 2 * SLOT + 'h800, HOST_RID, 0, 1, 4'hF, 4'h0, HIT_BAR2, 1010, 6);
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h800, HOST_RID, 10'h030, 1, 4'hF, 4'h0, HIT_BAR2, 1011, 0);
    model.observe_rx(write);
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0800, BDF[2], 10'h011, 1, 4'hF, 4'h0, HIT_NONE, 1020, 0));
    expect_failure(model, "read passes write", "passed posted write");
    model.observe_tx(write_piece(2, 64'h2000_0800, 1, 4'hF, 4'h0, write, 0, 1021));
    expect_clean(model, "read passes write, late write");
  endfunction

  // the bridge's own completion to host 0 waits for a write host 1 sent to host 0 well before the request, and
  // may pass one that was still in the ingress of host 1 when the request came
  function automatic void case_local_order();
    kntb_ref_model model;
    kntb_tlp entry;
    kntb_tlp write;
    kntb_tlp read;
    kntb_tlp reply;

    for (int recent = 0; recent < 2; recent++) begin
      model = build_model();
      entry = request(1, TLP_MWR, BAR0_BASE + 'h1018, PEER_RID, 0, 2, 4'hF, 4'hF, HIT_BAR0, 1005, 0);
      entry.payload = '{8'h01, 8'h50, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      model.observe_rx(entry);
      write = request(1, TLP_MWR, BAR4_BASE + 'h3000, PEER_RID, 0, 1, 4'hF, 4'h0, HIT_BAR4, 1010, 12);
      model.observe_rx(write);
      read = request(0, TLP_MRD, BAR0_BASE, HOST_RID, 10'h031, 1, 4'hF, 4'h0, HIT_BAR0,
                     recent ? 1010 + model.internal_order_margin : 1011 + model.internal_order_margin, 0);
      model.observe_rx(read);
      reply = completion(0, HOST_RID, 10'h031, BDF[0], CPL_SC, 4, 'h00, 1, read.cycle + 10, 0);
      reply.payload = '{8'h42, 8'h54, 8'h4E, 8'h4B};
      model.observe_tx(reply);
      if (recent) begin
        expect_clean(model, "bridge completion passes a peer write still in the ingress");
      end else begin
        expect_failure(model, "bridge completion passes a peer write", "bridge completion passed");
      end
      model.observe_tx(write_piece(0, 64'h5000, 1, 4'hF, 4'h0, write, 0, reply.cycle + 1));
      expect_clean(model, "peer write after");
    end
  endfunction

  // host 1 is contained around the first piece of its long write to host 0, which leaves before or after the
  // event. The egress frees the rest of that head, so a later bridge completion to host 0 and a later write of
  // the pair need not wait for it.
  function automatic void case_contained_partial_write();
    kntb_ref_model model;
    kntb_tlp entry;
    kntb_tlp write;
    kntb_tlp read;
    kntb_tlp reply;
    kntb_tlp later;

    // event: 0 none, 1 after the first piece, 2 before it
    for (int event_order = 0; event_order < 3; event_order++) begin
      model = build_model();
      entry = request(1, TLP_MWR, BAR0_BASE + 'h1018, PEER_RID, 0, 2, 4'hF, 4'hF, HIT_BAR0, 1005, 0);
      entry.payload = '{8'h01, 8'h50, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      model.observe_rx(entry);
      write = request(1, TLP_MWR, BAR4_BASE + 'h3000, PEER_RID, 0, 128, 4'hF, 4'hF, HIT_BAR4, 1010, 12);
      model.observe_rx(write);
      if (event_order == 2) begin
        model.set_cycle(1015);
        model.port_event(1);
      end
      model.observe_tx(write_piece(0, 64'h5000, 64, 4'hF, 4'hF, write, 0, 1020));
      expect_clean(model, "first piece of a long write");
      if (event_order == 1) begin
        model.set_cycle(1030);
        model.port_event(1);
      end

      read = request(0, TLP_MRD, BAR0_BASE, HOST_RID, 10'h031, 1, 4'hF, 4'h0, HIT_BAR0, 1100, 0);
      model.observe_rx(read);
      reply = completion(0, HOST_RID, 10'h031, BDF[0], CPL_SC, 4, 'h00, 1, 1110, 0);
      reply.payload = '{8'h42, 8'h54, 8'h4E, 8'h4B};
      model.observe_tx(reply);
      if (event_order == 0) begin
        expect_failure(model, "bridge completion passes the rest of a long write", "bridge completion passed");
        model.observe_tx(write_piece(0, 64'h5100, 64, 4'hF, 4'hF, write, 256, 1120));
        expect_clean(model, "rest of the long write");
        check(model.idle(), "long write: idle");
        continue;
      end
      expect_clean(model, "bridge completion after the purge of a partly sent write");

      model.set_cycle(1200);
      model.port_release(1);
      later = request(1, TLP_MWR, BAR4_BASE + 'h3400, PEER_RID, 0, 1, 4'hF, 4'h0, HIT_BAR4, 1210, 40);
      model.observe_rx(later);
      model.observe_tx(write_piece(0, 64'h5400, 1, 4'hF, 4'h0, later, 0, 1220));
      expect_clean(model, "write after the release passes the purged rest");
      check(model.idle(), "purged long write: idle");
      model.final_check();
      expect_clean(model, "purged long write: final");
    end
  endfunction

  function automatic void case_tag_rules();
    kntb_ref_model model;
    kntb_tlp read;

    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + SLOT + 'h40, HOST_RID, 10'h032, 1, 4'hF, 4'h0, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    model.observe_tx(request(1, TLP_MRD, 64'h10_0000_0040, BDF[1], 10'h005, 1, 4'hF, 4'h0, HIT_NONE, 1020, 0));
    expect_failure(model, "10-bit tag", "generation 00");
  endfunction

  function automatic void case_payload_size();
    kntb_ref_model model;
    kntb_tlp write;

    model = build_model();
    write = request(0, TLP_MWR, BAR2_BASE + SLOT, HOST_RID, 0, 64, 4'hF, 4'hF, HIT_BAR2, 1010, 5);
    model.observe_rx(write);
    model.observe_tx(write_piece(1, 64'h10_0000_0000, 64, 4'hF, 4'hF, write, 0, 1020));
    expect_failure(model, "payload over max payload size", "max payload size");
  endfunction

  // two hosts write one byte of host 0 and either value may remain
  function automatic void case_shared_bytes();
    kntb_ref_model model;
    kntb_tlp entry;
    kntb_tlp first;
    kntb_tlp second;
    kntb_port_cfg_t cfg;
    byte unsigned data[];

    model = build_model();
    model.reg_write(2, 'h1000, 32'h0000_6001, 4'hF);
    model.reg_write(2, 'h1004, 32'h0, 4'hF);
    entry = request(1, TLP_MWR, BAR0_BASE + 'h1000, PEER_RID, 0, 2, 4'hF, 4'hF, HIT_BAR0, 1005, 0);
    entry.payload = '{8'h01, 8'h60, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    model.observe_rx(entry);
    model.set_cycle(2000);
    first = request(1, TLP_MWR, BAR4_BASE + 'h10, PEER_RID, 0, 1, 4'hF, 4'h0, HIT_BAR4, 2010, 100);
    second = request(2, TLP_MWR, BAR4_BASE + 'h10, PEER_RID, 0, 1, 4'hF, 4'h0, HIT_BAR4, 2010, 200);
    model.observe_rx(first);
    model.observe_rx(second);
    model.observe_tx(write_piece(0, 64'h6010, 1, 4'hF, 4'h0, second, 0, 2020));
    model.observe_tx(write_piece(0, 64'h6010, 1, 4'hF, 4'h0, first, 0, 2021));
    expect_clean(model, "shared bytes sent");

    data = new[1];
    data[0] = first.payload[0];
    model.check_memory(0, 64'h6010, data);
    data[0] = second.payload[0];
    model.check_memory(0, 64'h6010, data);
    expect_clean(model, "shared bytes, either value");
    data[0] = 8'h33;
    model.check_memory(0, 64'h6010, data);
    expect_failure(model, "shared bytes, a third value", "memory");
  endfunction

  // a management rewrite that races a tlp allows either entry, a later tlp only the new one
  function automatic void case_rewrite_race();
    kntb_ref_model model;
    kntb_tlp early;
    kntb_tlp late;

    model = build_model();
    early = request(0, TLP_MWR, BAR2_BASE + SLOT + 'h80, HOST_RID, 0, 1, 4'hF, 4'h0, HIT_BAR2, 1100, 7);
    model.observe_rx(early);
    model.set_cycle(1110);
    model.reg_write(0, 'h1808, 32'h0000_0000, 4'hF);
    model.reg_write(0, 'h180C, 32'h0000_0020, 4'hF);
    model.observe_tx(write_piece(1, 64'h20_0000_0080, 1, 4'hF, 4'h0, early, 0, 1120));
    expect_clean(model, "rewrite race, new entry");
    check(model.idle(), "rewrite race: idle");

    model.set_cycle(1500);
    late = request(0, TLP_MWR, BAR2_BASE + SLOT + 'h80, HOST_RID, 0, 1, 4'hF, 4'h0, HIT_BAR2, 1500, 8);
    model.observe_rx(late);
    model.observe_tx(write_piece(1, 64'h10_0000_0080, 1, 4'hF, 4'h0, late, 0, 1520));
    expect_failure(model, "rewrite, old entry after the response", "unexpected write");
  endfunction

  // two identical reads may be issued in either order, the completions follow the tags
  function automatic void case_identical_reads();
    kntb_ref_model model;
    kntb_tlp first;
    kntb_tlp second;
    kntb_tlp data_for_16;
    kntb_tlp data_for_17;
    kntb_tlp returned;

    model = build_model();
    first = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'hC00, HOST_RID, 10'h040, 1, 4'hF, 4'h0, HIT_BAR2, 1010, 0);
    second = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'hC00, HOST_RID, 10'h041, 1, 4'hF, 4'h0, HIT_BAR2, 1011, 0);
    model.observe_rx(first);
    model.observe_rx(second);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0C00, BDF[2], 10'h016, 1, 4'hF, 4'h0, HIT_NONE, 1020, 0));
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0C00, BDF[2], 10'h017, 1, 4'hF, 4'h0, HIT_NONE, 1021, 0));
    data_for_16 = completion(2, BDF[2], 10'h016, BDF[2], CPL_SC, 4, 'h00, 1, 1100, 90);
    data_for_17 = completion(2, BDF[2], 10'h017, BDF[2], CPL_SC, 4, 'h00, 1, 1101, 150);
    model.observe_rx(data_for_16);
    model.observe_rx(data_for_17);

    // the bridge had sent the second read as tag 16
    returned = data_for_16.copy();
    returned.port = 0;
    returned.hdr.requester_id = HOST_RID;
    returned.hdr.tag = 10'h041;
    returned.hdr.completer_id = BDF[0];
    model.observe_tx(returned);
    returned = data_for_17.copy();
    returned.port = 0;
    returned.hdr.requester_id = HOST_RID;
    returned.hdr.tag = 10'h040;
    returned.hdr.completer_id = BDF[0];
    model.observe_tx(returned);
    expect_clean(model, "identical reads");
    check(model.idle(), "identical reads: idle");
  endfunction

  // a read the destination leaves unanswered ends in one completer abort after the timeout
  function automatic void case_timeout();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp abort;

    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h100, HOST_RID, 10'h060, 4, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0100, BDF[2], 10'h033, 4, 4'hF, 4'hF, HIT_NONE, 1020, 0));
    abort = completion(0, HOST_RID, 10'h060, BDF[0], CPL_CA, 16, 'h00, 0, 1100, 0);
    model.set_cycle(1100);
    model.observe_tx(abort);
    expect_failure(model, "abort before any timeout", "no such error due");

    model = build_model();
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0100, BDF[2], 10'h033, 4, 4'hF, 4'hF, HIT_NONE, 1020, 0));
    model.set_cycle(30000);
    abort.cycle = 30000;
    model.observe_tx(abort);
    expect_clean(model, "abort after the timeout");
    model.observe_rx(completion(2, BDF[2], 10'h033, BDF[2], CPL_SC, 16, 'h00, 4, 30100, 0));
    check(model.idle(), "late completion discarded");
    model.final_check();
    expect_clean(model, "timeout final");
  endfunction

  // containment of port 2 while host 0 has a read and a write toward it
  function automatic void case_containment();
    kntb_ref_model model;
    kntb_tlp read;
    kntb_tlp write;
    kntb_tlp later;

    model = build_model();
    read = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h200, HOST_RID, 10'h070, 2, 4'hF, 4'hF, HIT_BAR2, 1010, 0);
    write = request(0, TLP_MWR, BAR2_BASE + 2 * SLOT + 'h300, HOST_RID, 0, 2, 4'hF, 4'hF, HIT_BAR2, 1011, 3);
    model.observe_rx(read);
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0200, BDF[2], 10'h034, 2, 4'hF, 4'hF, HIT_NONE, 1015, 0));
    model.observe_rx(write);
    model.set_cycle(1020);
    model.port_event(2);
    model.observe_tx(completion(0, HOST_RID, 10'h070, BDF[0], CPL_CA, 8, 'h00, 0, 1030, 0));
    expect_clean(model, "containment abort of an issued read");

    later = request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h400, HOST_RID, 10'h071, 1, 4'hF, 4'h0, HIT_BAR2, 1040, 0);
    model.observe_rx(later);
    model.observe_tx(completion(0, HOST_RID, 10'h071, BDF[0], CPL_CA, 4, 'h00, 0, 1050, 0));
    expect_clean(model, "containment abort of a later read");
    check(model.idle(), "containment: idle with the write purged");

    model.observe_tx(write_piece(2, 64'h2000_0300, 2, 4'hF, 4'hF, write, 0, 1060));
    expect_failure(model, "tlp toward a contained port", "after its containment");
  endfunction

  // a write of the completer toward the requester and the completion after it, both received just before the
  // completer's fence: the completion follows the write or ends the read in a completer abort
  function automatic kntb_ref_model fenced_write_model(output kntb_tlp write);
    kntb_ref_model model;
    model = build_model();
    model.reg_write(2, 'h1800, 32'h4000_0000, 4'hF);
    model.reg_write(2, 'h1804, 32'h0000_0000, 4'hF);
    model.reg_write(2, 'h1824, 32'h1, 4'hF);
    model.observe_rx(request(0, TLP_MRD, BAR2_BASE + 2 * SLOT + 'h200, HOST_RID, 10'h0D0, 2, 4'hF, 4'hF, HIT_BAR2,
                             1010, 0));
    model.observe_tx(request(2, TLP_MRD, 64'h2000_0200, BDF[2], 10'h035, 2, 4'hF, 4'hF, HIT_NONE, 1015, 0));
    write = request(2, TLP_MWR, BAR2_BASE + 'h500, PEER_RID, 0, 2, 4'hF, 4'hF, HIT_BAR2, 1100, 9);
    model.observe_rx(write);
    model.observe_rx(completion(2, BDF[2], 10'h035, PEER_RID, CPL_SC, 8, 'h00, 2, 1100, 11));
    model.set_cycle(1101);
    model.port_event(2);
    return model;
  endfunction

  function automatic void case_fenced_write_completion();
    kntb_ref_model model;
    kntb_tlp write;

    model = fenced_write_model(write);
    model.observe_tx(completion(0, HOST_RID, 10'h0D0, BDF[0], CPL_SC, 8, 'h00, 2, 1130, 11));
    expect_failure(model, "completion passes a write that the fence dropped", "fence of port 2 purged");

    model = fenced_write_model(write);
    model.observe_tx(completion(0, HOST_RID, 10'h0D0, BDF[0], CPL_CA, 8, 'h00, 0, 1130, 0));
    expect_clean(model, "completion behind a dropped write aborted");
    check(model.idle(), "fenced write and completion: idle after the abort");

    model = fenced_write_model(write);
    model.observe_tx(write_piece(0, 64'h4000_0500, 2, 4'hF, 4'hF, write, 0, 1120));
    model.observe_tx(completion(0, HOST_RID, 10'h0D0, BDF[0], CPL_SC, 8, 'h00, 2, 1130, 11));
    expect_clean(model, "completion behind its delivered write");
  endfunction

  function automatic void case_unanswered();
    kntb_ref_model model;
    kntb_tlp read;
    bit [31:0] value;
    bit [31:0] defined;

    model = build_model();
    check(model.predict_mgmt_read('h10, value, defined) == 0 && value == 32'h6 && defined == '1,
          "management read of a partition");
    check(model.predict_mgmt_read('h11824, value, defined) == 0 && value == 32'hE, "management read of a bar0 copy");
    check(model.predict_mgmt_read('h15000, value, defined) == 2, "management read of an unmapped bar0 offset");
    read = request(0, TLP_MRD, BAR2_BASE + SLOT, HOST_RID, 10'h050, 1, 4'hF, 4'h0, HIT_BAR2, 1010, 0);
    model.observe_rx(read);
    model.final_check();
    expect_failure(model, "unanswered read", "request not answered");

    model = build_model();
    model.observe_tx(completion(0, HOST_RID, 10'h051, BDF[0], CPL_SC, 4, 'h00, 1, 1020, 0));
    expect_failure(model, "completion for nothing", "no outstanding request");
  endfunction

  // the register model against the register manual
  function automatic void case_registers();
    kntb_model_regs regs;
    bit [31:0] value;
    bit [31:0] defined;
    bit mapped;
    int response;

    regs = new();
    regs.mgmt_read('h00008, value, defined, response);
    check(value == 32'h0100_2004 && response == 0, "caps");
    regs.mgmt_read('h00108, value, defined, response);
    check(value == 32'hFFFF_FFFF, "aperture limit reset");
    regs.mgmt_read('h0004C, value, defined, response);
    check(response == 2, "gap answers slverr");
    regs.mgmt_read('h00110, value, defined, response);
    check(value == 256, "destination cap reset");
    check(regs.mgmt_write('h11820, 32'h5, 4'hF) == 0, "slot size write");
    regs.bar0_read(0, 'h1820, value, defined, mapped);
    check(value == 20, "slot size held at 20");
    void'(regs.mgmt_write('h12000, 32'h0, 4'hF));
    regs.bar0_read(1, 'h2000, value, defined, mapped);
    check(value == 1, "weight 0 stored as 1");
    void'(regs.mgmt_write('h001C8, 32'h1, 4'hF));
    check(regs.bar0_write(0, 0, 'h1830, 32'h1, 4'hF) == ERR_NONE, "lock does not touch port 0");
    check(regs.bar0_write(1, 1, 'h1830, 32'h1, 4'hF) == ERR_BAR0_ACCESS, "locked page logs");
    regs.bar0_read(1, 'h1830, value, defined, mapped);
    check(value == 0, "locked write ignored");
    regs.bar0_read(1, 'h0008, value, defined, mapped);
    check(value == 1 && defined[0], "lock visible in port status");
    check(regs.bar0_write(1, 1, 'h0000, 32'h1, 4'hF) == ERR_NONE, "read-only write not logged");
    check(regs.bar0_write(1, 1, 'h0010, 32'h1, 4'hF) == ERR_BAR0_ACCESS, "gap write logged");
    regs.bar0_read(2, 'h3004, value, defined, mapped);
    check(mapped && value == 0, "msix page reads 0");
  endfunction

  // beat checker on a legal and on a broken stream
  logic clk;
  logic rst_n;
  logic beat_valid;
  logic beat_ready;
  kntb_beat_t beat_data;
  logic [NUM_SLOTS-1:0] beat_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] beat_hdr;
  kntb_credit_inc_t [NUM_CLASSES-1:0] beat_credit;
  kntb_credit_infinite_t [NUM_CLASSES-1:0] beat_infinite;
  kntb_port_cfg_t beat_cfg;
  int unsigned checker_violations;

  kntb_stream_checker #(
    .NAME("selftest"),
    .CHECK_FILL(1'b1),
    .FATAL(1'b0)
  ) stream_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(beat_valid),
    .ready(beat_ready),
    .data(beat_data),
    .sop(beat_sop),
    .hdr(beat_hdr),
    .credit(beat_credit),
    .credit_infinite(beat_infinite),
    .port_cfg(beat_cfg),
    .port_event(1'b0),
    .violations(checker_violations)
  );

  always #1 clk = !clk;

  task automatic send_beat(logic [NUM_SLOTS-1:0] sop, kntb_tlp_hdr_t first, kntb_tlp_hdr_t second, kntb_beat_t data);
    beat_valid = 1'b1;
    beat_sop = sop;
    beat_hdr[0] = first;
    beat_hdr[1] = second;
    beat_data = data;
    @(posedge clk);
    #0.1;
    beat_valid = 1'b0;
    beat_sop = '0;
    beat_data = '0;
  endtask

  task automatic case_checker();
    kntb_tlp_hdr_t write;
    kntb_tlp_hdr_t read;
    kntb_beat_t data;
    int unsigned previous;

    clk = 1'b0;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat_ready = 1'b1;
    beat_data = '0;
    beat_sop = '0;
    beat_hdr = '0;
    beat_credit = '0;
    beat_infinite = '0;
    beat_cfg = '0;
    beat_cfg.max_payload = 3'd0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    beat_credit[CLS_P].hdr = 4;
    beat_credit[CLS_P].data = 16;
    beat_credit[CLS_NP].hdr = 2;
    @(posedge clk);
    #0.1;
    beat_credit = '0;

    // a 96-byte write then an 8-byte write and a read in the upper half of the next beats
    write = '0;
    write.tlp_type = TLP_MWR;
    write.length = 24;
    write.first_be = 4'hF;
    write.last_be = 4'hF;
    read = '0;
    read.tlp_type = TLP_MRD;
    read.length = 1;
    read.first_be = 4'hF;
    data = '1;
    send_beat(2'b01, write, '0, data);
    data = '0;
    data[255:0] = '1;
    write.length = 2;
    data[256+:64] = '1;
    send_beat(2'b10, '0, write, data);
    send_beat(2'b10, '0, read, '0);
    check(checker_violations == 0, "beat checker passes a legal stream");

    // a start in slot 1 over payload and a nonzero unused byte
    previous = checker_violations;
    write.length = 16;
    data = '1;
    send_beat(2'b11, write, read, data);
    check(checker_violations > previous, "beat checker flags a start over payload");

    // a write without enough data credits
    previous = checker_violations;
    write.length = 32;
    send_beat(2'b01, write, '0, '1);
    send_beat(2'b00, '0, '0, '1);
    check(checker_violations == previous + 1, "beat checker flags a write without credits");

    // a write beyond the max payload size
    previous = checker_violations;
    beat_credit[CLS_P].hdr = 1;
    beat_credit[CLS_P].data = 64;
    @(posedge clk);
    #0.1;
    beat_credit = '0;
    write.length = 64;
    send_beat(2'b01, write, '0, '1);
    repeat (3) send_beat(2'b00, '0, '0, '1);
    check(checker_violations == previous + 1, "beat checker flags a write over max payload size");
  endtask

  initial begin
    checks = 0;
    wrong = 0;
    case_registers();
    case_write_split();
    case_wrong_payload();
    case_reordered_writes();
    case_forbidden_destination();
    case_read_and_split_completion();
    case_off_boundary_completion();
    case_completion_order_and_count();
    case_bridge_completions();
    case_segment_write();
    case_read_passes_write();
    case_local_order();
    case_contained_partial_write();
    case_tag_rules();
    case_payload_size();
    case_shared_bytes();
    case_rewrite_race();
    case_identical_reads();
    case_split_read();
    case_split_read_error();
    case_poisoned_piece();
    case_quarantine_reuse();
    case_tails_held();
    case_interrupts_and_counters();
    case_block();
    case_timeout();
    case_containment();
    case_fenced_write_completion();
    case_unanswered();
    case_checker();

    $display("selftest: %0d checks, %0d wrong", checks, wrong);
    if (wrong == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end
endmodule
