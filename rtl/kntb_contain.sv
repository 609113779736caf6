module kntb_contain
  import kntb_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 16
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

    // purge done pulses of every unit
    input logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input logic [NUM_PORTS-1:0] egr_ctn_purge_done,
    input logic [NUM_PORTS-1:0] trk_ctn_purge_done,
    input logic [NUM_PORTS-1:0] local_ctn_purge_done,

    // to every slice
    output logic [NUM_PORTS-1:0] ctn_fenced,
    output logic [NUM_PORTS-1:0] ctn_unavail,
    output logic [NUM_PORTS-1:0] ctn_blocked,
    output logic [NUM_PORTS-1:0] ctn_purge,
    output logic ctn_purge_fence,

    // register file
    output kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
    output logic [NUM_PORTS-1:0] ctn_regs_event
);

  localparam int unsigned UNIT_GROUPS = 4;
  localparam int unsigned DONE_W = UNIT_GROUPS * NUM_PORTS;

  logic [NUM_PORTS-1:0] link_up_q;
  logic [NUM_PORTS-1:0] link_up_prev_q;
  logic [NUM_PORTS-1:0] hot_reset_q;
  logic [NUM_PORTS-1:0] hot_reset_prev_q;
  logic [NUM_PORTS-1:0] flr_q;
  logic [NUM_PORTS-1:0] stall_q;
  logic [NUM_PORTS-1:0] release_q;
  logic [DONE_W-1:0] done_q;

  logic [NUM_PORTS-1:0] event_link_down;
  logic [NUM_PORTS-1:0] event_hot_reset;

  logic [NUM_PORTS-1:0] purge_request;
  logic [NUM_PORTS-1:0] purge_grant;
  logic [NUM_PORTS-1:0] purge_complete;
  logic [NUM_PORTS-1:0] seq_fenced;
  logic purge_busy_q;
  kntb_port_t purge_port_q;
  logic [DONE_W-1:0] done_mask_q;
  kntb_port_t round_robin_q;
  logic grant_any;
  kntb_port_t grant_port;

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
    end else begin
      link_up_q <= ctl_ntb_link_up;
      link_up_prev_q <= link_up_q;
      hot_reset_q <= ctl_ntb_hot_reset;
      hot_reset_prev_q <= hot_reset_q;
      flr_q <= ctl_ntb_flr;
      stall_q <= egr_ctn_stall;
      release_q <= regs_ctn_release;
      done_q <= {local_ctn_purge_done, trk_ctn_purge_done, egr_ctn_purge_done, cbuf_ctn_purge_done};
    end
  end

  assign event_link_down = link_up_prev_q & ~link_up_q;
  assign event_hot_reset = hot_reset_q & ~hot_reset_prev_q;

  // one sequencer per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_seq
    kntb_contain_seq #(
        .SETTLE_CYCLES(SETTLE_CYCLES)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .event_link_down(event_link_down[port]),
        .event_hot_reset(event_hot_reset[port]),
        .event_flr      (flr_q[port]),
        .stall          (stall_q[port]),
        .release_request(release_q[port]),
        .purge_request  (purge_request[port]),
        .purge_grant    (purge_grant[port]),
        .purge_complete (purge_complete[port]),
        .fenced         (seq_fenced[port]),
        .blocked        (ctn_blocked[port]),
        .unavail        (ctn_unavail[port]),
        .status         (ctn_regs_status[port]),
        .contained_event(ctn_regs_event[port]),
        .flr_done       (ntb_ctl_flr_done[port])
    );
  end : g_seq

  assign ctn_fenced = seq_fenced;

  // purge arbiter
  // the done pulses do not name the port purged, so one purge runs at a time
  always_comb begin
    grant_any  = 1'b0;
    grant_port = round_robin_q;
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      if (purge_request[round_robin_q+PORT_W'(offset)]) begin
        grant_any  = 1'b1;
        grant_port = round_robin_q + PORT_W'(offset);
      end
    end
    grant_any = grant_any && !purge_busy_q;
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_grant[port] = grant_any && (grant_port == PORT_W'(port));
      purge_complete[port] = purge_busy_q && (&done_mask_q) && (purge_port_q == PORT_W'(port));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_busy_q <= 1'b0;
      purge_port_q <= '0;
      done_mask_q <= '0;
      round_robin_q <= '0;
      ctn_purge <= '0;
      ctn_purge_fence <= 1'b0;
    end else begin
      ctn_purge <= purge_grant;
      if (grant_any) begin
        purge_busy_q <= 1'b1;
        purge_port_q <= grant_port;
        done_mask_q <= '0;
        round_robin_q <= grant_port + 1'b1;
        ctn_purge_fence <= seq_fenced[grant_port];
      end else if (purge_busy_q) begin
        if (&done_mask_q) begin
          purge_busy_q <= 1'b0;
          done_mask_q  <= '0;
        end else begin
          done_mask_q <= done_mask_q | done_q;
        end
      end
    end
  end

endmodule
