// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_reseg_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
  import kntb_egress_xmit_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic sched_issue_valid,
  input logic issue_sched_ready,
  input kntb_port_t sched_issue_source,
  input kntb_class_e sched_issue_class,
  input logic sched_issue_internal,
  input kntb_reseg_piece_t head_issue_piece,
  input logic issue_xmit_valid,
  input kntb_piece_t issue_xmit_piece,
  input logic xmit_issue_ready,
  input logic [2:0] max_payload,
  input logic [2:0] max_read,
  input logic rcb_128,
  input logic [NUM_PORTS-1:0] xmit_issue_part_done,
  input logic [NUM_PORTS-1:0] part_issue_q,
  input logic [NUM_PORTS-1:0][5:0] part_count_q,
  input logic [NUM_PORTS-1:0] issue_reseg_part_busy
);

  // two issue entries, the frees one reader may owe, and its free register
  localparam int unsigned PART_OWED_MAX = 2 + PIECE_DEPTH + 1;

  logic part_load;
  logic part_pop;
  logic [NUM_PORTS-1:0][7:0] part_held_q;
  logic [NUM_PORTS-1:0][7:0] part_sent_q;

  logic [PAGE_LOG2:0] piece_end;
  logic [LA_W-1:0] piece_end_low;

  assign piece_end = {1'b0, issue_xmit_piece.hdr.addr[PAGE_LOG2-1:0]} +
      (PAGE_LOG2 + 1)'({length_dws(issue_xmit_piece.hdr.length), 2'b00});
  assign piece_end_low = {issue_xmit_piece.hdr.lower_addr[LA_W-1:2], 2'b00} +
      {issue_xmit_piece.hdr.length[LA_W-3:0], 2'b00};

  // leading cells are only named by the last piece before a kept tail
  assign part_load = sched_issue_valid && issue_sched_ready && !sched_issue_internal &&
      (sched_issue_class == CLS_CPL) && head_issue_piece.desc_keep && head_issue_piece.last &&
      (head_issue_piece.lead_cells != '0);
  assign part_pop = issue_xmit_valid && xmit_issue_ready && (issue_xmit_piece.lead_cells != '0);

  // owed frees, split into pieces still in the issue stage and pieces the data side took
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_held_q <= '0;
      part_sent_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        logic loaded;
        logic popped;
        loaded = part_load && (sched_issue_source == kntb_port_t'(source));
        popped = part_pop && (issue_xmit_piece.source == kntb_port_t'(source));
        part_held_q[source] <= part_held_q[source] + 8'(loaded) - 8'(popped);
        part_sent_q[source] <= part_sent_q[source] + 8'(popped) - 8'(xmit_issue_part_done[source]);
      end
    end
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_part
    a_part_pop_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_pop && (issue_xmit_piece.source == kntb_port_t'(source)) |->
        part_held_q[source] != '0);

    a_part_done_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        xmit_issue_part_done[source] |-> part_sent_q[source] != '0);

    // the count is exactly the frees still owed, so it is zero once the pieces that owe them
    // have left the issue stage and the data side has sent their frees
    a_part_count_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        8'(part_count_q[source]) + 8'(part_issue_q[source]) ==
        part_held_q[source] + part_sent_q[source]);

    a_part_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        part_held_q[source] + part_sent_q[source] <= 8'(PART_OWED_MAX));

    a_part_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_reseg_part_busy[source] == (part_count_q[source] != '0));
  end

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
  .clk                  (clk),
  .rst_n                (rst_n),
  .sched_issue_valid    (sched_issue_valid),
  .issue_sched_ready    (issue_sched_ready),
  .sched_issue_source   (sched_issue_source),
  .sched_issue_class    (sched_issue_class),
  .sched_issue_internal (sched_issue_internal),
  .head_issue_piece     (head_issue_piece),
  .issue_xmit_valid     (issue_xmit_valid),
  .issue_xmit_piece     (issue_xmit_piece),
  .xmit_issue_ready     (xmit_issue_ready),
  .max_payload          (ctl_issue_port_cfg.max_payload),
  .max_read             (ctl_issue_port_cfg.max_read_request),
  .rcb_128              (ctl_issue_port_cfg.rcb_128),
  .xmit_issue_part_done (xmit_issue_part_done),
  .part_issue_q         (part_issue_q),
  .part_count_q         (part_count_q),
  .issue_reseg_part_busy(issue_reseg_part_busy)
);
