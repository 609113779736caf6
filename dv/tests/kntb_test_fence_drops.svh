// host x is idle when it takes a function-level reset, and its controller then sends with the credits it held at
// the event: writes to every peer, reads and completions. Every one starts while x is fenced, so FENCE_DROPS
// must count each once and none may reach another host
class kntb_test_fence_drops extends kntb_test_containment;
  localparam int FENCED = 2;
  localparam int unsigned FENCE_DROPS = 'h78;
  localparam int unsigned PAYLOAD_BYTES = 32;
  localparam int unsigned PER_CLASS = 12;
  localparam int unsigned SEND_LIMIT = 2000;

  virtual function void configure();
    env.controller[FENCED].keep_credits = 1'b1;
  endfunction

  // tlps of one class that the credits held by the controller allow, at most PER_CLASS
  function int unsigned affordable(kntb_class_e cls, int unsigned data_units);
    longint unsigned count;
    count = env.controller[FENCED].rx_hdr_avail[cls];
    if (data_units != 0 && env.controller[FENCED].rx_data_avail[cls] / data_units < count) begin
      count = env.controller[FENCED].rx_data_avail[cls] / data_units;
    end
    return (count < PER_CLASS) ? int'(count) : PER_CLASS;
  endfunction

  function kntb_tlp completion(int tag);
    kntb_tlp tlp;
    tlp = new();
    tlp.hdr.tlp_type = TLP_CPLD;
    tlp.hdr.requester_id = env.controller[FENCED].cfg.bdf;
    tlp.hdr.tag = TAG_W'(tag);
    tlp.hdr.completer_id = env.host[FENCED].completer_id;
    tlp.hdr.byte_count = BC_W'(PAYLOAD_BYTES);
    tlp.hdr.length = LEN_W'(PAYLOAD_BYTES / 4);
    tlp.hdr.cpl_status = CPL_SC;
    for (int i = 0; i < PAYLOAD_BYTES; i++) begin
      tlp.payload.push_back(8'($urandom));
    end
    return tlp;
  endfunction

  virtual task body();
    byte unsigned data[$];
    kntb_tlp tlp;
    logic [31:0] value;
    int unsigned writes;
    int unsigned reads;
    int unsigned completions;
    int unsigned queued;
    int unsigned started;
    int unsigned waited;
    int unsigned flr_before;
    int peer;
    string what;

    what = "tlps started while their port is fenced";
    env.program_default();
    wait_credits();
    wait_hosts_idle();
    env.mgmt.write(AXIL_ADDR_W'(kntb_mgmt::port_block(FENCED) + FENCE_DROPS), 32'h0);
    writes = affordable(CLS_P, PAYLOAD_BYTES / 16);
    reads = affordable(CLS_NP, 0);
    completions = affordable(CLS_CPL, PAYLOAD_BYTES / 16);
    if (writes == 0 || reads == 0 || completions == 0) begin
      kntb_error($sformatf("%s: the controller holds credits for %0d writes, %0d reads and %0d completions", what,
                           writes, reads, completions));
    end

    flr_before = env.controller[FENCED].flr_done_count;
    contain(FENCED, EVENT_FLR);
    queued = 0;
    for (int n = 0; n < writes; n++) begin
      peer = (FENCED + 1 + n % (NUM_PORTS - 1)) % NUM_PORTS;
      random_bytes(PAYLOAD_BYTES, data);
      void'(env.host[FENCED].write(BAR_2, env.bar2_offset(peer, 'h100 * n), data));
      queued++;
    end
    for (int n = 0; n < reads; n++) begin
      peer = (FENCED + 1 + n % (NUM_PORTS - 1)) % NUM_PORTS;
      tlp = new();
      tlp.hdr = kntb_host::request_header(TLP_MRD, bar_base(BAR_2) + env.bar2_offset(peer, 'h100 * n), PAYLOAD_BYTES,
                                          env.host[FENCED].requester_id);
      tlp.hdr.tag = TAG_W'(n);
      tlp.bar_hit = bar_hit_of(BAR_2);
      env.controller[FENCED].send(tlp);
      queued++;
    end
    for (int n = 0; n < completions; n++) begin
      env.controller[FENCED].send(completion(n));
      queued++;
    end
    waited = 0;
    while (env.controller[FENCED].pending_count() != 0 && waited < SEND_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    started = queued - env.controller[FENCED].pending_count();

    measure_containment(FENCED, EVENT_FLR, flr_before, what);
    expect_fenced(FENCED, what);
    env.mgmt.read(AXIL_ADDR_W'(kntb_mgmt::port_block(FENCED) + FENCE_DROPS), value);
    $display("%s: %0d writes, %0d reads and %0d completions queued, %0d started, FENCE_DROPS %0d", what, writes, reads,
             completions, started, value[15:0]);
    if (started != queued) begin
      kntb_error($sformatf("%s: %0d of %0d tlps started with the credits held at the event", what, started, queued));
    end
    if (value[15:0] != started || value[31:16] != 0) begin
      kntb_error($sformatf("%s: FENCE_DROPS reads %0d (%h), %0d tlps started while fenced", what, value[15:0], value,
                           started));
    end

    readmit(FENCED);
    pair_check({"after ", what});
  endtask
endclass
