class kntb_test_fair_share extends kntb_test;
  localparam int DESTINATION = 3;
  localparam int unsigned WRITE_BYTES = 256;
  localparam int unsigned WARMUP_CYCLES = 3000;
  localparam int unsigned REGION_BYTES = 'h10000;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real UTILISATION_TARGET = 0.95;

  int unsigned weights[NUM_PORTS] = '{4, 2, 1, 0};
  longint unsigned window_cycles;
  longint unsigned source_bytes[NUM_PORTS];
  bit sending;

  function new();
    super.new();
    window_cycles = 200000;
  endfunction

  virtual function void configure();
    watchdog_cycles = window_cycles + 40000;
    env.controller[DESTINATION].tx_hdr_capacity[CLS_P] = 64;
    env.controller[DESTINATION].tx_data_capacity[CLS_P] = 2048;
    env.host[DESTINATION].record_writes = 1'b1;
  endfunction

  task automatic writer(int source);
    byte unsigned data[$];
    longint unsigned offset;
    random_bytes(WRITE_BYTES, data);
    offset = 0;
    while (sending) begin
      throttle(source, 16);
      void'(env.host[source].write(BAR_2, env.bar2_offset(DESTINATION, offset), data));
      offset = (offset + WRITE_BYTES) % REGION_BYTES;
    end
  endtask

  // bytes per source from the addresses the destination saw
  task automatic count_window();
    kntb_tlp tlp;
    longint unsigned base;
    longint unsigned elapsed;
    for (int s = 0; s < NUM_PORTS; s++) begin
      source_bytes[s] = 0;
    end
    env.host[DESTINATION].write_log.delete();
    env.controller[DESTINATION].clear_measurement();
    env.controller[DESTINATION].measure_class = CLS_P;
    env.controller[DESTINATION].measure_units = WRITE_BYTES / FC_UNIT_BYTES;
    env.controller[DESTINATION].measuring = 1'b1;
    elapsed = 0;
    while (elapsed < window_cycles) begin
      wait_cycles(1);
      elapsed++;
      while (env.host[DESTINATION].write_log.size() > 0) begin
        tlp = env.host[DESTINATION].write_log.pop_front();
        for (int s = 0; s < NUM_PORTS; s++) begin
          base = kntb_env::bar2_target(s, DESTINATION);
          if (tlp.hdr.addr >= base && tlp.hdr.addr < base + REGION_BYTES) begin
            source_bytes[s] += tlp.payload.size();
          end
        end
      end
    end
    env.controller[DESTINATION].measuring = 1'b0;
  endtask

  virtual task body();
    longint unsigned total;
    real share;
    real expected;
    real utilisation;
    int unsigned weight_sum;

    env.program_default();
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (s != DESTINATION) begin
        env.mgmt.weight(DESTINATION, s, weights[s]);
      end
    end
    wait_credits();

    sending = 1'b1;
    fork
      writer(0);
      writer(1);
      writer(2);
      begin
        wait_cycles(WARMUP_CYCLES);
        count_window();
        sending = 1'b0;
      end
    join
    env.host[DESTINATION].record_writes = 1'b0;
    env.host[DESTINATION].write_log.delete();

    total = 0;
    weight_sum = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      total += source_bytes[s];
      weight_sum += weights[s];
    end
    if (total == 0) begin
      kntb_error("the destination received nothing in the window");
      return;
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (s == DESTINATION) begin
        continue;
      end
      share = real'(source_bytes[s]) / real'(total);
      expected = real'(weights[s]) / real'(weight_sum);
      $display("fair share: source %0d weight %0d share %.4f expected %.4f (%0d bytes in %0d cycles)", s,
               weights[s], share, expected, source_bytes[s], window_cycles);
      if (share < expected * (1.0 - SHARE_TOLERANCE) || share > expected * (1.0 + SHARE_TOLERANCE)) begin
        kntb_error($sformatf("source %0d share %.4f is off its weight share %.4f by more than 5%%", s, share,
                             expected));
      end
    end
    utilisation = real'(env.controller[DESTINATION].credit_beats) /
                  real'(env.controller[DESTINATION].credit_cycles);
    $display("fair share: destination sent on %0d of %0d cycles with credits, utilisation %.4f",
             env.controller[DESTINATION].credit_beats, env.controller[DESTINATION].credit_cycles, utilisation);
    if (utilisation < UTILISATION_TARGET) begin
      kntb_error($sformatf("destination utilisation %.4f is below %.2f", utilisation, UTILISATION_TARGET));
    end
  endtask
endclass
