// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_reseg_cpl_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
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
  input logic absorb_q
);

  // the tail read for a join belongs to the read of the head
  a_join_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      join_q |-> join_tail.tag == head_tag_q);

  // the store is never read and written in one cycle
  a_no_write_in_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_stage |-> !tail_write);

  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_write |-> pend_valid_q && (sched_reseg_grant || absorb_q));

  a_orphan_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_orphan_set |-> !store_join && !tail_write);

  // a marked head is never taken into the store whole
  a_marked_absorb :
  assert property (@(posedge clk) disable iff (!rst_n)
      absorb_q && sched_reseg_marked |-> !tail_write);

endmodule

bind kntb_reseg_cpl kntb_reseg_cpl_checker u_reseg_cpl_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .join_q            (join_q),
  .check_stage       (check_stage),
  .tail_write        (tail_write),
  .store_join        (store_join),
  .store_orphan_set  (store_orphan_set),
  .pend_valid_q      (pend_valid_q),
  .head_tag_q        (head_tag_q),
  .join_tail         (join_tail),
  .head_entry_q      (head_entry_q),
  .sched_reseg_grant (sched_reseg_grant),
  .sched_reseg_marked(sched_reseg_marked),
  .absorb_q          (absorb_q)
);
