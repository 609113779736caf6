// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_reseg_cpl_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic ctl_reseg_rcb_128,
  input logic join_q,
  input logic check_stage,
  input logic tail_write,
  input logic store_join,
  input logic store_orphan_set,
  input logic pend_valid_q,
  input logic [TAG_W-1:0] head_tag_q,
  input kntb_reseg_tail_t join_tail,
  input logic [TRK_W-1:0] head_entry_q,
  input logic sched_reseg_grant,
  input logic sched_reseg_marked,
  input logic absorb_q,
  input kntb_reseg_piece_t piece_cpl_piece_q,
  input kntb_reseg_tail_t pend_tail_q,
  input logic reseg_tail_free_valid,
  input kntb_desc_idx_t reseg_tail_free_idx,
  input logic fast_absorb,
  input logic check_absorb,
  input logic store_hit,
  input logic store_orphan,
  input kntb_reseg_tail_t check_tail,
  input kntb_reseg_tail_t pre_tail_q
);

  logic [NUM_DESCS-1:0] join_pending_q;
  logic join_now;
  logic [BC_W-1:0] piece_bytes;
  logic [4:0] piece_end_dw;
  logic piece_on_boundary;

  // where a granted piece ends within the requester's boundary block
  assign piece_bytes = BC_W'({piece_cpl_piece_q.dws, 2'b00}) -
      BC_W'(piece_cpl_piece_q.lower_addr[1:0]);
  assign piece_end_dw = piece_cpl_piece_q.lower_addr[LA_W-1:2] + piece_cpl_piece_q.dws[4:0];
  assign piece_on_boundary = ctl_reseg_rcb_128 ? piece_end_dw == '0 : piece_end_dw[3:0] == '0;

  // descriptors granted with join_free, until they are kept as a tail again
  assign join_now = store_join && (piece_cpl_piece_q.join_desc_idx == reseg_tail_free_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_pending_q <= '0;
    end else begin
      if (tail_write) begin
        join_pending_q[fast_absorb ? pre_tail_q.idx : pend_tail_q.idx] <= 1'b0;
      end
      if (store_join) begin
        join_pending_q[piece_cpl_piece_q.join_desc_idx] <= 1'b1;
      end
    end
  end

  // the tail read for a join belongs to the read of the head
  a_join_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      join_q |-> join_tail.tag == head_tag_q);

  // the store is never read and written in one cycle
  a_no_write_in_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_stage && !fast_absorb |-> !tail_write);

  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_write |-> fast_absorb || (pend_valid_q && (sched_reseg_grant || absorb_q)));

  // a head taken early is the tail the check stage works out, with no tail of its read held
  a_fast_absorb_as_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_absorb |-> check_absorb && !store_hit && !store_orphan && pre_tail_q == check_tail);

  a_orphan_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_orphan_set |-> !store_join && !tail_write);

  // a marked head is never taken into the store whole
  a_marked_absorb :
  assert property (@(posedge clk) disable iff (!rst_n)
      absorb_q && sched_reseg_marked |-> !tail_write);

  // every data piece but the last of a read ends on the requester's boundary
  a_piece_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_reseg_grant && piece_cpl_piece_q.num_cells != '0 &&
      piece_cpl_piece_q.byte_count > piece_bytes |-> piece_on_boundary);

  // a tail that left with a joined piece is never freed on the free port too
  a_no_free_after_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      reseg_tail_free_valid |-> !join_pending_q[reseg_tail_free_idx] && !join_now);

endmodule

bind kntb_reseg_cpl kntb_reseg_cpl_checker u_reseg_cpl_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .ctl_reseg_rcb_128    (ctl_reseg_rcb_128),
  .join_q               (join_q),
  .check_stage          (check_stage),
  .tail_write           (tail_write),
  .store_join           (store_join),
  .store_orphan_set     (store_orphan_set),
  .pend_valid_q         (pend_valid_q),
  .head_tag_q           (head_tag_q),
  .join_tail            (join_tail),
  .head_entry_q         (head_entry_q),
  .sched_reseg_grant    (sched_reseg_grant),
  .sched_reseg_marked   (sched_reseg_marked),
  .absorb_q             (absorb_q),
  .piece_cpl_piece_q    (piece_cpl_piece_q),
  .pend_tail_q          (pend_tail_q),
  .reseg_tail_free_valid(reseg_tail_free_valid),
  .reseg_tail_free_idx  (reseg_tail_free_idx),
  .fast_absorb          (fast_absorb),
  .check_absorb         (check_absorb),
  .store_hit            (store_hit),
  .store_orphan         (store_orphan),
  .check_tail           (check_tail),
  .pre_tail_q           (pre_tail_q)
);
