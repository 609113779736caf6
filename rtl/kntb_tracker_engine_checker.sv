// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_tracker_engine_checker
  import kntb_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic status_fresh_q,
    input kntb_trk_status_t engine_status,
    input kntb_trk_status_t entry_status
);

  // a copy that the engine may act on equals the entry it stands for
  a_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_fresh_q |-> engine_status == entry_status);

endmodule

bind kntb_tracker_engine kntb_tracker_engine_checker u_engine_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .status_fresh_q(status_fresh_q),
    .engine_status (engine_status),
    .entry_status  (entry_status)
);
