module kntb_contain
  import kntb_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 16,
    parameter int unsigned HOLD_CYCLES   = 65536,
    parameter int unsigned QUIET_CYCLES  = 8
) (
    input logic clk,
    input logic rst_n,

    // port events
    input  logic [NUM_PORTS-1:0] ctl_ntb_link_up,
    input  logic [NUM_PORTS-1:0] ctl_ntb_hot_reset,
    input  logic [NUM_PORTS-1:0] ctl_ntb_flr,
    output logic [NUM_PORTS-1:0] ntb_ctl_flr_done,

    // stall blocks and management release
    input logic [NUM_PORTS-1:0] egr_ctn_stall,
    input logic [NUM_PORTS-1:0] regs_ctn_release,

    // purge done pulses of every unit, indexed [unit port][purged port]
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_purge_done,
    // marks that each egress keeps for the next epoch of each peer, indexed [egress port][peer]
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_marks_held,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] trk_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] local_ctn_purge_done,
    // headers and enqueues still on their way into the own buffer of each port
    input logic [NUM_PORTS-1:0] ing_ctn_enq_busy,
    input logic [NUM_PORTS-1:0] cbuf_ctn_enq_busy,

    // to every slice
    output logic [NUM_PORTS-1:0] ctn_fenced,
    output logic [NUM_PORTS-1:0] ctn_unavail,
    output logic [NUM_PORTS-1:0] ctn_blocked,
    output logic [NUM_PORTS-1:0] ctn_purge,
    output logic [NUM_PORTS-1:0] ctn_purge_fence,
    output logic [NUM_PORTS-1:0] ctn_stale_drop,

    // register file
    output kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
    output logic [NUM_PORTS-1:0] ctn_regs_event
);

  localparam int unsigned UNIT_GROUPS = 4;
  localparam int unsigned DONE_W = UNIT_GROUPS * NUM_PORTS;
  localparam int unsigned OWED_W = 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  logic [NUM_PORTS-1:0] link_up_q;
  logic [NUM_PORTS-1:0] link_up_prev_q;
  logic [NUM_PORTS-1:0] hot_reset_q;
  logic [NUM_PORTS-1:0] hot_reset_prev_q;
  logic [NUM_PORTS-1:0] flr_q;
  logic [NUM_PORTS-1:0] stall_q;
  logic [NUM_PORTS-1:0] release_q;
  logic [NUM_PORTS-1:0][DONE_W-1:0] done_q;
  logic [NUM_PORTS-1:0] marks_held_q;
  logic [NUM_PORTS-1:0] enq_busy_q;
  logic [NUM_PORTS-1:0][QUIET_W-1:0] enq_quiet_q;
  logic [NUM_PORTS-1:0] enq_held;

  logic [NUM_PORTS-1:0] event_link_down;
  logic [NUM_PORTS-1:0] event_hot_reset;

  logic [NUM_PORTS-1:0] purge_request;
  logic [NUM_PORTS-1:0] purge_grant;
  logic [NUM_PORTS-1:0] purge_complete;
  logic [NUM_PORTS-1:0] seq_fenced;
  logic [NUM_PORTS-1:0] purge_open_q;
  logic [NUM_PORTS-1:0][DONE_W-1:0][OWED_W-1:0] owed_q;
  logic [NUM_PORTS-1:0] owed_none;

  // input registers
  // a level already present when reset ends is not an event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= '0;
      link_up_prev_q <= '0;
      hot_reset_q <= '1;
      hot_reset_prev_q <= '1;
      flr_q <= '0;
      stall_q <= '0;
      release_q <= '0;
      done_q <= '0;
      marks_held_q <= '0;
      enq_busy_q <= '0;
    end else begin
      link_up_q <= ctl_ntb_link_up;
      link_up_prev_q <= link_up_q;
      hot_reset_q <= ctl_ntb_hot_reset;
      hot_reset_prev_q <= hot_reset_q;
      flr_q <= ctl_ntb_flr;
      stall_q <= egr_ctn_stall;
      release_q <= regs_ctn_release;
      enq_busy_q <= ing_ctn_enq_busy | cbuf_ctn_enq_busy;
      for (int peer = 0; peer < NUM_PORTS; peer++) begin
        logic held;
        held = 1'b0;
        for (int egress = 0; egress < NUM_PORTS; egress++) begin
          held = held || egr_ctn_marks_held[egress][peer];
        end
        marks_held_q[peer] <= held;
      end
      for (int purged = 0; purged < NUM_PORTS; purged++) begin
        for (int unit = 0; unit < NUM_PORTS; unit++) begin
          done_q[purged][0*NUM_PORTS+unit] <= cbuf_ctn_purge_done[unit][purged];
          done_q[purged][1*NUM_PORTS+unit] <= egr_ctn_purge_done[unit][purged];
          done_q[purged][2*NUM_PORTS+unit] <= trk_ctn_purge_done[unit][purged];
          done_q[purged][3*NUM_PORTS+unit] <= local_ctn_purge_done[unit][purged];
        end
      end
    end
  end

  // A fence release waits QUIET_CYCLES past the last busy cycle of the port's enqueue path, so
  // that the queue hint of its last link reaches every egress before the port is available again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_quiet_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (enq_busy_q[port]) begin
          enq_quiet_q[port] <= QUIET_W'(QUIET_CYCLES);
        end else if (enq_quiet_q[port] != '0) begin
          enq_quiet_q[port] <= enq_quiet_q[port] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      enq_held[port] = enq_busy_q[port] || (enq_quiet_q[port] != '0);
    end
  end

  assign event_link_down = link_up_prev_q & ~link_up_q;
  assign event_hot_reset = hot_reset_q & ~hot_reset_prev_q;

  // one sequencer per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_seq
    kntb_contain_seq #(
        .SETTLE_CYCLES(SETTLE_CYCLES),
        .HOLD_CYCLES  (HOLD_CYCLES)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .event_link_down(event_link_down[port]),
        .event_hot_reset(event_hot_reset[port]),
        .event_flr      (flr_q[port]),
        .stall          (stall_q[port]),
        .release_request(release_q[port]),
        .marks_held     (marks_held_q[port]),
        .enq_busy       (enq_held[port]),
        .purge_request  (purge_request[port]),
        .purge_grant    (purge_grant[port]),
        .purge_complete (purge_complete[port]),
        .fenced         (seq_fenced[port]),
        .blocked        (ctn_blocked[port]),
        .unavail        (ctn_unavail[port]),
        .status         (ctn_regs_status[port]),
        .contained_event(ctn_regs_event[port]),
        .flr_done       (ntb_ctl_flr_done[port]),
        .stale_drop     (ctn_stale_drop[port])
    );
  end : g_seq

  assign ctn_fenced = seq_fenced;

  // purge grants
  // A port is granted as soon as it asks, whatever purges are open. Its
  // sequencer asks again before its open purge is complete only for the fence
  // that follows a block, so a unit owes at most two answers for a port.
  assign purge_grant = purge_request;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      owed_none[port] = 1'b1;
      for (int unit = 0; unit < DONE_W; unit++) begin
        if (owed_q[port][unit] != '0) begin
          owed_none[port] = 1'b0;
        end
      end
      purge_complete[port] = purge_open_q[port] && owed_none[port];
    end
  end

  // answers owed per unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int unit = 0; unit < DONE_W; unit++) begin
          owed_q[port][unit] <= owed_q[port][unit] + OWED_W'(purge_grant[port]) -
              OWED_W'(done_q[port][unit]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_open_q <= '0;
      ctn_purge <= '0;
      ctn_purge_fence <= '0;
    end else begin
      ctn_purge <= purge_grant;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (purge_grant[port]) begin
          purge_open_q[port] <= 1'b1;
          ctn_purge_fence[port] <= seq_fenced[port];
        end else if (purge_complete[port]) begin
          purge_open_q[port] <= 1'b0;
        end
      end
    end
  end

endmodule
