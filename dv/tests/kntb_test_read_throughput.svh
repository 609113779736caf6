class kntb_test_read_throughput extends kntb_test;
  localparam int REQUESTER = 0;
  localparam int COMPLETER = 1;
  localparam int unsigned REGION_BYTES = 'h20000;
  localparam real TARGET = 0.90;

  int unsigned piece_bytes;
  int unsigned read_bytes;
  longint unsigned warmup_cycles;
  longint unsigned window_cycles;
  bit reading;

  function new();
    super.new();
    piece_bytes = 512;
    read_bytes = 512;
    warmup_cycles = 3000;
    window_cycles = 12000;
  endfunction

  virtual function void configure();
    watchdog_cycles = warmup_cycles + window_cycles + idle_limit + 20000;
    env.host[COMPLETER].set_latency(FIXED_LATENCY_1US5, FIXED_LATENCY_1US5);
    env.host[COMPLETER].cpl_piece_max = piece_bytes;
    env.host[COMPLETER].split_percent = 0;
    env.host[COMPLETER].cpl_queue_limit = 4;
    env.host[COMPLETER].cpl_interleave_window = 1;
    env.controller[COMPLETER].tx_hdr_capacity[CLS_NP] = 128;
    env.controller[REQUESTER].tx_hdr_infinite[CLS_CPL] = 1'b1;
    env.controller[REQUESTER].tx_data_infinite[CLS_CPL] = 1'b1;
  endfunction

  task automatic reader();
    kntb_read entry;
    longint unsigned offset;
    offset = 0;
    while (reading) begin
      throttle(REQUESTER, 4);
      read(REQUESTER, BAR_2, env.bar2_offset(COMPLETER, offset), read_bytes, entry);
      offset = (offset + read_bytes) % REGION_BYTES;
    end
  endtask

  virtual task setup_bridge();
    env.program_default();
  endtask

  // share of the completion beat rate that the reads must reach
  virtual function real target_fraction();
    return TARGET;
  endfunction

  function void report_rate();
    real fraction;
    real target;
    longint unsigned beats;
    beats = env.controller[REQUESTER].measure_bytes[CLS_CPL] / BEAT_BYTES;
    fraction = real'(beats) / real'(window_cycles);
    target = target_fraction();
    $display("read throughput: %0d completion beats in %0d cycles, %.4f of the completion path, reads of %0d bytes, pieces of %0d bytes, target %.4f",
             beats, window_cycles, fraction, read_bytes, piece_bytes, target);
    if (fraction < target) begin
      kntb_error($sformatf("completion beat rate %.4f is below %.4f", fraction, target));
    end
  endfunction

  // the rate is reported when the window closes, so that a run whose reads stall still prints it
  virtual task body();
    setup_bridge();
    wait_credits();
    reading = 1'b1;
    fork
      reader();
      begin
        wait_cycles(warmup_cycles);
        env.controller[REQUESTER].clear_measurement();
        env.controller[REQUESTER].measuring = 1'b1;
        wait_cycles(window_cycles);
        env.controller[REQUESTER].measuring = 1'b0;
        reading = 1'b0;
        report_rate();
      end
    join
  endtask
endclass

class kntb_test_read_throughput_64b extends kntb_test_read_throughput;
  function new();
    super.new();
    piece_bytes = 64;
  endfunction

  virtual function void configure();
    super.configure();
    env.host[COMPLETER].cpl_queue_limit = 16;
  endfunction
endclass
