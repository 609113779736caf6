bind kntb_contain kntb_known_checker #(
    .WIDTH(8 * kntb_pkg::NUM_PORTS + $bits(kntb_pkg::kntb_ctn_status_t) * kntb_pkg::NUM_PORTS)
) u_known (
    .clk  (clk),
    .rst_n(rst_n),
    .value({
      ntb_ctl_flr_done,
      ctn_fenced,
      ctn_unavail,
      ctn_blocked,
      ctn_purge,
      ctn_purge_fence,
      ctn_stale_drop,
      ctn_regs_status,
      ctn_regs_event
    })
);
