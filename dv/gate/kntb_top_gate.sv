// the synthesized netlist has no parameters and flat vector ports, and takes the place of the RTL top
module kntb_top
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // controller receive
  input logic [NUM_PORTS-1:0] ctl_ntb_rx_valid,
  input kntb_beat_t [NUM_PORTS-1:0] ctl_ntb_rx_data,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_sop,
  input kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
  input kntb_bar_hit_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit,
  output kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ntb_ctl_rx_credit,

  // controller transmit
  output logic [NUM_PORTS-1:0] ntb_ctl_tx_valid,
  output kntb_beat_t [NUM_PORTS-1:0] ntb_ctl_tx_data,
  output logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  output kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic [NUM_PORTS-1:0] ctl_ntb_tx_ready,
  input kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit,
  input kntb_credit_infinite_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,

  // controller configuration and port events
  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ntb_port_cfg,
  input logic [NUM_PORTS-1:0] ctl_ntb_link_up,
  input logic [NUM_PORTS-1:0] ctl_ntb_hot_reset,
  input logic [NUM_PORTS-1:0] ctl_ntb_flr,
  output logic [NUM_PORTS-1:0] ntb_ctl_flr_done,

  // management
  input logic mgmt_ntb_awvalid,
  output logic ntb_mgmt_awready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_awaddr,
  input logic [2:0] mgmt_ntb_awprot,
  input logic mgmt_ntb_wvalid,
  output logic ntb_mgmt_wready,
  input logic [AXIL_DATA_W-1:0] mgmt_ntb_wdata,
  input logic [AXIL_DATA_W/8-1:0] mgmt_ntb_wstrb,
  output logic ntb_mgmt_bvalid,
  input logic mgmt_ntb_bready,
  output logic [1:0] ntb_mgmt_bresp,
  input logic mgmt_ntb_arvalid,
  output logic ntb_mgmt_arready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_araddr,
  input logic [2:0] mgmt_ntb_arprot,
  output logic ntb_mgmt_rvalid,
  input logic mgmt_ntb_rready,
  output logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata,
  output logic [1:0] ntb_mgmt_rresp,
  output logic ntb_mgmt_irq
);

  kntb_top_netlist u_netlist (.*);

endmodule
