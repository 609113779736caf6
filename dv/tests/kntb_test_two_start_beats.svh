class kntb_test_two_start_beats extends kntb_test;
  localparam int ROUNDS = 3;
  localparam int READS_PER_PEER = 16;
  localparam int WRITES_PER_ROUND = 96;
  localparam int READ_SIZE = 8;

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 100000;
  endfunction

  virtual function void configure();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].two_start_percent = 100;
      env.controller[p].idle_percent = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.controller[p].tx_hdr_infinite[c] = 1'b1;
        env.controller[p].tx_data_infinite[c] = 1'b1;
      end
      // completions gather while reads arrive and then leave back to back
      env.host[p].set_latency(300, 300);
      env.host[p].cpl_queue_limit = 64;
    end
  endfunction

  task automatic short_traffic(int source);
    int unsigned sizes[8] = '{4, 8, 16, 32, 96, 4, 8, 488};
    byte unsigned data[$];
    kntb_read entry;
    kntb_bar_e bar;
    int destination;
    int unsigned size;

    for (int d = 0; d < NUM_PORTS; d++) begin
      if (d == source) begin
        continue;
      end
      for (int n = 0; n < READS_PER_PEER; n++) begin
        bar = (n % 2 == 0) ? BAR_2 : BAR_4;
        read(source, bar, random_offset(source, d, bar, READ_SIZE) & ~longint'(7), READ_SIZE, entry);
      end
    end
    for (int n = 0; n < WRITES_PER_ROUND; n++) begin
      throttle(source, 16);
      destination = random_destination(source, 4'hF);
      bar = (n % 2 == 0) ? BAR_2 : BAR_4;
      size = sizes[$urandom_range(7)];
      random_bytes(size, data);
      void'(write_tracked(source, bar, random_offset(source, destination, bar, size) & ~longint'(3), data));
    end
  endtask

  virtual task body();
    env.program_default();
    wait_credits();
    for (int round = 0; round < ROUNDS; round++) begin
      fork
        begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            fork
              automatic int source = p;
              short_traffic(source);
            join_none
          end
          wait fork;
        end
      join
      wait_hosts_idle();
    end
  endtask

  virtual task final_checks();
    super.final_checks();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (env.controller[p].rx_two_start_beats < ROUNDS * WRITES_PER_ROUND / 4) begin
        kntb_error($sformatf("port %0d sent only %0d beats with two starts", p,
                             env.controller[p].rx_two_start_beats));
      end
    end
  endtask
endclass
