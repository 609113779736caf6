// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_reseg_piece_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter kntb_class_e CLASS = CLS_P
) (
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_reseg_max_read,
  input logic prefetch_reseg_load,
  input kntb_head_t prefetch_reseg_head,
  input logic sched_reseg_grant,
  input logic sched_reseg_advance,
  input logic sched_reseg_flush,
  input logic sched_reseg_tail_taken,
  input kntb_reseg_piece_t reseg_piece,
  input logic [DATA_NEED_W-1:0] reseg_data_need,
  input logic [COST_W-1:0] reseg_cost,
  input logic reseg_hold,
  input logic reseg_pop,
  input logic reseg_tail_free_valid,
  input logic reseg_tail_held
);

  localparam int unsigned HELD_W = TRK_W + 2;

  logic tail_stored;
  logic tail_joined;
  logic tail_freed;
  logic [HELD_W-1:0] held_q;
  logic freed_q;
  logic joined_q;

  // tails in the store, counted from the pieces that leave and join them
  assign tail_stored = !sched_reseg_flush && ((sched_reseg_grant && reseg_piece.last &&
      reseg_piece.desc_keep) || reseg_pop);
  assign tail_joined = sched_reseg_grant && reseg_piece.join_free;
  assign tail_freed = reseg_tail_free_valid && sched_reseg_tail_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      freed_q <= 1'b0;
      joined_q <= 1'b0;
    end else begin
      // a freed or joined tail leaves the store a cycle after it is taken
      freed_q <= tail_freed;
      joined_q <= tail_joined;
      held_q <= held_q + HELD_W'(tail_stored) - HELD_W'(joined_q) - HELD_W'(freed_q);
    end
  end

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q <= HELD_W'(TRK_ENTRIES) && (reseg_tail_held == (held_q != '0)));

  // orphans of other entries may be freed beside a join or a store, but no flush
  a_one_tail_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_reseg_flush |-> !(tail_joined && tail_freed) && !tail_stored);

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_reseg_grant |-> !reseg_hold);

  a_advance_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_reseg_advance |-> sched_reseg_grant && !reseg_piece.last);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reseg_pop |-> reseg_hold && !sched_reseg_grant && (CLASS == CLS_CPL));

  a_tail_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reseg_tail_free_valid |-> reseg_tail_held);

  // a joined tail sits in its leading cells, and the piece keeps to eight cells
  a_join_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reseg_hold && reseg_piece.join_free && (reseg_piece.num_cells != '0) |->
      reseg_piece.join_cells != '0 && reseg_piece.join_cells <= TLP_CELL_CNT_W'(TAIL_CELLS) &&
      reseg_piece.join_dws != '0 &&
      6'(reseg_piece.first_dw) + 6'(reseg_piece.join_dws) <= {reseg_piece.join_cells[1:0], 4'h0} &&
      6'(reseg_piece.first_dw) + 6'(reseg_piece.join_dws) + 6'd16 >
      {reseg_piece.join_cells[1:0], 4'h0} &&
      reseg_piece.num_cells >= reseg_piece.join_cells &&
      reseg_piece.num_cells <= TLP_CELL_CNT_W'(MAX_TLP_CELLS));

  // a tail freed unsent goes only with the error completion of its read
  a_tail_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reseg_hold && reseg_piece.join_free && (reseg_piece.num_cells == '0) |->
      reseg_piece.last && (reseg_piece.join_cells == '0) && !reseg_piece.desc_keep);

  a_join_completion_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (CLASS != CLS_CPL) |-> !reseg_piece.join_free && !reseg_piece.desc_keep && !reseg_tail_held);

  // sub-requests of a read, under the max read request size it was loaded with
  if (CLASS == CLS_NP) begin : g_read
    logic active_q;
    logic [2:0] max_read_q;
    logic [PIECE_DW_W-1:0] cursor_q;
    logic [PIECE_DW_W-1:0] start_q;
    logic [PIECE_DW_W-1:0] end_q;
    logic [PIECE_DW_W-1:0] size_dws;
    logic [PIECE_DW_W-1:0] piece_end;
    logic checked;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q <= 1'b0;
        max_read_q <= '0;
        cursor_q <= '0;
        start_q <= '0;
        end_q <= '0;
      end else if (prefetch_reseg_load) begin
        active_q <= 1'b1;
        max_read_q <= ctl_reseg_max_read;
        cursor_q <= {1'b0, prefetch_reseg_head.desc.addr[PAGE_LOG2-1:2]};
        start_q <= {1'b0, prefetch_reseg_head.desc.addr[PAGE_LOG2-1:2]};
        end_q <= {1'b0, prefetch_reseg_head.desc.addr[PAGE_LOG2-1:2]}
            + length_dws(prefetch_reseg_head.desc.length);
      end else if (sched_reseg_flush || ctl_reseg_max_read != max_read_q
                   || (sched_reseg_grant && reseg_piece.last)) begin
        active_q <= 1'b0;
      end else if (sched_reseg_advance) begin
        cursor_q <= cursor_q + reseg_piece.dws;
      end
    end

    assign size_dws = PIECE_DW_W'(max_read_bytes(max_read_q) >> 2);
    assign piece_end = cursor_q + reseg_piece.dws;
    assign checked = active_q && !reseg_hold && ctl_reseg_max_read == max_read_q;

    a_read_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> {1'b0, reseg_piece.addr[PAGE_LOG2-1:2]} == cursor_q && piece_end <= end_q);

    a_read_piece_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> reseg_piece.dws != '0 && reseg_piece.dws <= size_dws);

    a_read_split_when_large :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> (end_q - start_q > size_dws) ? !(reseg_piece.chain_first && reseg_piece.last) :
        (reseg_piece.chain_first && reseg_piece.last));

    a_read_last_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> reseg_piece.last == (piece_end == end_q));

    a_read_piece_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && !reseg_piece.last |-> (piece_end & (size_dws - PIECE_DW_W'(1))) == '0);

    a_read_chain_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> reseg_piece.chain_first == (cursor_q == start_q));

    a_read_reserve :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> reseg_piece.chain_first ? reseg_piece.reserve_cells == '0 :
        reseg_piece.reserve_cells == CELL_CNT_W'((reseg_piece.dws + PIECE_DW_W'(15)) >> 4));

    a_read_header_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> reseg_data_need == '0 && reseg_cost == HEADER_ONLY_COST);
  end

endmodule

bind kntb_reseg_piece kntb_reseg_piece_checker #(
    .CLASS(CLASS)
) u_reseg_piece_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .ctl_reseg_max_read    (ctl_reseg_max_read),
  .prefetch_reseg_load   (prefetch_reseg_load),
  .prefetch_reseg_head   (prefetch_reseg_head),
  .sched_reseg_grant     (sched_reseg_grant),
  .sched_reseg_advance   (sched_reseg_advance),
  .sched_reseg_flush     (sched_reseg_flush),
  .sched_reseg_tail_taken(sched_reseg_tail_taken),
  .reseg_piece           (reseg_piece),
  .reseg_data_need       (reseg_data_need),
  .reseg_cost            (reseg_cost),
  .reseg_hold            (reseg_hold),
  .reseg_pop             (reseg_pop),
  .reseg_tail_free_valid (reseg_tail_free_valid),
  .reseg_tail_held       (reseg_tail_held)
);
