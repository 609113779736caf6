interface kntb_port_if
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n
);
  logic rx_valid;
  kntb_beat_t rx_data;
  logic [NUM_SLOTS-1:0] rx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] rx_hdr;
  kntb_bar_hit_t [NUM_SLOTS-1:0] rx_bar_hit;
  kntb_credit_inc_t [NUM_CLASSES-1:0] rx_credit;

  logic tx_valid;
  kntb_beat_t tx_data;
  logic [NUM_SLOTS-1:0] tx_sop;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] tx_hdr;
  logic tx_ready;
  kntb_credit_inc_t [NUM_CLASSES-1:0] tx_credit;
  kntb_credit_infinite_t [NUM_CLASSES-1:0] tx_credit_infinite;

  kntb_port_cfg_t port_cfg;
  logic link_up;
  logic hot_reset;
  logic flr;
  logic flr_done;
endinterface
