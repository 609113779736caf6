// cell errors injected through ECC_INJECT into a posted write, a completion and a bar0 write
class kntb_test_ecc_inject extends kntb_test_irq_base;
  localparam int WRITER = 2;
  localparam int TARGET = 1;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 3;
  localparam int unsigned CLASS_ECC_UNCORR = 5;
  localparam int unsigned STATUS_BLOCK = 'h3000;
  localparam int unsigned ECC_INJECT = 'h0C;
  localparam int unsigned CODEWORD_BITS = 72;
  localparam int unsigned DATA_BITS = 64;
  localparam int unsigned CHECK_BITS = 7;
  localparam int unsigned PARITY_BIT = 71;
  localparam int unsigned CELL_BITS = 576;
  localparam logic [31:0] ARM = 32'h8000_0000;
  localparam logic [31:0] TWO = 32'h4000_0000;
  localparam int unsigned WRITE_BYTES = 512;
  localparam int unsigned READ_BYTES = 256;
  localparam int unsigned SPLIT_READ_BYTES = 1024;
  localparam int unsigned SUB_REQUEST_BYTES = 512;
  localparam int unsigned SPLIT_POOL_CELLS = 64;
  localparam int unsigned DELIVERY_WAIT = 5000;
  localparam int unsigned MSIX_DATA_0 = 'h3008;

  // payload cuts of 128 bytes toward the target and the requester, so that the hit cell lies in the first of
  // several pieces
  virtual function void configure();
    small_payload(TARGET);
    small_payload(REQUESTER);
    env.host[TARGET].record_writes = 1'b1;
    env.host[COMPLETER].cpl_piece_max = 0;
    env.host[COMPLETER].split_percent = 0;
  endfunction

  function void small_payload(int port);
    kntb_port_cfg_t cfg;
    cfg = env.controller[port].cfg;
    cfg.max_payload = 3'd0;
    env.controller[port].cfg = cfg;
  endfunction

  static function logic [AXIL_ADDR_W-1:0] inject_address(int port);
    return AXIL_ADDR_W'(STATUS_BLOCK + 'h40 * port + ECC_INJECT);
  endfunction

  static function int unsigned stored_bit(int unsigned codeword, int unsigned bit_index);
    return CODEWORD_BITS * codeword + bit_index;
  endfunction

  static function logic [31:0] inject_value(int unsigned bit_a, int unsigned bit_b, bit two);
    return ARM | (two ? TWO : 32'h0) | (32'(bit_b) << 16) | 32'(bit_a);
  endfunction

  // one data bit of a random codeword
  static function logic [31:0] single_error();
    return inject_value(stored_bit($urandom_range(7), $urandom_range(DATA_BITS - 1)), 0, 1'b0);
  endfunction

  // one data bit in each of two codewords, which each correct on their own
  static function logic [31:0] split_error();
    int unsigned first;
    int unsigned second;
    first = $urandom_range(7);
    second = (first + $urandom_range(7, 1)) % 8;
    return inject_value(stored_bit(first, $urandom_range(DATA_BITS - 1)),
                        stored_bit(second, $urandom_range(DATA_BITS - 1)), 1'b1);
  endfunction

  // two check or parity bits of one codeword: uncorrectable, with the data bits left as they were
  static function logic [31:0] double_error();
    int unsigned codeword;
    int unsigned first;
    int unsigned second;
    codeword = $urandom_range(7);
    first = DATA_BITS + $urandom_range(CHECK_BITS - 1);
    second = DATA_BITS + $urandom_range(CHECK_BITS);
    if (second == first) begin
      second = PARITY_BIT;
    end
    return inject_value(stored_bit(codeword, first), stored_bit(codeword, second), 1'b1);
  endfunction

  task automatic expect_inject(int port, logic [31:0] expected, logic [31:0] mask, string what);
    env.mgmt.read_expect(inject_address(port), expected, mask, what);
  endtask

  // a second write while armed is ignored
  task automatic arm(int port, logic [31:0] value, string what);
    env.mgmt.write(inject_address(port), value);
    expect_inject(port, value, ARM | TWO | 32'h03FF_03FF, {what, ", armed"});
    env.mgmt.write(inject_address(port), inject_value(CELL_BITS, CELL_BITS, 1'b0));
    expect_inject(port, value, ARM | TWO | 32'h03FF_03FF, {what, ", second write while armed"});
    wait_cycles(8);
  endtask

  task automatic expect_disarmed(int port, string what);
    expect_inject(port, 32'h0, ARM, {what, ", after the cell was written"});
  endtask

  // nothing captured, counted or pending on any port, every interrupt enabled
  task automatic clean_slate();
    env.mgmt.irq_enable(32'h0);
    env.mgmt.irq_clear(STATUS_BITS);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.error_clear(p);
      env.mgmt.error_count_clear(p, ERR_ECC_CORR);
      env.mgmt.error_count_clear(p, ERR_ECC_UNCORR);
    end
    env.mgmt.irq_enable(STATUS_BITS);
    wait_cycles(PIN_WAIT);
  endtask

  task automatic expect_counts(int port, int unsigned corrected, int unsigned uncorrectable, string what);
    logic [31:0] count;
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.error_count(p, ERR_ECC_CORR, count);
      if (count != ((p == port) ? corrected : 0)) begin
        kntb_error($sformatf("%s: ERR_COUNT(%0d, 8) is %0d, expected %0d", what, p, count,
                             (p == port) ? corrected : 0));
      end
      env.mgmt.error_count(p, ERR_ECC_UNCORR, count);
      if (count != ((p == port) ? uncorrectable : 0)) begin
        kntb_error($sformatf("%s: ERR_COUNT(%0d, 9) is %0d, expected %0d", what, p, count,
                             (p == port) ? uncorrectable : 0));
      end
    end
  endtask

  static function void header_words(kntb_tlp_hdr_t hdr, output logic [31:0] words[6]);
    words[0] = 32'(hdr.tlp_type) | (32'(hdr.length) << 4) | (32'(hdr.first_be) << 14) |
               (32'(hdr.last_be) << 18) | (32'(hdr.tc) << 22) | (32'(hdr.attr.ns) << 25) |
               (32'(hdr.attr.ro) << 26) | (32'(hdr.attr.ido) << 27) | (32'(hdr.poisoned) << 28) |
               (32'(hdr.cpl_status) << 29);
    words[1] = 32'(hdr.requester_id) | (32'(hdr.tag) << 16);
    words[2] = hdr.addr[31:0];
    words[3] = hdr.addr[63:32];
    words[4] = 32'(hdr.completer_id);
    words[5] = 32'(hdr.byte_count) | (32'(hdr.lower_addr) << 16);
  endfunction

  task automatic expect_log(int port, int code, kntb_tlp_hdr_t hdr, string what);
    logic [31:0] words[6];
    logic [31:0] expected[6];
    expect_captured(port, code, what);
    env.mgmt.error_header(port, words);
    header_words(hdr, expected);
    for (int i = 0; i < 6; i++) begin
      if (words[i] != expected[i]) begin
        kntb_error($sformatf("%s: ERR_HDR%0d of port %0d is %h, expected %h", what, i, port, words[i], expected[i]));
      end
    end
  endtask

  // the corrected error has no interrupt class; the uncorrectable one sets class 5 of its port
  task automatic expect_interrupt(int port, bit raised, string what);
    logic [31:0] status;
    wait_cycles(PIN_WAIT);
    expect_status(raised ? irq_bit(port, CLASS_ECC_UNCORR) : 32'h0, what);
    expect_pin(raised, what);
    if (raised) begin
      env.mgmt.irq_enable(~irq_bit(port, CLASS_ECC_UNCORR));
      wait_cycles(PIN_WAIT);
      expect_pin(1'b0, {what, ", class 5 disabled"});
      env.mgmt.irq_enable(STATUS_BITS);
      env.mgmt.irq_clear(irq_bit(port, CLASS_ECC_UNCORR));
      wait_cycles(PIN_WAIT);
      expect_pin(1'b0, {what, ", after its clear"});
    end
  endtask

  task automatic wait_writes(int port, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (env.host[port].write_log.size() < count && waited < DELIVERY_WAIT) begin
      wait_cycles(1);
      waited++;
    end
  endtask

  // a posted write whose first cell is hit; the model learns of the poisoned cell before the write leaves
  task automatic posted_case(logic [31:0] injection, bit uncorrectable, string what);
    byte unsigned data[$];
    kntb_tlp sent;
    longint unsigned offset;
    int unsigned waited;
    int unsigned poisoned;
    int unsigned pieces;

    clean_slate();
    env.host[TARGET].write_log.delete();
    arm(WRITER, injection, what);
    random_bytes(WRITE_BYTES, data);
    offset = random_offset(WRITER, TARGET, BAR_2, WRITE_BYTES) & ~longint'(PAGE_BYTES - 1);
    sent = write_tracked(WRITER, BAR_2, offset, data);
    if (uncorrectable) begin
      waited = 0;
      while (!kntb_model_poison::posted_cell(env.model, WRITER, sent, 0) && waited < DELIVERY_WAIT) begin
        wait_cycles(1);
        waited++;
      end
    end
    pieces = WRITE_BYTES / max_payload_bytes(env.controller[TARGET].cfg.max_payload);
    wait_writes(TARGET, pieces);
    wait_hosts_idle();
    expect_disarmed(WRITER, what);

    poisoned = 0;
    foreach (env.host[TARGET].write_log[i]) begin
      poisoned += env.host[TARGET].write_log[i].hdr.poisoned;
    end
    if (env.host[TARGET].write_log.size() != pieces || poisoned != (uncorrectable ? 1 : 0) ||
        (uncorrectable && !env.host[TARGET].write_log[0].hdr.poisoned)) begin
      kntb_error($sformatf("%s: %0d pieces delivered, %0d poisoned, expected %0d with %0d poisoned (the first)", what,
                           env.host[TARGET].write_log.size(), poisoned, pieces, uncorrectable ? 1 : 0));
    end
    check_expected_memory();

    expect_counts(TARGET, uncorrectable ? 0 : 1, uncorrectable ? 1 : 0, what);
    if (uncorrectable && env.host[TARGET].write_log.size() > 0) begin
      expect_log(TARGET, ERR_ECC_UNCORR, env.host[TARGET].write_log[0].hdr, what);
    end else if (!uncorrectable) begin
      expect_log(TARGET, ERR_ECC_CORR, '0, what);
    end
    expect_interrupt(TARGET, uncorrectable, what);
  endtask

  // the completion of a read; the requester's payload cut puts the hit cell in the first piece
  task automatic completion_case(logic [31:0] injection, bit uncorrectable, string what);
    kntb_read entry;
    kntb_tlp_hdr_t hdr;
    byte unsigned expected[$];
    longint unsigned offset;
    int destination;
    longint unsigned addr;
    int unsigned waited;
    int unsigned piece_bytes;

    clean_slate();
    arm(COMPLETER, injection, what);
    offset = random_offset(REQUESTER, COMPLETER, BAR_2, READ_BYTES) & ~longint'(PAGE_BYTES - 1);
    translate(REQUESTER, BAR_2, offset, destination, addr);
    read(REQUESTER, BAR_2, offset, READ_BYTES, entry);
    fill_bytes(COMPLETER, addr, READ_BYTES, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
    if (uncorrectable) begin
      waited = 0;
      while (!kntb_model_poison::read_bytes(env.model, REQUESTER, entry.request.hdr.requester_id,
                                            entry.request.hdr.tag, 0, BEAT_BYTES) && waited < DELIVERY_WAIT) begin
        wait_cycles(1);
        waited++;
      end
    end
    wait_read(entry, DELIVERY_WAIT);
    expect_read(entry, CPL_SC, what);
    wait_hosts_idle();
    expect_disarmed(COMPLETER, what);
    piece_bytes = max_payload_bytes(env.controller[REQUESTER].cfg.max_payload);
    if (entry.completions != READ_BYTES / piece_bytes || entry.poisoned_completions != (uncorrectable ? 1 : 0)) begin
      kntb_error($sformatf("%s: %0d completions, %0d poisoned, expected %0d with %0d poisoned", what,
                           entry.completions, entry.poisoned_completions, READ_BYTES / piece_bytes,
                           uncorrectable ? 1 : 0));
    end

    expect_counts(REQUESTER, uncorrectable ? 0 : 1, uncorrectable ? 1 : 0, what);
    if (uncorrectable) begin
      hdr = '0;
      hdr.tlp_type = TLP_CPLD;
      hdr.length = LEN_W'(piece_bytes / 4);
      hdr.tc = entry.request.hdr.tc;
      hdr.attr = entry.request.hdr.attr;
      hdr.poisoned = 1'b1;
      hdr.cpl_status = CPL_SC;
      hdr.requester_id = entry.request.hdr.requester_id;
      hdr.tag = entry.request.hdr.tag;
      hdr.completer_id = env.controller[REQUESTER].cfg.bdf;
      hdr.byte_count = BC_W'(READ_BYTES);
      hdr.lower_addr = LA_W'(entry.addr);
      expect_log(REQUESTER, ERR_ECC_UNCORR, hdr, what);
    end else begin
      expect_log(REQUESTER, ERR_ECC_CORR, '0, what);
    end
    expect_interrupt(REQUESTER, uncorrectable, what);
  endtask

  // the whole answer to a read the completer left to the test
  function void answer_whole(kntb_tlp request);
    kntb_tlp tlp;
    longint unsigned start;
    tlp = new();
    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.requester_id = request.hdr.requester_id;
    tlp.hdr.tag = request.hdr.tag;
    tlp.hdr.completer_id = env.host[COMPLETER].completer_id;
    tlp.hdr.tc = request.hdr.tc;
    tlp.hdr.attr = request.hdr.attr;
    tlp.hdr.byte_count = BC_W'(request.byte_count());
    tlp.hdr.lower_addr = LA_W'(request.first_byte_addr());
    tlp.hdr.length = request.hdr.length;
    start = longint'(request.hdr.addr) & ~longint'(3);
    for (int unsigned i = 0; i < 4 * request.length_dws(); i++) begin
      tlp.payload.push_back(env.host[COMPLETER].memory_byte(start + i));
    end
    env.controller[COMPLETER].send(tlp);
  endfunction

  // a split read whose second sub-request is answered first: its completion waits for the first one with an
  // uncorrectable cell, and the piece that carries the cell leaves poisoned once it is spliced in
  task automatic parked_case(string what);
    kntb_read entry;
    kntb_tlp_hdr_t hdr;
    byte unsigned expected[$];
    longint unsigned offset;
    int destination;
    longint unsigned addr;
    int unsigned waited;
    int unsigned piece_bytes;
    bit marked;

    clean_slate();
    offset = random_offset(REQUESTER, COMPLETER, BAR_2, SPLIT_READ_BYTES) & ~longint'(PAGE_BYTES - 1);
    translate(REQUESTER, BAR_2, offset, destination, addr);
    env.host[COMPLETER].ignore_addr[addr] = 1'b1;
    arm(COMPLETER, double_error(), what);
    read(REQUESTER, BAR_2, offset, SPLIT_READ_BYTES, entry);
    fill_bytes(COMPLETER, addr, SPLIT_READ_BYTES, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;

    waited = 0;
    marked = 1'b0;
    while (!(marked && env.host[COMPLETER].ignored_reads.size() > 0) && waited < DELIVERY_WAIT) begin
      if (!marked) begin
        marked = kntb_model_poison::read_bytes(env.model, REQUESTER, entry.request.hdr.requester_id,
                                               entry.request.hdr.tag, SUB_REQUEST_BYTES, BEAT_BYTES);
      end
      wait_cycles(1);
      waited++;
    end
    if (!marked || env.host[COMPLETER].ignored_reads.size() == 0) begin
      kntb_error($sformatf("%s: the second sub-request was not answered ahead of the first", what));
    end else begin
      wait_cycles(100);
      if (entry.completions != 0) begin
        kntb_error($sformatf("%s: %0d completions delivered before the first sub-request was answered", what,
                             entry.completions));
      end
      answer_whole(env.host[COMPLETER].ignored_reads.pop_front());
    end
    env.host[COMPLETER].ignore_addr.delete(addr);
    wait_read(entry, DELIVERY_WAIT);
    expect_read(entry, CPL_SC, what);
    wait_hosts_idle();
    expect_disarmed(COMPLETER, what);
    piece_bytes = max_payload_bytes(env.controller[REQUESTER].cfg.max_payload);
    if (entry.poisoned_completions != 1) begin
      kntb_error($sformatf("%s: %0d of %0d completions poisoned, expected one", what, entry.poisoned_completions,
                           entry.completions));
    end

    expect_counts(REQUESTER, 0, 1, what);
    hdr = '0;
    hdr.tlp_type = TLP_CPLD;
    hdr.length = LEN_W'(piece_bytes / 4);
    hdr.tc = entry.request.hdr.tc;
    hdr.attr = entry.request.hdr.attr;
    hdr.poisoned = 1'b1;
    hdr.cpl_status = CPL_SC;
    hdr.requester_id = entry.request.hdr.requester_id;
    hdr.tag = entry.request.hdr.tag;
    hdr.completer_id = env.controller[REQUESTER].cfg.bdf;
    hdr.byte_count = BC_W'(SPLIT_READ_BYTES - SUB_REQUEST_BYTES);
    hdr.lower_addr = LA_W'(entry.addr + SUB_REQUEST_BYTES);
    expect_log(REQUESTER, ERR_ECC_UNCORR, hdr, what);
    expect_interrupt(REQUESTER, 1'b1, what);
  endtask

  // the data of a bar0 write travels in its descriptor, so an uncorrectable cell changes nothing
  task automatic bar0_case(string what);
    logic [31:0] value;
    logic [31:0] values[$];
    logic [31:0] status;
    kntb_read entry;
    byte unsigned data[$];

    clean_slate();
    arm(WRITER, double_error(), what);
    value = $urandom();
    for (int i = 0; i < 4; i++) begin
      data.push_back(value[8*i+:8]);
    end
    void'(env.host[WRITER].write(BAR_0, MSIX_DATA_0, data));
    values.push_back(value);
    bar0_read_expect(WRITER, MSIX_DATA_0, values, entry);
    wait_read(entry, DELIVERY_WAIT);
    expect_read(entry, CPL_SC, what);
    env.mgmt.read_expect(kntb_mgmt::port_address(WRITER, MSIX_DATA_0), value, '1, what);
    expect_disarmed(WRITER, what);
    expect_counts(WRITER, 0, 0, what);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.mgmt.error_status(p, status);
      if (status[0] !== 1'b0) begin
        kntb_error($sformatf("%s: ERR_STATUS of port %0d is %h, nothing expected", what, p, status));
      end
    end
    expect_interrupt(WRITER, 1'b0, what);
  endtask

  virtual task body();
    env.program_default();
    wait_credits();
    expect_inject(WRITER, 32'h0, '1, "reset value");
    posted_case(single_error(), 1'b0, "posted write, one data bit");
    posted_case(double_error(), 1'b1, "posted write, two check bits of one codeword");
    posted_case(split_error(), 1'b0, "posted write, one data bit in each of two codewords");
    completion_case(single_error(), 1'b0, "completion, one data bit");
    completion_case(double_error(), 1'b1, "completion, two check bits of one codeword");
    allow_4k_reads(REQUESTER);
    env.mgmt.split_pool(COMPLETER, SPLIT_POOL_CELLS);
    parked_case("completion of a later sub-request, two check bits of one codeword");
    bar0_case("bar0 write, two check bits of one codeword");
  endtask
endclass
