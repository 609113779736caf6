bind kntb_top kntb_known_checker #(
  .WIDTH($bits(kntb_pkg::kntb_credit_inc_t) * kntb_pkg::NUM_PORTS * kntb_pkg::NUM_CLASSES +
      kntb_pkg::NUM_PORTS * (2 + kntb_pkg::NUM_SLOTS) + 12)
) u_known (
  .clk  (clk),
  .rst_n(rst_n),
  .value({
    ntb_ctl_rx_credit,
    ntb_ctl_tx_valid,
    ntb_ctl_tx_sop,
    ntb_ctl_flr_done,
    ntb_mgmt_awready,
    ntb_mgmt_wready,
    ntb_mgmt_bvalid,
    ntb_mgmt_bresp,
    ntb_mgmt_arready,
    ntb_mgmt_rvalid,
    ntb_mgmt_rresp,
    ntb_mgmt_irq
  })
);
