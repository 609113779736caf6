class kntb_test_segment_rewrite extends kntb_test;
  localparam int SOURCE = 0;
  localparam int ITERATIONS = 12;
  localparam longint unsigned NEW_BASE = 64'h0000_0003_0000_0000;

  function new();
    super.new();
    track_memory = 1'b1;
  endfunction

  virtual function void configure();
    env.controller[SOURCE].in_order = 1'b1;
  endfunction

  // the segment entry as one two-dw write into the lookup page
  function kntb_tlp segment_write(int segment, int peer, longint unsigned base);
    byte unsigned data[$];
    logic [31:0] low;
    logic [31:0] high;
    low = kntb_mgmt::segment_low(1'b1, peer, base);
    high = base[63:32];
    for (int i = 0; i < 4; i++) begin
      data.push_back(low[8*i+:8]);
    end
    for (int i = 0; i < 4; i++) begin
      data.push_back(high[8*i+:8]);
    end
    return env.host[SOURCE].make_write(BAR_0, 'h1000 + 8 * segment, data);
  endfunction

  virtual task body();
    byte unsigned data[$];
    byte unsigned fill[$];
    kntb_read entry;
    kntb_tlp rewrite;
    kntb_tlp tlp;
    int segment;
    int old_peer;
    int new_peer;
    longint unsigned base;
    longint unsigned old_addr;
    int unsigned size;
    string what;

    env.program_default();
    wait_credits();
    wait_cycles(200);

    for (int n = 0; n < ITERATIONS; n++) begin
      segment = n % kntb_env::SEGMENTS_PROGRAMMED;
      old_peer = kntb_env::bar4_peer(SOURCE, segment);
      new_peer = (old_peer % (NUM_PORTS - 1)) + 1;
      base = NEW_BASE + longint'(n) * 'h10000;
      old_addr = env.bar4_target(SOURCE, segment);

      // same beat on odd iterations, next beat on even ones
      env.controller[SOURCE].two_start_percent = (n % 2 == 1) ? 100 : 0;
      size = (n % 4 < 2) ? 32 : 96;
      random_bytes(size, data);

      rewrite = segment_write(segment, new_peer, base);
      env.controller[SOURCE].send(rewrite);
      tlp = env.host[SOURCE].write(BAR_4, env.bar4_offset(segment, 'h80), data);
      read(SOURCE, BAR_4, env.bar4_offset(segment, 'h200), 16, entry);
      fill_bytes(new_peer, base + 'h200, 16, fill);
      entry.check_data = 1'b1;
      entry.expect_data = fill;
      for (int i = 0; i < size; i++) begin
        expected_memory[new_peer][base+'h80+i] = data[i];
      end

      wait_read(entry);
      if (tlp.start_cycle - rewrite.start_cycle != ((n % 2 == 1) ? 0 : 1)) begin
        kntb_error($sformatf("iteration %0d: the write started %0d cycles after the segment rewrite", n,
                             tlp.start_cycle - rewrite.start_cycle));
      end
      if (entry.request.start_cycle != tlp.start_cycle + 1 + (size > SLOT_BYTES)) begin
        kntb_error($sformatf("iteration %0d: the read started %0d cycles after the write", n,
                             entry.request.start_cycle - tlp.start_cycle));
      end
      what = $sformatf("segment %0d moved from host %0d to host %0d", segment, old_peer, new_peer);
      expect_read(entry, CPL_SC, what);
      expect_untouched(old_peer, old_addr + 'h80, size, what);
    end
  endtask
endclass
