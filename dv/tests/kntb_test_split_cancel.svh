// host 0 reads 4 kb from host 3, which splits it into 32 sub-requests of 128 bytes with a split-read pool of 16
// cells, so eight later sub-requests are in flight with the first. Host 3 answers the first after 700 cycles and
// every later one with ur after 40 to 80 cycles, so the read ends when the first sub-request's data arrives
class kntb_test_split_cancel extends kntb_test;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 3;
  localparam int unsigned READS = 4;
  localparam int unsigned READ_BYTES = 4096;
  localparam int unsigned SUB_BYTES = 128;
  localparam int unsigned POOL_CELLS = 16;
  localparam int unsigned FIRST_LATENCY = 700;
  // a sub-request granted just before the cancel reached the egress may still leave, once, within one pass over
  // the tracker (256 cycles) of the completion that ended its read
  localparam int unsigned LATE_SUB_LIMIT = 1;
  localparam longint LATE_SUB_CYCLES = 256;

  function new();
    super.new();
    watchdog_cycles = 40000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[COMPLETER].cfg;
    cfg.max_read_request = 3'd0;
    env.set_port_cfg(COMPLETER, cfg);
    allow_4k_reads(REQUESTER);
    env.host[COMPLETER].set_latency(40, 80);
    env.host[COMPLETER].split_percent = 0;
    env.host[COMPLETER].record_reads = 1'b1;
    env.log_rx[COMPLETER] = 1'b1;
  endfunction

  task automatic one_read(int number);
    kntb_read entry;
    kntb_tlp subs[$];
    kntb_tlp first_sub;
    kntb_tlp ended_by;
    kntb_tlp first_error;
    byte unsigned expected[$];
    longint unsigned offset;
    longint unsigned addr;
    int destination;
    int unsigned late;
    int unsigned reads_before;
    int unsigned rx_before;
    int unsigned completions_after;
    string what;

    what = $sformatf("read %0d", number);
    offset = env.bar2_offset(COMPLETER, longint'(number + 1) * PAGE_BYTES);
    translate(REQUESTER, BAR_2, offset, destination, addr);
    env.host[COMPLETER].latency_for_addr[addr] = FIRST_LATENCY;
    for (int k = 1; k < READ_BYTES / SUB_BYTES; k++) begin
      env.host[COMPLETER].status_for_addr[addr+k*SUB_BYTES] = CPL_UR;
    end
    reads_before = env.host[COMPLETER].read_log.size();
    rx_before = env.rx_log[COMPLETER].size();

    read(REQUESTER, BAR_2, offset, READ_BYTES, entry);
    entry.expect_status = CPL_UR;
    entry.partial_ok = 1'b1;
    fill_bytes(COMPLETER, addr, SUB_BYTES, expected);
    entry.check_data = 1'b1;
    entry.expect_data = expected;
    wait_read(entry, 20000);
    wait_hosts_idle();
    wait_cycles(LATE_SUB_CYCLES);

    // what host 0 received: the first sub-request's data, then one ur
    expect_read(entry, CPL_UR, what);
    if (entry.data.size() != SUB_BYTES) begin
      kntb_error($sformatf("%s: %0d bytes of data ahead of the ur, expected %0d", what, entry.data.size(), SUB_BYTES));
    end
    if (entry.completions < 2) begin
      kntb_error($sformatf("%s: %0d completions, expected the data and one ur", what, entry.completions));
    end

    // sub-requests that left port 3, as host 3 received them
    for (int i = reads_before; i < env.host[COMPLETER].read_log.size(); i++) begin
      if (env.host[COMPLETER].read_log[i].hdr.addr >= addr && env.host[COMPLETER].read_log[i].hdr.addr < addr + READ_BYTES)
      begin
        subs.push_back(env.host[COMPLETER].read_log[i]);
      end
    end
    foreach (subs[i]) begin
      if (subs[i].hdr.addr == addr) begin
        first_sub = subs[i];
      end
    end
    if (first_sub == null) begin
      kntb_error($sformatf("%s: the first sub-request never left port %0d", what, COMPLETER));
      return;
    end

    // the read ends inside the bridge when the first sub-request's data arrives behind a ur of a later one
    for (int i = rx_before; i < env.rx_log[COMPLETER].size(); i++) begin
      kntb_tlp received;
      received = env.rx_log[COMPLETER][i];
      if (received.hdr.tlp_type == TLP_CPL && received.hdr.cpl_status == CPL_UR && first_error == null) begin
        first_error = received;
      end
      if (received.hdr.tlp_type == TLP_CPLD && received.hdr.tag == first_sub.hdr.tag && ended_by == null) begin
        ended_by = received;
      end
    end
    if (ended_by == null || first_error == null || first_error.cycle > ended_by.cycle) begin
      kntb_error($sformatf("%s: host %0d did not answer a later sub-request with ur ahead of the first one's data",
                           what, COMPLETER));
      return;
    end

    late = 0;
    foreach (subs[i]) begin
      if (subs[i].start_cycle > ended_by.cycle) begin
        late++;
        $display("%s: sub-request at %h left at cycle %0d, %0d cycles after the read ended", what, subs[i].hdr.addr,
                 subs[i].start_cycle, subs[i].start_cycle - ended_by.cycle);
        if (subs[i].start_cycle > ended_by.cycle + LATE_SUB_CYCLES) begin
          kntb_error($sformatf("%s: sub-request at %h left at cycle %0d, more than %0d cycles after the read ended at cycle %0d",
                               what, subs[i].hdr.addr, subs[i].start_cycle, LATE_SUB_CYCLES, ended_by.cycle));
        end
      end
    end
    $display("%s: %0d sub-requests left, the first ur arrived at cycle %0d, the read ended at cycle %0d, host %0d got its ur at cycle %0d, %0d sub-requests left after the end",
             what, subs.size(), first_error.cycle, ended_by.cycle, REQUESTER, entry.done_cycle, late);
    if (late > LATE_SUB_LIMIT) begin
      kntb_error($sformatf("%s: %0d sub-requests left port %0d after the read ended at cycle %0d, at most %0d may",
                           what, late, COMPLETER, ended_by.cycle, LATE_SUB_LIMIT));
    end
    completions_after = env.host[REQUESTER].completions_received;
    wait_cycles(LATE_SUB_CYCLES);
    if (env.host[REQUESTER].completions_received != completions_after) begin
      kntb_error($sformatf("%s: host %0d received %0d more completions after its ur", what, REQUESTER,
                           env.host[REQUESTER].completions_received - completions_after));
    end
  endtask

  virtual task body();
    env.program_default();
    env.mgmt.split_pool(COMPLETER, POOL_CELLS);
    wait_credits();
    for (int n = 0; n < READS; n++) begin
      one_read(n);
    end
  endtask
endclass
