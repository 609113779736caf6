// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_regs_msix_checker
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [NUM_PORTS-1:0][MSIX_VECTORS-1:0] mask_q,
  input logic [NUM_PORTS-1:0][MSIX_VECTORS-1:0] pending_q,
  input logic [NUM_PORTS-1:0][MSIX_VECTORS-1:0] after_q,
  input logic [NUM_PORTS-1:0] enable_q,
  input logic [NUM_PORTS-1:0] function_mask_q,
  input logic [NUM_PORTS-1:0][$clog2(MSIX_SLOTS+1)-1:0] slots_q,
  input logic [NUM_PORTS-1:0] send,
  input logic [NUM_PORTS-1:0][MSIX_VECTOR_W-1:0] send_vector,
  input logic [NUM_PORTS-1:0] msix_regs_credit
);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_slots_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) int'(slots_q[port]) <= int'(MSIX_SLOTS));

    a_send_with_slot :
    assert property (@(posedge clk) disable iff (!rst_n) send[port] |-> slots_q[port] != '0);

    a_credit_was_spent :
    assert property (@(posedge clk) disable iff (!rst_n)
        msix_regs_credit[port] |-> int'(slots_q[port]) < int'(MSIX_SLOTS));

    // only a pending vector that no mask holds is sent
    a_send_unmasked :
    assert property (@(posedge clk) disable iff (!rst_n)
        send[port] |-> enable_q[port] && !function_mask_q[port] && pending_q[port][send_vector[port]]
            && !mask_q[port][send_vector[port]]);

    // round robin: the lowest ready vector above the last sent one, or the lowest of all
    a_send_rotating :
    assert property (@(posedge clk) disable iff (!rst_n)
                     send[port] |-> (((pending_q[port] & ~mask_q[port] & after_q[port]) != '0) ?
                         after_q[port][send_vector[port]]
                         && ((pending_q[port] & ~mask_q[port] & after_q[port])
                             & ((32'd1 << send_vector[port]) - 32'd1)) == '0 :
                         ((pending_q[port] & ~mask_q[port]) & ((32'd1 << send_vector[port]) - 32'd1))
                             == '0));

    // a pending vector that may be sent leaves once a slot is free
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable_q[port] && !function_mask_q[port] && (pending_q[port] & ~mask_q[port]) != '0
            && slots_q[port] != '0 |-> send[port]);
  end

endmodule

bind kntb_regs_msix kntb_regs_msix_checker u_regs_msix_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .mask_q          (mask_q),
  .pending_q       (pending_q),
  .after_q         (after_q),
  .enable_q        (enable_q),
  .function_mask_q (function_mask_q),
  .slots_q         (slots_q),
  .send            (send),
  .send_vector     (send_vector),
  .msix_regs_credit(msix_regs_credit)
);
