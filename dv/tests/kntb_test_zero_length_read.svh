class kntb_test_zero_length_read extends kntb_test;
  localparam int READS_PER_HOST = 48;

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 300000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].tx_hdr_capacity[CLS_NP] = 1;
      env.controller[p].tx_hdr_capacity[CLS_CPL] = 2;
      env.controller[p].tx_data_capacity[CLS_CPL] = 32;
      env.controller[p].return_percent[CLS_NP] = 3;
      env.controller[p].return_percent[CLS_CPL] = 5;
      env.controller[p].consume_percent[CLS_NP] = 20;
      env.controller[p].consume_percent[CLS_CPL] = 10;
      env.host[p].set_latency(10, 200);
    end
  endfunction

  task automatic flushes(int source);
    byte unsigned data[$];
    kntb_read entries[$];
    kntb_read entry;
    kntb_bar_e bar;
    longint unsigned offset;
    int destination;
    for (int n = 0; n < READS_PER_HOST; n++) begin
      throttle(source, 8);
      destination = random_destination(source, 4'hF);
      bar = (n % 2 == 0) ? BAR_2 : BAR_4;
      random_bytes(random_size(128), data);
      offset = random_offset(source, destination, bar, 128);
      void'(write_tracked(source, bar, offset, data));
      read(source, bar, offset + (n % 4), 0, entry);
      entries.push_back(entry);
    end
    foreach (entries[i]) begin
      wait_read(entries[i], 100000);
      expect_read(entries[i], CPL_SC, "zero-length read");
      if (entries[i].data.size() != 1) begin
        kntb_error($sformatf("host %0d: zero-length read delivered %0d bytes", source, entries[i].data.size()));
      end
    end
  endtask

  virtual task body();
    env.program_default();
    wait_credits();
    fork
      begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          fork
            automatic int source = p;
            flushes(source);
          join_none
        end
        wait fork;
      end
    join
  endtask
endclass
