module kntb_contain_tb;
  import kntb_pkg::*;

  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned SEEN_CYCLES = 2;
  localparam int unsigned PURGE_CYCLES = 19;
  localparam int unsigned HOLD_CYCLES = 65536;
  localparam int unsigned ENQ_RELEASE_CYCLES = 16;
  localparam int unsigned UNITS = 4 * NUM_PORTS;
  localparam int unsigned FENCE_LATENCY = 3;
  localparam int unsigned DONE_LATENCY = 4;
  localparam int unsigned WATCHDOG_CYCLES = 300000;

  typedef enum {
    KIND_LINK_DOWN,
    KIND_HOT_RESET,
    KIND_FLR
  } event_kind_e;

  localparam event_kind_e KINDS[3] = '{KIND_LINK_DOWN, KIND_HOT_RESET, KIND_FLR};

  typedef struct {
    int port;
    bit fence;
    longint cycle;
  } purge_t;

  // reference state of one port
  typedef struct {
    bit unavail;
    bit fenced;
    bit blocked;
    bit purge_done;
    kntb_ctn_cause_t cause;
    bit flr_pending;
    bit block_purged;
    int purges;
    int events;
    int flr_done;
    bit purge_fence[$];
  } port_model_t;

  logic clk;
  logic rst_n;
  logic [NUM_PORTS-1:0] link_up;
  logic [NUM_PORTS-1:0] hot_reset;
  logic [NUM_PORTS-1:0] flr;
  logic [NUM_PORTS-1:0] flr_done;
  logic [NUM_PORTS-1:0] stall;
  logic [NUM_PORTS-1:0] release_pulse;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_done;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_done;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] marks_held;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] trk_done;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] local_done;
  logic [NUM_PORTS-1:0] ing_enq_busy;
  logic [NUM_PORTS-1:0] cbuf_enq_busy;
  logic [NUM_PORTS-1:0] fenced;
  logic [NUM_PORTS-1:0] unavail;
  logic [NUM_PORTS-1:0] blocked;
  logic [NUM_PORTS-1:0] purge;
  logic [NUM_PORTS-1:0] purge_fence;
  logic [NUM_PORTS-1:0] stale_drop;
  kntb_ctn_status_t [NUM_PORTS-1:0] status;
  logic [NUM_PORTS-1:0] status_event;

  kntb_contain #(
      .SETTLE_CYCLES(SETTLE_CYCLES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_ntb_link_up     (link_up),
      .ctl_ntb_hot_reset   (hot_reset),
      .ctl_ntb_flr         (flr),
      .ntb_ctl_flr_done    (flr_done),
      .egr_ctn_stall       (stall),
      .regs_ctn_release    (release_pulse),
      .cbuf_ctn_purge_done (cbuf_done),
      .egr_ctn_purge_done  (egr_done),
      .egr_ctn_marks_held  (marks_held),
      .trk_ctn_purge_done  (trk_done),
      .local_ctn_purge_done(local_done),
      .ing_ctn_enq_busy    (ing_enq_busy),
      .cbuf_ctn_enq_busy   (cbuf_enq_busy),
      .ctn_fenced          (fenced),
      .ctn_unavail         (unavail),
      .ctn_blocked         (blocked),
      .ctn_purge           (purge),
      .ctn_purge_fence     (purge_fence),
      .ctn_stale_drop      (stale_drop),
      .ctn_regs_status     (status),
      .ctn_regs_event      (status_event)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  port_model_t model[NUM_PORTS];
  purge_t purges_seen[$];

  // units answering the purges of every port independently
  int unit_delay_min = 2;
  int unit_delay_max = 40;
  int slow_unit = -1;
  int slow_delay[NUM_PORTS] = '{default: 0};
  int unit_countdown[NUM_PORTS][UNITS];
  int unit_owed[NUM_PORTS][UNITS];
  longint last_done_cycle[NUM_PORTS];
  bit purge_open[NUM_PORTS];
  bit last_purge_fence[NUM_PORTS];
  longint purge_cycle[NUM_PORTS];

  int flr_done_seen[NUM_PORTS];
  int events_seen[NUM_PORTS];
  longint unavail_since[NUM_PORTS];
  longint fenced_since[NUM_PORTS];
  longint fence_pin_cycle[NUM_PORTS];
  longint held_since[NUM_PORTS];
  longint stale_since[NUM_PORTS];
  int stale_drops_seen[NUM_PORTS];

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  task automatic check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // unit model and monitors
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (unavail[port] && unavail_since[port] < 0) unavail_since[port] = cycle;
        if (!unavail[port]) unavail_since[port] = -1;
        if (fenced[port] && fenced_since[port] < 0) fenced_since[port] = cycle;
        if (!fenced[port]) fenced_since[port] = -1;
        if (status[port].release_held && held_since[port] < 0) held_since[port] = cycle;
        if (!status[port].release_held) held_since[port] = -1;

        // the older completions are dropped only for a release held for HOLD_CYCLES
        if (stale_drop[port] && stale_since[port] < 0) begin
          stale_since[port] = cycle;
          stale_drops_seen[port]++;
          check(held_since[port] >= 0 && cycle - held_since[port] == HOLD_CYCLES, $sformatf(
                "stale drop of port %0d %0d cycles after its release was held",
                port,
                cycle - held_since[port]
                ));
        end
        if (!stale_drop[port]) stale_since[port] = -1;
        check(!stale_drop[port] || (status[port].release_held && fenced[port]), $sformatf(
              "stale drop of port %0d without a held release", port));
        if (flr_done[port]) flr_done_seen[port]++;
        if (status_event[port]) events_seen[port]++;
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (purge[port]) begin
          // only the fence that follows a block may come before the block is answered
          check(!purge_open[port] || (purge_fence[port] && !last_purge_fence[port]), $sformatf(
                "purge of port %0d before its previous purge was answered", port));
          // a fence purge follows the event that fenced the port, a block purge the block
          begin
            longint since;
            since = purge_fence[port] ? fenced_since[port] : unavail_since[port];
            check(since >= 0 && cycle - since == PURGE_CYCLES - SEEN_CYCLES, $sformatf(
                  "purge of port %0d %0d cycles after it became %s",
                  port,
                  cycle - since,
                  purge_fence[port] ? "fenced" : "unavailable"
                  ));
          end
          if (purge_fence[port] && fence_pin_cycle[port] >= 0) begin
            check(cycle - fence_pin_cycle[port] == PURGE_CYCLES, $sformatf(
                  "fence purge of port %0d %0d cycles after the event on its pins",
                  port,
                  cycle - fence_pin_cycle[port]
                  ));
            fence_pin_cycle[port] = -1;
          end
          purges_seen.push_back('{port: port, fence: purge_fence[port], cycle: cycle});
          if (!purge_fence[port]) model[port].block_purged = 1;
          purge_open[port] = 1;
          last_purge_fence[port] = purge_fence[port];
          purge_cycle[port] = cycle;
          // a unit answers the purges of one port in order, each after its own delay
          for (int unit = 0; unit < UNITS; unit++) begin
            unit_owed[port][unit]++;
            if (unit_countdown[port][unit] == 0) begin
              unit_countdown[port][unit] = (unit == slow_unit && slow_delay[port] != 0) ?
                  slow_delay[port] :
                  $urandom_range(unit_delay_min, unit_delay_max);
            end
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    cbuf_done  <= '0;
    egr_done   <= '0;
    trk_done   <= '0;
    local_done <= '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (purge_open[port]) begin
        for (int unit = 0; unit < UNITS; unit++) begin
          if (unit_countdown[port][unit] > 0) begin
            unit_countdown[port][unit]--;
            if (unit_countdown[port][unit] == 0) begin
              case (unit / NUM_PORTS)
                0: cbuf_done[unit%NUM_PORTS][port] <= 1'b1;
                1: egr_done[unit%NUM_PORTS][port] <= 1'b1;
                2: trk_done[unit%NUM_PORTS][port] <= 1'b1;
                default: local_done[unit%NUM_PORTS][port] <= 1'b1;
              endcase
              last_done_cycle[port] = cycle + 1;
              unit_owed[port][unit]--;
              if (unit_owed[port][unit] > 0) begin
                unit_countdown[port][unit] = $urandom_range(unit_delay_min, unit_delay_max);
              end
            end
          end
        end
        purge_open[port] = 0;
        for (int unit = 0; unit < UNITS; unit++) begin
          if (unit_owed[port][unit] > 0) purge_open[port] = 1;
        end
      end
    end
  end

  // a port may report done only after the last unit answered, and soon after it
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (status_event[port]) begin
          check(!purge_open[port] && purge_cycle[port] >= 0, $sformatf(
                "port %0d reported contained with units still purging it", port));
          check(
              cycle > last_done_cycle[port] && cycle - last_done_cycle[port] <= DONE_LATENCY,
              $sformatf(
              "port %0d reported contained %0d cycles after the last done of its purge",
              port,
              cycle - last_done_cycle[port]
              ));
        end
      end
    end
  end

  // reference model
  function automatic void model_event(int port, event_kind_e kind);
    kntb_ctn_cause_t cause;
    cause = '0;
    case (kind)
      KIND_LINK_DOWN: cause.link_down = 1;
      KIND_HOT_RESET: cause.hot_reset = 1;
      default: cause.flr = 1;
    endcase
    if (!model[port].unavail) begin
      model[port].unavail = 1;
      model[port].fenced  = 1;
      model[port].cause   = cause;
      model[port].purges++;
      model[port].purge_fence.push_back(1);
      model[port].flr_pending = cause.flr;
      model[port].purge_done  = 0;
    end else if (!model[port].fenced) begin
      // a blocked port is fenced, and purged again when its block purge has started
      model[port].fenced  = 1;
      model[port].blocked = 0;
      model[port].cause |= cause;
      if (model[port].block_purged) begin
        model[port].purges++;
        model[port].purge_fence.push_back(1);
      end else begin
        model[port].purge_fence[$] = 1;
      end
      model[port].flr_pending |= cause.flr;
      model[port].purge_done = 0;
    end else begin
      model[port].cause |= cause;
      model[port].flr_pending |= cause.flr;
    end
  endfunction

  function automatic void model_stall(int port);
    if (!model[port].unavail) begin
      model[port].unavail = 1;
      model[port].blocked = 1;
      model[port].cause = '{link_down: 0, hot_reset: 0, flr: 0, stall: 1};
      model[port].block_purged = 0;
      model[port].purges++;
      model[port].purge_fence.push_back(0);
      model[port].purge_done = 0;
    end
  endfunction

  // containment completes once every purge it needs has been answered
  function automatic void model_settle(int port);
    if (model[port].unavail && !model[port].purge_done) begin
      model[port].purge_done = 1;
      model[port].events++;
    end
    if (model[port].purge_done && model[port].flr_pending) begin
      model[port].flr_done++;
      model[port].flr_pending = 0;
    end
  endfunction

  function automatic void model_release(int port);
    if (model[port].purge_done) begin
      model[port].unavail = 0;
      model[port].fenced = 0;
      model[port].blocked = 0;
      model[port].purge_done = 0;
      model[port].cause = '0;
    end
  endfunction

  // stimulus
  task automatic pin_event(int port, event_kind_e kind);
    @(negedge clk);
    if (!model[port].fenced) fence_pin_cycle[port] = cycle + 1;
    case (kind)
      KIND_LINK_DOWN: link_up[port] = 1'b0;
      KIND_HOT_RESET: hot_reset[port] = 1'b1;
      default: flr[port] = 1'b1;
    endcase
    model_event(port, kind);
    @(negedge clk);
    flr[port] = 1'b0;
  endtask

  // the host side returns to normal after the event itself
  task automatic pin_restore(int port);
    @(negedge clk);
    link_up[port]   = 1'b1;
    hot_reset[port] = 1'b0;
  endtask

  task automatic pin_release(int port);
    @(negedge clk);
    release_pulse[port] = 1'b1;
    model_release(port);
    @(negedge clk);
    release_pulse[port] = 1'b0;
  endtask

  // a release that an egress holds back with marks of the epoch it would start
  task automatic pin_release_held(int port);
    @(negedge clk);
    release_pulse[port] = 1'b1;
    @(negedge clk);
    release_pulse[port] = 1'b0;
    repeat (6) @(negedge clk);
    check(status[port].release_held && fenced[port] && status[port].purge_done,
          $sformatf("release of port %0d not held by the marks of egress", port));
  endtask

  // A held release is taken within ENQ_RELEASE_CYCLES of the end of what held it.
  task automatic expect_release_within(int port, string what);
    int waited;
    waited = 0;
    while (fenced[port] && waited < ENQ_RELEASE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(!fenced[port] && !unavail[port] && !status[port].release_held, $sformatf(
          "%s: port %0d still fenced %0d cycles after its enqueue path emptied", what, port, waited));
  endtask

  // wait until no purge is pending or running anywhere
  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 2 * SETTLE_CYCLES + 8) begin
      @(negedge clk);
      if (purge_open.or() || purge != '0) quiet = 0;
      else quiet++;
    end
    for (int port = 0; port < NUM_PORTS; port++) model_settle(port);
  endtask

  task automatic compare(string what);
    int seen_purges[NUM_PORTS];
    bit seen_fence [NUM_PORTS] [$];
    foreach (seen_purges[p]) seen_purges[p] = 0;
    foreach (purges_seen[i]) begin
      seen_purges[purges_seen[i].port]++;
      seen_fence[purges_seen[i].port].push_back(purges_seen[i].fence);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      check(
          unavail[port] == model[port].unavail && fenced[port] == model[port].fenced &&
              blocked[port] == model[port].blocked,
          $sformatf(
          "%s: port %0d unavailable %0b fenced %0b blocked %0b, expected %0b %0b %0b",
          what,
          port,
          unavail[port],
          fenced[port],
          blocked[port],
          model[port].unavail,
          model[port].fenced,
          model[port].blocked
          ));
      check(
          status[port].fenced == model[port].fenced &&
              status[port].blocked == model[port].blocked &&
              status[port].purge_done == model[port].purge_done &&
              status[port].cause == model[port].cause,
          $sformatf(
          "%s: port %0d status %b, expected done %0b cause %b",
          what,
          port,
          status[port],
          model[port].purge_done,
          model[port].cause
          ));
      check(seen_purges[port] == model[port].purges, $sformatf(
            "%s: port %0d purged %0d times, expected %0d",
            what,
            port,
            seen_purges[port],
            model[port].purges
            ));
      for (int i = 0; i < seen_fence[port].size() && i < model[port].purge_fence.size(); i++) begin
        check(seen_fence[port][i] == model[port].purge_fence[i], $sformatf(
              "%s: port %0d purge %0d fence %0b", what, port, i, seen_fence[port][i]));
      end
      check(events_seen[port] == model[port].events, $sformatf(
            "%s: port %0d %0d contained events, expected %0d",
            what,
            port,
            events_seen[port],
            model[port].events
            ));
      check(flr_done_seen[port] == model[port].flr_done, $sformatf(
            "%s: port %0d %0d flr done pulses, expected %0d",
            what,
            port,
            flr_done_seen[port],
            model[port].flr_done
            ));
    end
  endtask

  // fence and unavailability follow an event within a fixed time
  task automatic expect_fenced_soon(int port, string what);
    int waited;
    waited = 0;
    while (!fenced[port] && waited < FENCE_LATENCY) begin
      @(posedge clk);
      waited++;
    end
    check(fenced[port] && unavail[port], $sformatf(
          "%s: port %0d not fenced after %0d cycles", what, port, waited));
  endtask

  task automatic wait_purge_of(int port);
    int start;
    start = purges_seen.size();
    while (!(purges_seen.size() > start && purges_seen[$].port == port)) @(negedge clk);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(negedge clk);
    $display("ERROR watchdog expired");
    $display("TEST FAILED");
    $fatal(1);
  end

  initial begin
    rst_n = 1'b0;
    link_up = '1;
    hot_reset = '0;
    flr = '0;
    stall = '0;
    release_pulse = '0;
    cbuf_done = '0;
    egr_done = '0;
    marks_held = '0;
    ing_enq_busy = '0;
    cbuf_enq_busy = '0;
    trk_done = '0;
    local_done = '0;
    foreach (purge_open[p]) begin
      purge_open[p] = 0;
      purge_cycle[p] = -1;
      last_done_cycle[p] = 0;
      last_purge_fence[p] = 0;
      foreach (unit_countdown[p][i]) unit_countdown[p][i] = 0;
      foreach (unit_owed[p][i]) unit_owed[p][i] = 0;
    end
    foreach (model[p]) begin
      model[p].unavail = 0;
      model[p].fenced = 0;
      model[p].blocked = 0;
      model[p].purge_done = 0;
      model[p].cause = '0;
      model[p].flr_pending = 0;
      model[p].block_purged = 0;
      model[p].purges = 0;
      model[p].events = 0;
      model[p].flr_done = 0;
      flr_done_seen[p] = 0;
      events_seen[p] = 0;
      unavail_since[p] = -1;
      fenced_since[p] = -1;
      fence_pin_cycle[p] = -1;
      held_since[p] = -1;
      stale_since[p] = -1;
      stale_drops_seen[p] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    compare("after reset");

    // each event alone, on every port, then release
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int k = 0; k < 3; k++) begin
        pin_event(port, KINDS[k]);
        expect_fenced_soon(port, KINDS[k].name());
        pin_restore(port);
        wait_quiet();
        compare($sformatf("%s of port %0d", KINDS[k].name(), port));
        pin_release(port);
        repeat (4) @(negedge clk);
        compare($sformatf("release of port %0d", port));
      end
    end

    // events on two ports in the same cycle: both fenced and purged at once
    @(negedge clk);
    link_up[1] = 1'b0;
    flr[3] = 1'b1;
    model_event(1, KIND_LINK_DOWN);
    model_event(3, KIND_FLR);
    @(negedge clk);
    flr[3] = 1'b0;
    expect_fenced_soon(1, "two ports");
    check(fenced[3], "two ports: port 3 not fenced with port 1");
    pin_restore(1);
    wait_quiet();
    compare("two ports at once");
    check(purges_seen.size() >= 2 && purges_seen[$].cycle == purges_seen[$-1].cycle,
          "two ports at once: the purges were not issued in the same cycle");
    pin_release(3);
    pin_release(1);
    repeat (4) @(negedge clk);
    compare("release of two ports");

    // a port whose event comes during another port's purge is purged and contained
    // without waiting for it
    slow_unit = 9;
    slow_delay[0] = 500;
    pin_event(0, KIND_LINK_DOWN);
    pin_restore(0);
    wait_purge_of(0);
    repeat (20) @(negedge clk);
    pin_event(2, KIND_HOT_RESET);
    pin_restore(2);
    wait_purge_of(2);
    check(purges_seen[$].cycle - unavail_since[2] == PURGE_CYCLES - SEEN_CYCLES, $sformatf(
          "joining port: purge of port 2 %0d cycles after it became unavailable",
          purges_seen[$].cycle - unavail_since[2]));
    while (!status[2].purge_done) @(negedge clk);
    check(purge_open[0] && !status[0].purge_done,
          "joining port: port 2 was contained only after port 0");
    model_settle(2);
    wait_quiet();
    slow_delay[0] = 0;
    compare("port joining another port's purge");
    pin_release(0);
    pin_release(2);
    repeat (4) @(negedge clk);
    compare("release of the joining port");

    // a block purge and then a fence purge of one port while another port is purged:
    // neither waits for port 1
    slow_unit = 14;
    slow_delay[1] = 600;
    slow_delay[3] = 200;
    pin_event(1, KIND_FLR);
    wait_purge_of(1);
    @(negedge clk);
    stall[3] = 1'b1;
    model_stall(3);
    wait_purge_of(3);
    repeat (3) @(negedge clk);
    stall[3] = 1'b0;
    pin_event(3, KIND_LINK_DOWN);
    pin_restore(3);
    while (!(purges_seen[$].port == 3 && purges_seen[$].fence)) @(negedge clk);
    check(purge_open[1], "block then fence: the fence purge of port 3 waited for port 1");
    while (!status[3].purge_done) @(negedge clk);
    check(purge_open[1] && !status[1].purge_done,
          "block then fence: port 3 was contained only after port 1");
    wait_quiet();
    slow_unit = -1;
    slow_delay[1] = 0;
    slow_delay[3] = 0;
    compare("block then fence purge next to another purge");
    pin_release(1);
    pin_release(3);
    repeat (4) @(negedge clk);
    compare("release after block then fence");

    // a fence while a unit still walks the block purge of the same port: the fence purge
    // follows its settle time at once, and the port is contained when the unit has
    // answered both purges
    begin
      longint block_cycle;
      longint event_cycle;
      slow_unit = 10;
      slow_delay[2] = 500;
      @(negedge clk);
      stall[2] = 1'b1;
      model_stall(2);
      wait_purge_of(2);
      block_cycle = purges_seen[$].cycle;
      repeat (3) @(negedge clk);
      stall[2] = 1'b0;
      pin_event(2, KIND_HOT_RESET);
      event_cycle = cycle;
      pin_restore(2);
      while (!(purges_seen[$].port == 2 && purges_seen[$].fence) &&
             cycle - event_cycle < 4 * SETTLE_CYCLES) begin
        @(negedge clk);
      end
      check(purges_seen[$].port == 2 && purges_seen[$].fence &&
                purges_seen[$].cycle - event_cycle == PURGE_CYCLES,
            $sformatf("fence joins block: no fence purge of port 2 %0d cycles after the event",
                      PURGE_CYCLES));
      check(unit_owed[2][10] == 2, "fence joins block: the slow unit was not owed two answers");
      slow_delay[2] = 0;
      while (!status[2].purge_done) @(negedge clk);
      check(unit_owed[2][10] == 0, "fence joins block: contained before the slow unit answered");
      check(cycle - block_cycle <= 500 + unit_delay_max + DONE_LATENCY + 2, $sformatf(
            "fence joins block: contained %0d cycles after the block purge", cycle - block_cycle));
      wait_quiet();
      slow_unit = -1;
      compare("fence joining an open block purge");
      pin_release(2);
      repeat (4) @(negedge clk);
      compare("release after the fence joined the block");
    end

    // a second event while the first is settling, and a third while its purge runs
    pin_event(2, KIND_FLR);
    repeat (5) @(negedge clk);
    pin_event(2, KIND_FLR);
    pin_event(2, KIND_HOT_RESET);
    wait_purge_of(2);
    repeat (3) @(negedge clk);
    pin_restore(2);
    pin_event(2, KIND_LINK_DOWN);
    pin_restore(2);
    wait_quiet();
    compare("events during containment");

    // an event on a contained port completes at once, with no new purge
    pin_event(2, KIND_FLR);
    repeat (6) @(negedge clk);
    model_settle(2);
    compare("function-level reset of a contained port");

    // a release before the purge is done is ignored
    pin_release(2);
    slow_unit = 5;
    slow_delay[0] = 400;
    pin_event(0, KIND_HOT_RESET);
    wait_purge_of(0);
    repeat (4) @(negedge clk);
    pin_release(0);
    pin_restore(0);
    repeat (100) @(negedge clk);
    check(!status[0].purge_done && fenced[0], "port 0 done or released while a unit still purges");
    wait_quiet();
    slow_unit = -1;
    slow_delay[0] = 0;
    compare("release during the purge");
    pin_release(0);
    repeat (4) @(negedge clk);
    compare("release after the purge");

    // an event in the cycle of a release wins, and the release is ignored
    pin_event(1, KIND_LINK_DOWN);
    pin_restore(1);
    wait_quiet();
    @(negedge clk);
    release_pulse[1] = 1'b1;
    flr[1] = 1'b1;
    model_event(1, KIND_FLR);
    @(negedge clk);
    release_pulse[1] = 1'b0;
    flr[1] = 1'b0;
    repeat (6) @(negedge clk);
    model_settle(1);
    compare("event in the cycle of a release");
    pin_release(1);
    repeat (4) @(negedge clk);
    compare("release after the event");

    // an event in the cycle after a release starts a new containment
    pin_event(1, KIND_HOT_RESET);
    pin_restore(1);
    wait_quiet();
    pin_release(1);
    pin_event(1, KIND_FLR);
    wait_quiet();
    compare("event right after a release");
    pin_release(1);
    repeat (4) @(negedge clk);

    // stall block: purge without fence, held until release
    @(negedge clk);
    stall[0] = 1'b1;
    model_stall(0);
    wait_quiet();
    compare("stall block");
    check(!fenced[0], "stall block fenced the port");

    // a stall still present at release blocks the port again
    pin_release(0);
    model_stall(0);
    wait_quiet();
    compare("release with the stall still present");
    stall[0] = 1'b0;
    pin_release(0);
    repeat (4) @(negedge clk);
    compare("release of the stall block");

    // an event on a blocked port while its purge runs fences it and purges again
    @(negedge clk);
    stall[2] = 1'b1;
    model_stall(2);
    wait_purge_of(2);
    repeat (2) @(negedge clk);
    stall[2] = 1'b0;
    pin_event(2, KIND_LINK_DOWN);
    pin_restore(2);
    wait_quiet();
    compare("event during a stall block");

    // an event on a blocked port before its purge starts makes it one fence purge
    @(negedge clk);
    stall[1] = 1'b1;
    model_stall(1);
    repeat (4) @(negedge clk);
    stall[1] = 1'b0;
    pin_event(1, KIND_HOT_RESET);
    pin_restore(1);
    wait_quiet();
    compare("event while a stall block settles");
    pin_release(1);

    // an event on a blocked and contained port fences it and purges again
    @(negedge clk);
    stall[3] = 1'b1;
    model_stall(3);
    wait_quiet();
    stall[3] = 1'b0;
    pin_event(3, KIND_FLR);
    wait_quiet();
    compare("event after a stall block");
    pin_release(2);
    pin_release(3);
    repeat (4) @(negedge clk);
    compare("release of the escalated ports");

    // a release of a fence waits for the marks of the epoch it starts
    pin_event(2, KIND_LINK_DOWN);
    pin_restore(2);
    wait_quiet();
    @(negedge clk);
    marks_held[0][2] = 1'b1;
    pin_release_held(2);
    compare("release held by marks");
    repeat (40) @(negedge clk);
    check(status[2].release_held && fenced[2], "held release taken with marks still kept");
    @(negedge clk);
    marks_held[0][2] = 1'b0;
    model_release(2);
    repeat (4) @(negedge clk);
    check(!status[2].release_held, "release still held after the marks ended");
    compare("held release taken");

    // an event cancels a held release
    pin_event(1, KIND_HOT_RESET);
    pin_restore(1);
    wait_quiet();
    @(negedge clk);
    marks_held[3][1] = 1'b1;
    pin_release_held(1);
    pin_event(1, KIND_FLR);
    @(negedge clk);
    marks_held[3][1] = 1'b0;
    wait_quiet();
    repeat (8) @(negedge clk);
    check(!status[1].release_held, "held release kept after an event");
    compare("held release cancelled by an event");
    pin_release(1);
    repeat (4) @(negedge clk);
    compare("release after the cancelled one");

    // A release held for HOLD_CYCLES drops the older completions, and is taken once
    // the marks end. It is not taken while they are still shown.
    pin_event(3, KIND_LINK_DOWN);
    pin_restore(3);
    wait_quiet();
    @(negedge clk);
    marks_held[1][3] = 1'b1;
    pin_release_held(3);
    check(!stale_drop[3], "stale drop at the start of a held release");
    repeat (HOLD_CYCLES - 16) @(negedge clk);
    check(!stale_drop[3] && status[3].release_held, "stale drop before the hold bound");
    repeat (16) @(negedge clk);
    check(stale_drop[3] && stale_drops_seen[3] == 1, "no stale drop at the hold bound");
    repeat (40) @(negedge clk);
    check(stale_drop[3] && status[3].release_held && fenced[3],
          "held release taken at the bound with marks still kept");
    compare("stale drop of a held release");
    marks_held[1][3] = 1'b0;
    model_release(3);
    repeat (4) @(negedge clk);
    check(!stale_drop[3] && !status[3].release_held, "stale drop kept after the release");
    compare("held release taken after the stale drop");

    // an event during the stale drop ends it with the held release
    pin_event(0, KIND_HOT_RESET);
    pin_restore(0);
    wait_quiet();
    @(negedge clk);
    marks_held[2][0] = 1'b1;
    pin_release_held(0);
    while (!stale_drop[0] && held_since[0] >= 0) @(negedge clk);
    repeat (8) @(negedge clk);
    check(stale_drop[0] && stale_drops_seen[0] == 1, "no stale drop of port 0 at the hold bound");
    pin_event(0, KIND_FLR);
    repeat (4) @(negedge clk);
    check(!stale_drop[0] && !status[0].release_held && fenced[0],
          "stale drop or held release kept after an event");
    marks_held[2][0] = 1'b0;
    wait_quiet();
    compare("stale drop ended by an event");
    pin_release(0);
    repeat (4) @(negedge clk);
    compare("release after the ended stale drop");

    // the release of a block is never held
    @(negedge clk);
    stall[3] = 1'b1;
    model_stall(3);
    repeat (2) @(negedge clk);
    stall[3] = 1'b0;
    wait_quiet();
    @(negedge clk);
    marks_held[0][3] = 1'b1;
    pin_release(3);
    repeat (4) @(negedge clk);
    compare("release of a block with marks kept");
    marks_held[0][3] = 1'b0;

    // A flagged completion waits in the enqueue stages of buffer 1 across the
    // release of its fence. The release is held until the stages are empty, so
    // the completion is queued before the epoch of port 1 turns.
    pin_event(1, KIND_FLR);
    wait_quiet();
    @(negedge clk);
    cbuf_enq_busy[1] = 1'b1;
    @(negedge clk);
    release_pulse[1] = 1'b1;
    @(negedge clk);
    release_pulse[1] = 1'b0;
    repeat (6) @(negedge clk);
    check(status[1].release_held && fenced[1] && status[1].purge_done,
          "release of port 1 not held by its enqueue stages");
    repeat (200) @(negedge clk);
    check(status[1].release_held && fenced[1], "release taken with the enqueue stages busy");
    cbuf_enq_busy[1] = 1'b0;
    model_release(1);
    expect_release_within(1, "enqueue stages");
    compare("release held by the enqueue stages");

    // The second fence of port 1 finds the fence walk's CA still in the
    // ingress, and its release waits too. Marks of the older epoch end while
    // the ingress is still busy, so the release follows the ingress alone.
    pin_event(1, KIND_LINK_DOWN);
    pin_restore(1);
    wait_quiet();
    @(negedge clk);
    ing_enq_busy[1] = 1'b1;
    marks_held[2][1] = 1'b1;
    pin_release_held(1);
    repeat (30) @(negedge clk);
    marks_held[2][1] = 1'b0;
    repeat (30) @(negedge clk);
    check(status[1].release_held && fenced[1], "release taken with the ingress still busy");
    ing_enq_busy[1] = 1'b0;
    model_release(1);
    expect_release_within(1, "ingress");
    compare("second release held by the ingress");

    // a busy enqueue path of another port, or of a blocked port, holds nothing
    pin_event(2, KIND_HOT_RESET);
    pin_restore(2);
    @(negedge clk);
    stall[0] = 1'b1;
    model_stall(0);
    repeat (2) @(negedge clk);
    stall[0] = 1'b0;
    wait_quiet();
    @(negedge clk);
    cbuf_enq_busy[3] = 1'b1;
    ing_enq_busy[0] = 1'b1;
    cbuf_enq_busy[0] = 1'b1;
    pin_release(2);
    pin_release(0);
    repeat (4) @(negedge clk);
    compare("releases beside busy enqueue paths");
    cbuf_enq_busy = '0;
    ing_enq_busy = '0;

    // random events, stalls and releases on every port
    for (int round = 0; round < 300; round++) begin
      int port;
      port = $urandom_range(0, NUM_PORTS - 1);
      case ($urandom_range(
          0, 5
      ))
        // a function-level reset counts once per completed containment, and the moment of
        // completion is not known here, so only an idle port gets one
        // whether a block purge has started is known only once the port is quiet
        0, 1: begin
          if (model[port].blocked) wait_quiet();
          pin_event(port, KINDS[$urandom_range(0, model[port].unavail?1 : 2)]);
          pin_restore(port);
        end
        2: begin
          @(negedge clk);
          stall[port] = 1'b1;
          model_stall(port);
          repeat ($urandom_range(1, 4)) @(negedge clk);
          stall[port] = 1'b0;
        end
        default: begin
          wait_quiet();
          compare($sformatf("random round %0d", round));
          pin_release(port);
        end
      endcase
      repeat ($urandom_range(0, 30)) @(negedge clk);
    end
    wait_quiet();
    compare("end of random rounds");
    check(stale_drops_seen[0] == 1 && stale_drops_seen[1] == 0 && stale_drops_seen[2] == 0 &&
              stale_drops_seen[3] == 1,
          "stale drops outside the held releases that reached the bound");

    $display("cycles %0d purges %0d checks %0d errors %0d", cycle, purges_seen.size(), checks,
             errors);
    if (errors == 0 && checks > 500) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
