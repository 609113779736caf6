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
  input logic [2:0] max_payload,
  input logic [2:0] max_read,
  input logic rcb_128
);

  logic [PAGE_LOG2:0] piece_end;
  logic [LA_W-1:0] piece_end_low;

  assign piece_end = {1'b0, issue_xmit_piece.hdr.addr[PAGE_LOG2-1:0]} +
      (PAGE_LOG2 + 1)'({length_dws(issue_xmit_piece.hdr.length), 2'b00});
  assign piece_end_low = {issue_xmit_piece.hdr.lower_addr[LA_W-1:2], 2'b00} +
      {issue_xmit_piece.hdr.length[LA_W-3:0], 2'b00};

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

  // reads never exceed the max read request size, and every sub-request but
  // the last ends on a multiple of it
  a_read_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_xmit_valid && !issue_xmit_piece.internal && (issue_xmit_piece.tlp_class == CLS_NP) |->
      ({length_dws(issue_xmit_piece.hdr.length), 2'b00} <= (LEN_W + 3)'(max_read_bytes(max_read))));

  a_read_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_xmit_valid && !issue_xmit_piece.internal && (issue_xmit_piece.tlp_class == CLS_NP) &&
      !issue_xmit_piece.last_piece |->
      ((13'(piece_end) & (max_read_bytes(max_read) - 13'd1)) == '0));

  // completion pieces fit the max payload size, and every piece of a cut
  // completion but the last ends on the read completion boundary
  a_completion_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_xmit_valid && !issue_xmit_piece.internal &&
      (issue_xmit_piece.hdr.tlp_type == TLP_CPLD) |->
      ({issue_xmit_piece.hdr.length, 2'b00} <= 12'(max_payload_bytes(max_payload))));

  a_completion_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_xmit_valid && !issue_xmit_piece.internal &&
      (issue_xmit_piece.hdr.tlp_type == TLP_CPLD) && !issue_xmit_piece.last_piece |->
      (piece_end_low[5:0] == '0) && (!rcb_128 || !piece_end_low[6]));

endmodule

bind kntb_reseg_issue kntb_reseg_checker u_reseg_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .sched_issue_valid(sched_issue_valid),
  .issue_sched_ready(issue_sched_ready),
  .issue_xmit_valid (issue_xmit_valid),
  .issue_xmit_piece (issue_xmit_piece),
  .xmit_issue_ready (xmit_issue_ready),
  .max_payload      (ctl_issue_port_cfg.max_payload),
  .max_read         (ctl_issue_port_cfg.max_read_request),
  .rcb_128          (ctl_issue_port_cfg.rcb_128)
);
