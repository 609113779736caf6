// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_tracker_engine_checker
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic status_fresh_q,
    input kntb_trk_status_t engine_status,
    input kntb_trk_status_t entry_status,
    input logic [NUM_PORTS-1:0] purge_request,
    input logic [NUM_PORTS-1:0] purge_pending_q,
    input logic [NUM_PORTS-1:0] left_q,
    input logic [NUM_PORTS-1:0] room_q,
    input logic [NUM_PORTS-1:0] stuck_q
);

  // a copy that the engine may act on equals the entry it stands for
  a_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_fresh_q |-> engine_status == entry_status);

  // An own-port purge that left reads is taken up again without a new purge pulse only once a
  // requester it left has room or has been given up, so it never spins over reads it must leave.
  a_own_again_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !purge_pending_q[PORT] ##1 purge_pending_q[PORT] && !$past(purge_request[PORT]) |->
      $past((left_q & (room_q | stuck_q)) != '0));

endmodule

bind kntb_tracker_engine kntb_tracker_engine_checker #(
    .PORT(PORT)
) u_engine_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .status_fresh_q (status_fresh_q),
    .engine_status  (engine_status),
    .entry_status   (entry_status),
    .purge_request  (purge_request),
    .purge_pending_q(purge_pending_q),
    .left_q         (left_q),
    .room_q         (room_q),
    .stuck_q        (stuck_q)
);
