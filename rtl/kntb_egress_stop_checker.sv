// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_stop_checker
  import kntb_pkg::*;
#(
  parameter int unsigned PTR_W = 5
) (
  input logic clk,
  input logic rst_n,
  input logic issue_stop_load,
  input logic issue_stop_read,
  input logic issue_stop_msix,
  input logic issue_stop_take,
  input logic xmit_tx_valid,
  input logic xmit_tx_ready,
  input logic [NUM_SLOTS-1:0] xmit_tx_sop,
  input logic [NUM_SLOTS-1:0] slot_keep,
  input logic [NUM_SLOTS-1:0] slot_refund,
  input logic stop_fenced,
  input logic [PTR_W-1:0] load_ptr_q,
  input logic [PTR_W-1:0] take_ptr_q,
  input logic [PTR_W-1:0] sent_ptr_q,
  input logic report_step,
  input logic ntb_ctl_tx_valid,
  input kntb_beat_t ntb_ctl_tx_data,
  input logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  input kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic ctl_ntb_tx_ready
);

  localparam int unsigned DEPTH = 1 << PTR_W;

  logic [PTR_W:0] pending_q;
  logic [PTR_W:0] untaken_q;
  logic [PTR_W:0] unreported_q;
  logic [1:0] starts;

  assign starts = (xmit_tx_valid && xmit_tx_ready) ? 2'($countones(xmit_tx_sop)) : 2'd0;

  // entries written and not yet read at the transmit port or the issue output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      untaken_q <= '0;
      unreported_q <= '0;
    end else begin
      pending_q <= pending_q + (PTR_W + 1)'(issue_stop_load) - (PTR_W + 1)'(starts);
      untaken_q <= untaken_q + (PTR_W + 1)'(issue_stop_load) - (PTR_W + 1)'(issue_stop_take);
      unreported_q <= unreported_q + (PTR_W + 1)'(issue_stop_load) - (PTR_W + 1)'(report_step);
    end
  end

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q < (PTR_W + 1)'(DEPTH));

  // an entry stays until its statistics are reported
  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) unreported_q < (PTR_W + 1)'(DEPTH));

  a_report_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) report_step |-> unreported_q != '0);

  a_start_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (PTR_W + 1)'(starts) <= pending_q);

  a_take_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) issue_stop_take |-> untaken_q != '0);

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_stop_read && issue_stop_msix));

  a_mark_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_stop_read || issue_stop_msix |-> issue_stop_load);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_ptr_q - sent_ptr_q) == PTR_W'(pending_q) && (load_ptr_q - take_ptr_q) == PTR_W'(untaken_q));

  // credits come back only for starts removed while the stop is set
  a_refund_removed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_refund != '0 |-> stop_fenced && ((slot_refund & ~xmit_tx_sop) == '0) &&
      ((slot_refund & slot_keep) == '0));

  // a beat offered at the port stays as it is until it is taken
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ntb_ctl_tx_valid && !ctl_ntb_tx_ready |=> ntb_ctl_tx_valid && $stable(ntb_ctl_tx_data) &&
      $stable(ntb_ctl_tx_sop) && $stable(ntb_ctl_tx_hdr));

  c_tx_held :
  cover property (@(posedge clk) disable iff (!rst_n) ntb_ctl_tx_valid && !ctl_ntb_tx_ready);

  c_two_counted :
  cover property (@(posedge clk) disable iff (!rst_n)
      ntb_ctl_tx_valid && ctl_ntb_tx_ready && (ntb_ctl_tx_sop == '1));

  c_refund :
  cover property (@(posedge clk) disable iff (!rst_n)
      xmit_tx_valid && xmit_tx_ready && (slot_refund != '0));

endmodule

bind kntb_egress_stop kntb_egress_stop_checker #(
    .PTR_W(DISCARD_PTR_W)
) u_stop_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .issue_stop_load  (issue_stop_load),
  .issue_stop_read  (issue_stop_read),
  .issue_stop_msix  (issue_stop_msix),
  .issue_stop_take  (issue_stop_take),
  .xmit_tx_valid    (xmit_tx_valid),
  .xmit_tx_ready    (xmit_tx_ready),
  .xmit_tx_sop      (xmit_tx_sop),
  .slot_keep        (slot_keep),
  .slot_refund      (slot_refund),
  .stop_fenced      (ctn_stop_fenced),
  .load_ptr_q       (load_ptr_q),
  .take_ptr_q       (take_ptr_q),
  .sent_ptr_q       (sent_ptr_q),
  .report_step      (settled_q[report_ptr_q]),
  .ntb_ctl_tx_valid (ntb_ctl_tx_valid),
  .ntb_ctl_tx_data  (ntb_ctl_tx_data),
  .ntb_ctl_tx_sop   (ntb_ctl_tx_sop),
  .ntb_ctl_tx_hdr   (ntb_ctl_tx_hdr),
  .ctl_ntb_tx_ready (ctl_ntb_tx_ready)
);
