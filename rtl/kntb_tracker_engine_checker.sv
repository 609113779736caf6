// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_tracker_engine_checker
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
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
    input logic [NUM_PORTS-1:0] stuck_q,
    input kntb_trk_engine_e engine_q,
    input logic [INDEX_W-1:0] engine_entry_q,
    input logic walk_fence,
    input logic list_append,
    input logic list_service_q,
    input logic list_keep,
    input logic [ENTRIES-1:0] listed_q,
    input logic [INDEX_W:0] list_count_q[NUM_PORTS],
    input logic [NUM_PORTS-1:0] purge_done
);

  int listed_total;

  always_comb begin
    listed_total = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      listed_total += int'(list_count_q[port]);
    end
  end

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

  // lists of fenced reads
  a_list_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      listed_total == $countones(listed_q) && !(list_append && listed_q[engine_entry_q]));

  a_list_fence_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_append |-> walk_fence && status_fresh_q && engine_status.state == TRK_ACTIVE &&
      engine_status.head);

  a_list_taken_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_service_q && engine_q == ENG_PURGE && status_fresh_q && !list_keep |->
      engine_status.state == TRK_ACTIVE && engine_status.head);

  a_lists_empty_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      purge_done[PORT] |-> listed_q == '0 && !list_service_q);

endmodule

bind kntb_tracker_engine kntb_tracker_engine_checker #(
    .PORT   (PORT),
    .ENTRIES(ENTRIES)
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
    .stuck_q        (stuck_q),
    .engine_q       (engine_q),
    .engine_entry_q (engine_entry_q),
    .walk_fence     (walk_fence),
    .list_append    (list_append),
    .list_service_q (list_service_q),
    .list_keep      (list_keep),
    .listed_q       (listed_q),
    .list_count_q   (list_count_q),
    .purge_done     (purge_done)
);
