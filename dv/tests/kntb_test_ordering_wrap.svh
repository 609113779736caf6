class kntb_test_ordering_wrap extends kntb_test;
  localparam int SOURCE = 0;
  localparam int DESTINATION = 1;
  localparam int WRITES = 1200;
  localparam int unsigned WRITE_BYTES = 32;

  function new();
    super.new();
    track_memory = 1'b1;
    watchdog_cycles = 100000;
  endfunction

  virtual function void configure();
    env.controller[DESTINATION].withhold[CLS_NP] = 1'b1;
    env.controller[SOURCE].two_start_percent = 100;
  endfunction

  virtual task body();
    byte unsigned data[$];
    byte unsigned expected[$];
    kntb_read held;
    longint unsigned read_offset;
    longint unsigned target;
    int unsigned waited;

    env.program_default();
    // the held read must not count as a stalled host
    env.mgmt.stall_threshold(DESTINATION, 32'hFFFF);
    wait_credits();

    read_offset = env.bar2_offset(DESTINATION, 'h8000);
    target = kntb_env::bar2_target(SOURCE, DESTINATION) + 'h8000;
    read(SOURCE, BAR_2, read_offset, 64, held);
    wait_cycles(100);

    // the last write covers the bytes the read returns, and the read must see it
    for (int n = 0; n < WRITES; n++) begin
      throttle(SOURCE, 16);
      random_bytes(WRITE_BYTES, data);
      if (n == WRITES - 1) begin
        void'(write_tracked(SOURCE, BAR_2, read_offset, data));
        expected = data;
      end else begin
        void'(write_tracked(SOURCE, BAR_2, env.bar2_offset(DESTINATION, 'h10000 + WRITE_BYTES * n), data));
      end
    end
    waited = 0;
    while (env.host[DESTINATION].writes_received < WRITES && !held.done && waited < 20000) begin
      wait_cycles(1);
      waited++;
    end
    if (env.host[DESTINATION].writes_received < WRITES) begin
      kntb_error($sformatf("only %0d of %0d posted writes passed the held read", env.host[DESTINATION].writes_received,
                           WRITES));
    end
    if (held.done) begin
      kntb_error("the read completed while its destination held no non-posted credits");
    end

    // release the credits; the read must now complete and see every write before it
    wait_cycles(200);
    env.controller[DESTINATION].withhold[CLS_NP] = 1'b0;
    fill_bytes(DESTINATION, target + WRITE_BYTES, 64 - WRITE_BYTES, data);
    held.check_data = 1'b1;
    held.expect_data = {expected, data};
    wait_read(held, 20000);
    expect_read(held, CPL_SC, "held read");
  endtask
endclass
