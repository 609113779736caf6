// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_reseg_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic sched_issue_valid,
  input logic issue_sched_ready,
  input logic issue_xmit_valid,
  input kntb_piece_t issue_xmit_piece,
  input logic xmit_issue_ready,
  input logic [2:0] max_payload
);

  a_grant_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sched_issue_valid |-> issue_sched_ready);

  a_piece_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_xmit_valid && !xmit_issue_ready |=>
      issue_xmit_valid && $stable(
      issue_xmit_piece
  ));

  // posted pieces never exceed the max payload size
  a_piece_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_xmit_valid && !issue_xmit_piece.internal && (issue_xmit_piece.tlp_class == CLS_P) |->
      ({issue_xmit_piece.hdr.length, 2'b00} <= 12'(max_payload_bytes(
      max_payload
  ))) && (issue_xmit_piece.hdr.length != '0));

endmodule

bind kntb_reseg_issue kntb_reseg_checker u_reseg_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .sched_issue_valid(sched_issue_valid),
  .issue_sched_ready(issue_sched_ready),
  .issue_xmit_valid (issue_xmit_valid),
  .issue_xmit_piece (issue_xmit_piece),
  .xmit_issue_ready (xmit_issue_ready),
  .max_payload      (ctl_issue_port_cfg.max_payload)
);
