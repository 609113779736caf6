// one posted write of 1,020 to 1,024 dws through bar2 from an idle bridge, each malformed because its payload is
// above 512 bytes; the write is dropped and the posted grant of the port must come back whole
class kntb_test_long_write_credits extends kntb_test;
  localparam int SOURCE = 2;
  localparam int DEST = 0;
  localparam int unsigned LENGTHS[5] = '{1020, 1021, 1022, 1023, 1024};
  // outstanding posted credit limits of an idle buffer (architecture, Receive credits)
  localparam int unsigned POSTED_HDR_GRANT = 24;
  localparam int unsigned POSTED_DATA_GRANT = 384;
  // a grant carries at most 64 data credits and a class waits ten cycles between grants, so 384 data credits
  // need at least 60 cycles once the cells are free; the bound leaves room for the drop through the lookup
  localparam int unsigned RETURN_CYCLES = 1024;
  localparam int unsigned SEND_CYCLES = 2048;
  localparam int unsigned ERR_MALFORMED_CODE = 7;

  function new();
    super.new();
    watchdog_cycles = 60000;
    track_memory = 1'b1;
  endfunction

  // posted credits the controller holds; data compared in whole cells as the leak check does
  function bit posted_grant_full();
    return env.controller[SOURCE].rx_hdr_avail[CLS_P] == POSTED_HDR_GRANT &&
           env.controller[SOURCE].rx_data_avail[CLS_P] / CELL_CREDITS == POSTED_DATA_GRANT / CELL_CREDITS;
  endfunction

  task automatic wait_posted_grant(longint unsigned limit, output bit full);
    longint start;
    start = env.cycle;
    while (!posted_grant_full() && env.cycle - start < limit) begin
      wait_cycles(1);
    end
    full = posted_grant_full();
  endtask

  // the port holds its whole grant again after an flr and release
  task automatic restore_port(string what);
    longint seen;
    bit full;
    env.port_event(SOURCE, EVENT_FLR);
    env.wait_purge_done(SOURCE, 4 * CONTAINMENT_CYCLES, seen);
    if (seen < 0) begin
      kntb_error($sformatf("%s: port %0d never reported its purge done", what, SOURCE));
    end
    env.release_port(SOURCE);
    wait_posted_grant(kntb_env::FIRST_CREDIT_LIMIT + RETURN_CYCLES, full);
    if (!full) begin
      kntb_error($sformatf("%s: port %0d holds %0d/%0d posted credits after its flr and release", what, SOURCE,
                           env.controller[SOURCE].rx_hdr_avail[CLS_P], env.controller[SOURCE].rx_data_avail[CLS_P]));
    end
  endtask

  virtual task body();
    byte unsigned data[$];
    logic [31:0] errors_before;
    logic [31:0] errors_after;
    longint unsigned offset;
    longint unsigned addr;
    longint sent_cycle;
    longint start;
    int destination;
    bit full;
    kntb_tlp tlp;
    string what;

    env.program_default();
    wait_credits();
    wait_posted_grant(RETURN_CYCLES, full);
    if (!full) begin
      kntb_error($sformatf("idle port %0d holds %0d/%0d posted credits, the specification grants %0d/%0d", SOURCE,
                           env.controller[SOURCE].rx_hdr_avail[CLS_P], env.controller[SOURCE].rx_data_avail[CLS_P],
                           POSTED_HDR_GRANT, POSTED_DATA_GRANT));
      return;
    end

    foreach (LENGTHS[i]) begin
      what = $sformatf("write of %0d dws", LENGTHS[i]);
      env.mgmt.error_count(SOURCE, ERR_MALFORMED_CODE, errors_before);
      random_bytes(4 * LENGTHS[i], data);
      offset = env.bar2_offset(DEST, 'h10000 * (i + 1));
      translate(SOURCE, BAR_2, offset, destination, addr);
      tlp = env.host[SOURCE].write(BAR_2, offset, data);
      if ((LENGTHS[i] == 1024) != (tlp.hdr.length == 0)) begin
        kntb_error($sformatf("%s: length field %0d", what, tlp.hdr.length));
      end

      // the controller sends it once it holds all of its data credits
      start = env.cycle;
      while (env.controller[SOURCE].pending_count() != 0 && env.cycle - start < SEND_CYCLES) begin
        wait_cycles(1);
      end
      if (env.controller[SOURCE].pending_count() != 0) begin
        kntb_error($sformatf("%s: not sent within %0d cycles, port %0d holds %0d/%0d posted credits", what,
                             SEND_CYCLES, SOURCE, env.controller[SOURCE].rx_hdr_avail[CLS_P],
                             env.controller[SOURCE].rx_data_avail[CLS_P]));
        return;
      end
      sent_cycle = env.cycle;

      wait_posted_grant(RETURN_CYCLES, full);
      $display("%s (%0d data credits): last beat at cycle %0d, port %0d holds %0d/%0d posted credits %0d cycles later",
               what, (LENGTHS[i] + 3) / 4, sent_cycle, SOURCE, env.controller[SOURCE].rx_hdr_avail[CLS_P],
               env.controller[SOURCE].rx_data_avail[CLS_P], env.cycle - sent_cycle);
      if (!full) begin
        kntb_error($sformatf("%s: port %0d holds %0d/%0d posted credits %0d cycles after the write, expected %0d/%0d",
                             what, SOURCE, env.controller[SOURCE].rx_hdr_avail[CLS_P],
                             env.controller[SOURCE].rx_data_avail[CLS_P], RETURN_CYCLES, POSTED_HDR_GRANT,
                             POSTED_DATA_GRANT));
      end

      // the drop is logged once the header leaves the lookup, which can be after the grant is back
      start = env.cycle;
      do begin
        env.mgmt.error_count(SOURCE, ERR_MALFORMED_CODE, errors_after);
      end while (errors_after == errors_before && env.cycle - start < RETURN_CYCLES);
      if (errors_after != errors_before + 1) begin
        kntb_error($sformatf("%s: ERR_COUNT(%0d, MALFORMED) went from %0d to %0d, expected one more", what, SOURCE,
                             errors_before, errors_after));
      end
      expect_untouched(DEST, addr, 4 * LENGTHS[i], what);

      // a later write of the port must not be held by credits the bridge lost
      if (!full) begin
        restore_port(what);
      end
    end

    // ordinary traffic of the port afterwards
    pair_check("after the long writes", 4'b0101);
  endtask
endclass
