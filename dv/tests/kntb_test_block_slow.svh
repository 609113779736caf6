// host 1 sends 256-byte writes alternately to host 3 and host 2 while host 0 writes to host 2, first with host 3
// taking every write and then with host 3 taking one write every TRICKLE_PERIOD cycles, a little faster than one
// beat per STALL_WEIGHT held cycles, so that its stall score cannot climb to the threshold. The bytes that host 2
// receives from host 1 and from host 0 are compared between the two runs over the same window
class kntb_test_block_slow_alternating extends kntb_test_block_base;
  localparam int SLOW = 3;
  localparam int TARGET = 2;
  localparam int ALTERNATING = 1;
  localparam int STEADY = 0;
  localparam int unsigned WARM_CYCLES = 5000;
  localparam longint unsigned WINDOW_CYCLES = 100000;
  localparam real LOSS_LIMIT = 0.05;
  localparam int unsigned STALL_WEIGHT = 8;
  localparam int unsigned BEATS_PER_WRITE = WRITE_BYTES / 64;
  localparam int unsigned TRICKLE_PERIOD = BEATS_PER_WRITE * STALL_WEIGHT - 4;
  localparam longint unsigned PAIR_SPAN = 64'h0400_0000;

  bit running;
  bit trickling;

  function new();
    super.new();
    watchdog_cycles = 2 * (WARM_CYCLES + WINDOW_CYCLES) + 100000;
  endfunction

  // host 1 alternates, host 0 writes to host 2 only
  task automatic write_loop(int source);
    byte unsigned data[$];
    int destination;
    int n;
    random_bytes(WRITE_BYTES, data);
    n = 0;
    while (running) begin
      throttle(source, 8);
      if (!running) begin
        break;
      end
      destination = (source == ALTERNATING && n % 2 == 0) ? SLOW : TARGET;
      void'(env.host[source].write(BAR_2, env.bar2_offset(destination, WRITE_BYTES * (n % 256)), data));
      n++;
    end
  endtask

  // one posted tlp taken every period, nothing in between
  task automatic trickle();
    while (trickling) begin
      env.controller[SLOW].consume_percent[CLS_P] = 100;
      wait_cycles(1);
      env.controller[SLOW].consume_percent[CLS_P] = 0;
      wait_cycles(TRICKLE_PERIOD - 1);
    end
    env.controller[SLOW].consume_percent[CLS_P] = 100;
  endtask

  function longint unsigned bytes_from(int source);
    longint unsigned base;
    longint unsigned total;
    base = kntb_env::bar2_target(source, TARGET);
    total = 0;
    foreach (env.host[TARGET].write_log[i]) begin
      if (env.host[TARGET].write_log[i].hdr.addr >= base && env.host[TARGET].write_log[i].hdr.addr < base + PAIR_SPAN)
      begin
        total += env.host[TARGET].write_log[i].payload.size();
      end
    end
    return total;
  endfunction

  task automatic run_window(bit slow, output longint unsigned alternating_bytes, output longint unsigned steady_bytes,
                            output longint unsigned slow_bytes);
    longint unsigned slow_start;
    running = 1'b1;
    if (slow) begin
      trickling = 1'b1;
      fork
        trickle();
      join_none
    end
    fork
      write_loop(ALTERNATING);
      write_loop(STEADY);
    join_none
    wait_cycles(WARM_CYCLES);
    env.host[TARGET].write_log.delete();
    slow_start = env.host[SLOW].write_bytes_received;
    wait_cycles(WINDOW_CYCLES);
    alternating_bytes = bytes_from(ALTERNATING);
    steady_bytes = bytes_from(STEADY);
    slow_bytes = env.host[SLOW].write_bytes_received - slow_start;
    running = 1'b0;
    env.host[TARGET].write_log.delete();
  endtask

  function void check_loss(string what, longint unsigned healthy, longint unsigned slowed);
    real loss;
    loss = 1.0 - real'(slowed) / real'(healthy);
    if (loss > LOSS_LIMIT) begin
      kntb_error($sformatf("%s lost %.4f of its throughput to host %0d, at most %.2f may be lost", what, loss, TARGET,
                           LOSS_LIMIT));
    end
  endfunction

  virtual task body();
    longint unsigned alternating[2];
    longint unsigned steady[2];
    longint unsigned slow_bytes[2];
    logic [31:0] status;
    real rate[2];
    env.program_default();
    wait_credits();
    env.host[TARGET].record_writes = 1'b1;

    run_window(1'b0, alternating[0], steady[0], slow_bytes[0]);
    wait_hosts_idle();

    // host 3 may be blocked as far as the model is concerned, and the test requires that it is not
    env.model.port_may_block(SLOW);
    skip_memory[SLOW] = 1'b1;
    run_window(1'b1, alternating[1], steady[1], slow_bytes[1]);
    env.mgmt.contain_status(SLOW, status);
    trickling = 1'b0;
    wait_hosts_idle();
    env.host[TARGET].record_writes = 1'b0;

    for (int run = 0; run < 2; run++) begin
      rate[run] = real'(alternating[run] + steady[run]) / real'(WINDOW_CYCLES);
    end
    $display("%s", {$sformatf("slow alternating: over %0d cycles host %0d sent %0d bytes to host %0d without the slow ",
                              WINDOW_CYCLES, ALTERNATING, alternating[0], TARGET),
                    $sformatf("host and %0d with it, host %0d %0d and %0d, together %.2f and %.2f bytes a cycle, ",
                              alternating[1], STEADY, steady[0], steady[1], rate[0], rate[1]),
                    $sformatf("host %0d took %0d and %0d bytes, loss of host %0d %.4f, of host %0d %.4f, together %.4f",
                              SLOW, slow_bytes[0], slow_bytes[1], ALTERNATING,
                              1.0 - real'(alternating[1]) / real'(alternating[0]), STEADY,
                              1.0 - real'(steady[1]) / real'(steady[0]), 1.0 - rate[1] / rate[0])});
    if (status[BLOCKED_BIT] !== 1'b0) begin
      kntb_error($sformatf("host %0d was blocked (CONTAIN_STATUS %h), so the slow host of the case was not reached",
                           SLOW, status));
    end
    if (slow_bytes[1] == 0) begin
      kntb_error($sformatf("host %0d took no write in the slow run", SLOW));
    end
    check_loss($sformatf("host %0d", ALTERNATING), alternating[0], alternating[1]);
    check_loss($sformatf("host %0d", STEADY), steady[0], steady[1]);
    check_loss($sformatf("hosts %0d and %0d together", ALTERNATING, STEADY), alternating[0] + steady[0],
               alternating[1] + steady[1]);
  endtask
endclass
