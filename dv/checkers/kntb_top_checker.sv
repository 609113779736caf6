// invariants at the ports of the bridge, bound into kntb_top
module kntb_top_checker
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [NUM_PORTS-1:0] ctl_ntb_rx_valid,
  input kntb_beat_t [NUM_PORTS-1:0] ctl_ntb_rx_data,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_sop,
  input kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
  input kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ntb_ctl_rx_credit,
  input logic [NUM_PORTS-1:0] ntb_ctl_tx_valid,
  input kntb_beat_t [NUM_PORTS-1:0] ntb_ctl_tx_data,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  input kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic [NUM_PORTS-1:0] ctl_ntb_tx_ready,
  input kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit,
  input kntb_credit_infinite_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,
  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ntb_port_cfg,
  input logic [NUM_PORTS-1:0] ctl_ntb_link_up,
  input logic [NUM_PORTS-1:0] ctl_ntb_hot_reset,
  input logic [NUM_PORTS-1:0] ctl_ntb_flr,
  input logic ntb_mgmt_awready,
  input logic ntb_mgmt_wready,
  input logic ntb_mgmt_arready,
  input logic ntb_mgmt_bvalid,
  input logic ntb_mgmt_rvalid
);

  int unsigned tx_violations[NUM_PORTS];
  int unsigned rx_violations[NUM_PORTS];
  logic [NUM_PORTS-1:0] link_up_before;
  logic [NUM_PORTS-1:0] hot_reset_before;
  logic [NUM_PORTS-1:0] port_event;

  // link down, hot reset and function-level reset events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_before <= '1;
      hot_reset_before <= '0;
    end else begin
      link_up_before <= ctl_ntb_link_up;
      hot_reset_before <= ctl_ntb_hot_reset;
    end
  end
  assign port_event = (link_up_before & ~ctl_ntb_link_up) | (ctl_ntb_hot_reset & ~hot_reset_before) | ctl_ntb_flr;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : port_checkers
    kntb_stream_checker #(
      .NAME($sformatf("transmit checker of port %0d", port)),
      .BRIDGE_SENDS(1'b1),
      .CHECK_FILL(1'b1)
    ) transmit (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ntb_ctl_tx_valid[port]),
      .ready(ctl_ntb_tx_ready[port]),
      .data(ntb_ctl_tx_data[port]),
      .sop(ntb_ctl_tx_sop[port]),
      .hdr(ntb_ctl_tx_hdr[port]),
      .credit(ctl_ntb_tx_credit[port]),
      .credit_infinite(ctl_ntb_tx_credit_infinite[port]),
      .port_cfg(ctl_ntb_port_cfg[port]),
      .port_event(port_event[port]),
      .violations(tx_violations[port])
    );

    kntb_stream_checker #(
      .NAME($sformatf("receive checker of port %0d", port)),
      .BRIDGE_SENDS(1'b0),
      .CHECK_FILL(1'b0)
    ) receive (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ctl_ntb_rx_valid[port]),
      .ready(1'b1),
      .data(ctl_ntb_rx_data[port]),
      .sop(ctl_ntb_rx_sop[port]),
      .hdr(ctl_ntb_rx_hdr[port]),
      .credit(ntb_ctl_rx_credit[port]),
      .credit_infinite('0),
      .port_cfg(ctl_ntb_port_cfg[port]),
      .port_event(port_event[port]),
      .violations(rx_violations[port])
    );
  end

  // management port closed while in reset, from the second edge of reset on
  mgmt_quiet_in_reset: assert property (@(posedge clk)
    (!rst_n ##1 !rst_n) |-> !ntb_mgmt_awready && !ntb_mgmt_wready && !ntb_mgmt_arready && !ntb_mgmt_bvalid && !ntb_mgmt_rvalid)
    else $error("management port ready or valid while in reset");
endmodule
