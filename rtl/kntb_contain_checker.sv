// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_contain_checker
  import kntb_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 16,
    parameter int unsigned HOLD_CYCLES   = 65536,
    parameter int unsigned QUIET_CYCLES  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] ntb_ctl_flr_done,
    input logic [NUM_PORTS-1:0] regs_ctn_release,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_marks_held,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] trk_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] local_ctn_purge_done,
    input logic [NUM_PORTS-1:0] ing_ctn_enq_busy,
    input logic [NUM_PORTS-1:0] cbuf_ctn_enq_busy,
    input logic [NUM_PORTS-1:0] ctn_fenced,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    input logic [NUM_PORTS-1:0] ctn_blocked,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic [NUM_PORTS-1:0] ctn_stale_drop,
    input kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
    input logic [NUM_PORTS-1:0] ctn_regs_event
);

  localparam int unsigned DONE_W = 4 * NUM_PORTS;
  localparam int unsigned PURGE_AGE = SETTLE_CYCLES + 1;
  localparam int unsigned AGE_W = $clog2(PURGE_AGE + 2);
  localparam int unsigned OWED_W = 2;
  localparam int unsigned HELD_W = $clog2(HOLD_CYCLES + 1);
  localparam int unsigned QUIET_AGE = QUIET_CYCLES + 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_AGE + 1);

  logic [NUM_PORTS-1:0][DONE_W-1:0] done_in;
  logic [NUM_PORTS-1:0][DONE_W-1:0][OWED_W-1:0] owed_q;
  logic [NUM_PORTS-1:0][DONE_W-1:0] owed_any;
  logic [NUM_PORTS-1:0] purge_open_q;
  logic [NUM_PORTS-1:0] last_fence_q;
  logic [NUM_PORTS-1:0] unavail_prev_q;
  logic [NUM_PORTS-1:0] fenced_prev_q;
  logic [NUM_PORTS-1:0][AGE_W-1:0] unavail_age_q;
  logic [NUM_PORTS-1:0][AGE_W-1:0] fenced_age_q;
  logic [NUM_PORTS-1:0][AGE_W-1:0] unavail_age;
  logic [NUM_PORTS-1:0][AGE_W-1:0] fenced_age;
  logic [NUM_PORTS-1:0] done_rise;
  logic [NUM_PORTS-1:0] purge_done_prev_q;
  logic [NUM_PORTS-1:0] marks_held;
  logic [NUM_PORTS-1:0] held_prev_q;
  logic [NUM_PORTS-1:0][HELD_W-1:0] held_age_q;
  logic [NUM_PORTS-1:0][HELD_W-1:0] held_age;
  logic [NUM_PORTS-1:0][QUIET_W-1:0] quiet_age_q;

  always_comb begin
    for (int peer = 0; peer < NUM_PORTS; peer++) begin
      marks_held[peer] = 1'b0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        marks_held[peer] = marks_held[peer] || egr_ctn_marks_held[egress][peer];
      end
    end
  end

  always_comb begin
    for (int purged = 0; purged < NUM_PORTS; purged++) begin
      for (int unit = 0; unit < NUM_PORTS; unit++) begin
        done_in[purged][0*NUM_PORTS+unit] = cbuf_ctn_purge_done[unit][purged];
        done_in[purged][1*NUM_PORTS+unit] = egr_ctn_purge_done[unit][purged];
        done_in[purged][2*NUM_PORTS+unit] = trk_ctn_purge_done[unit][purged];
        done_in[purged][3*NUM_PORTS+unit] = local_ctn_purge_done[unit][purged];
      end
    end
  end

  // answers owed by every unit, independent of the design's own counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      purge_open_q <= '0;
      last_fence_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int unit = 0; unit < DONE_W; unit++) begin
          owed_q[port][unit] <= owed_q[port][unit] + OWED_W'(ctn_purge[port]) -
              OWED_W'(done_in[port][unit]);
        end
        if (ctn_purge[port]) begin
          purge_open_q[port] <= 1'b1;
          last_fence_q[port] <= ctn_purge_fence[port];
        end else if (done_rise[port]) begin
          purge_open_q[port] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int unit = 0; unit < DONE_W; unit++) begin
        owed_any[port][unit] = owed_q[port][unit] != '0;
      end
    end
  end

  // cycles since the port became unavailable, and since it was fenced, counting
  // from 0 in the cycle of the change, so a fence after a block starts again
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      unavail_age[port] = (ctn_unavail[port] && !unavail_prev_q[port]) ? '0 : unavail_age_q[port];
      fenced_age[port]  = (ctn_fenced[port] && !fenced_prev_q[port]) ? '0 : fenced_age_q[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unavail_prev_q <= '0;
      fenced_prev_q <= '0;
      unavail_age_q <= '0;
      fenced_age_q <= '0;
      purge_done_prev_q <= '0;
    end else begin
      unavail_prev_q <= ctn_unavail;
      fenced_prev_q  <= ctn_fenced;
      for (int port = 0; port < NUM_PORTS; port++) begin
        purge_done_prev_q[port] <= ctn_regs_status[port].purge_done;
        unavail_age_q[port] <= unavail_age[port] + AGE_W'(unavail_age[port] != '1);
        fenced_age_q[port] <= fenced_age[port] + AGE_W'(fenced_age[port] != '1);
      end
    end
  end

  // cycles a release has been held, from 0 in its first held cycle
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_age[port] = held_prev_q[port] ? held_age_q[port] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_prev_q <= '0;
      held_age_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        held_prev_q[port] <= ctn_regs_status[port].release_held;
        if (held_age[port] != HELD_W'(HOLD_CYCLES)) begin
          held_age_q[port] <= held_age[port] + 1'b1;
        end else begin
          held_age_q[port] <= held_age[port];
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign done_rise[port] = ctn_regs_status[port].purge_done && !purge_done_prev_q[port];

    // containment ends only after every unit answered its purge
    contained_after_every_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_rise[port] |-> purge_open_q[port] && owed_any[port] == '0);

    // a fenced port is contained only by a fence purge
    contained_by_fence :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_rise[port] && ctn_fenced[port] |-> last_fence_q[port]);

    // a block purge follows the block, and a fence purge the event that fenced the port
    purge_after_settle :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_purge[port] |-> ctn_unavail[port] &&
        (ctn_purge_fence[port] ? fenced_age[port] : unavail_age[port]) == AGE_W'(PURGE_AGE));

    fenced_is_unavailable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ctn_fenced[port] || ctn_blocked[port]) |-> ctn_unavail[port]);

    fenced_or_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) !(ctn_fenced[port] && ctn_blocked[port]));

    status_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_regs_status[port].fenced == ctn_fenced[port] &&
        ctn_regs_status[port].blocked == ctn_blocked[port]);

    flr_done_when_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
      ntb_ctl_flr_done[port] |-> ctn_fenced[port] && ctn_regs_status[port].purge_done);

    event_when_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_regs_event[port] |-> ctn_regs_status[port].purge_done);

    // only a release readmits a port, at once or once it is no longer held
    unavailable_until_release :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        ctn_unavail[port]
    ) |-> ($past(
        regs_ctn_release[port], 2
    ) || $past(
        ctn_regs_status[port].release_held
    )) && $past(
        ctn_regs_status[port].purge_done
    ));

    // cycles since the enqueue path of the port was last seen busy, saturated
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_age_q[port] <= '0;
      end else if (ing_ctn_enq_busy[port] || cbuf_ctn_enq_busy[port]) begin
        quiet_age_q[port] <= '0;
      end else if (quiet_age_q[port] != QUIET_W'(QUIET_AGE)) begin
        quiet_age_q[port] <= quiet_age_q[port] + 1'b1;
      end
    end

    // a fence ends only once nothing is on its way into the own buffer, so
    // nothing that the port sent before the fence takes the epoch it starts
    fence_ends_enq_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        ctn_fenced[port]
    ) |-> quiet_age_q[port] == QUIET_W'(QUIET_AGE));

    // a fence ends only when no egress keeps marks for the epoch it starts
    fence_ends_without_marks :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        ctn_fenced[port]
    ) |-> !$past(
        marks_held[port], 2
    ));

    release_held_when_fenced :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_regs_status[port].release_held |-> ctn_fenced[port] && ctn_regs_status[port].purge_done);

    // the older completions are dropped exactly from HOLD_CYCLES after the hold began
    stale_drop_after_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_stale_drop[port] == (ctn_regs_status[port].release_held &&
        held_age[port] == HELD_W'(HOLD_CYCLES)));

    release_held_cover :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(
        ctn_regs_status[port].release_held
    ) && !ctn_fenced[port]);

    // only the fence that follows a block is granted before the block is answered
    purge_after_previous_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_purge[port] && owed_any[port] != '0 |-> ctn_purge_fence[port] && !last_fence_q[port]);

    done_only_when_owed :
    assert property (@(posedge clk) disable iff (!rst_n) (done_in[port] & ~owed_any[port]) == '0);

    for (genvar unit = 0; unit < DONE_W; unit++) begin : g_unit
      at_most_two_owed :
      assert property (@(posedge clk) disable iff (!rst_n) owed_q[port][unit] != '1);
    end : g_unit

    purge_fence_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      purge_open_q[port] && !ctn_purge[port] |-> $stable(ctn_purge_fence[port]));
  end : g_port

endmodule

bind kntb_contain kntb_contain_checker #(
    .SETTLE_CYCLES(SETTLE_CYCLES),
    .HOLD_CYCLES  (HOLD_CYCLES),
    .QUIET_CYCLES (QUIET_CYCLES)
) u_contain_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ntb_ctl_flr_done    (ntb_ctl_flr_done),
    .regs_ctn_release    (regs_ctn_release),
    .cbuf_ctn_purge_done (cbuf_ctn_purge_done),
    .egr_ctn_purge_done  (egr_ctn_purge_done),
    .egr_ctn_marks_held  (egr_ctn_marks_held),
    .trk_ctn_purge_done  (trk_ctn_purge_done),
    .local_ctn_purge_done(local_ctn_purge_done),
    .ing_ctn_enq_busy    (ing_ctn_enq_busy),
    .cbuf_ctn_enq_busy   (cbuf_ctn_enq_busy),
    .ctn_fenced          (ctn_fenced),
    .ctn_unavail         (ctn_unavail),
    .ctn_blocked         (ctn_blocked),
    .ctn_purge           (ctn_purge),
    .ctn_purge_fence     (ctn_purge_fence),
    .ctn_stale_drop      (ctn_stale_drop),
    .ctn_regs_status     (ctn_regs_status),
    .ctn_regs_event      (ctn_regs_event)
);
