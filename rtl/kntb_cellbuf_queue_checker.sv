module kntb_cellbuf_queue_checker
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
    input logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    input kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    input logic [NUM_PORTS-1:0][$clog2(CBUF_RD_SLOTS+1)-1:0] read_held,
    input logic [NUM_PORTS-1:0][$clog2(CBUF_POP_SLOTS+1)-1:0] pop_held,
    input logic pop_stalled,
    input logic [TLP_CELL_CNT_W-1:0] drop_left_q,
    input logic [TLP_CELL_CNT_W-1:0] internal_left_q,
    input logic [TLP_CELL_CNT_W-1:0] side_left_q,
    input logic drop_grant,
    input logic internal_grant,
    input logic side_grant,
    input logic fenced_q,
    input logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input kntb_desc_idx_t ing_cbuf_enq_link_idx,
    input kntb_desc_idx_t cbuf_ing_enq_idx,
    input logic list_valid,
    input logic list_side,
    input logic internal_list_valid_q,
    input logic take_internal,
    input logic side_list_valid_q,
    input logic take_side,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    input logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input logic [$clog2(kntb_cellbuf_pkg::SYNTH_DESCS+1)-1:0] synth_held,
    input logic egr_cbuf_split_take_valid,
    input logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells,
    input logic [CELL_CNT_W-1:0] cbuf_egr_split_room,
    input logic [CELL_CNT_W:0] split_used_q,
    input logic trk_cbuf_split_return_valid,
    input logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells,
    input logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] split_release_cells
);

  // requests a client can have in the link and the return pipeline together
  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  // a pop request waits for at most every other client's slots and the
  // pipeline, not counting the cycles that the purge walk and the cell reads
  // of held descriptors take the store
  localparam int unsigned POP_AGE_MAX = NUM_PORTS * CBUF_POP_SLOTS + 8;

  // cells of internal frees, purge and split pool
  logic list_overwrite_q;
  logic purge_overlap_q;
  logic split_overdrawn_q;
  logic [NUM_PORTS-1:0][1:0] purge_owed_q;
  logic [NUM_PORTS-1:0] purge_overdrawn;
  logic [NUM_PORTS-1:0] purge_last_done;

  // a fence may follow a block of its port before the block is answered, so
  // a port owes at most two answers, and none is given that is not owed
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      purge_overdrawn[port] = (ctn_purge[port] && purge_owed_q[port] > 2'd1)
          || (cbuf_ctn_purge_done[port] && purge_owed_q[port] == '0);
      purge_last_done[port] = cbuf_ctn_purge_done[port] && purge_owed_q[port] == 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_overwrite_q  <= 1'b0;
      purge_overlap_q   <= 1'b0;
      purge_owed_q      <= '0;
      split_overdrawn_q <= 1'b0;
    end else begin
      list_overwrite_q <= list_valid && (list_side ? side_list_valid_q && !take_side
          : internal_list_valid_q && !take_internal);
      purge_overlap_q  <= purge_overdrawn != '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        purge_owed_q[port] <= purge_owed_q[port] + 2'(ctn_purge[port])
            - 2'(cbuf_ctn_purge_done[port]);
      end
      split_overdrawn_q <= egr_cbuf_split_take_valid
          && egr_cbuf_split_take_cells > cbuf_egr_split_room;
    end
  end

  // nothing goes back to the split pool that was not taken from it
  logic split_underflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_underflow_q <= 1'b0;
    end else begin
      int given_back;
      given_back = trk_cbuf_split_return_valid ? int'(trk_cbuf_split_return_cells) : 0;
      for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
        given_back += int'(split_release_cells[source]);
      end
      split_underflow_q <= given_back > int'(split_used_q) +
          (egr_cbuf_split_take_valid ? int'(egr_cbuf_split_take_cells) : 0);
    end
  end

  // held descriptors: a link or free names one that is held, and a hold
  // never takes one that is
  logic [NUM_DESCS-1:0] held_q;
  logic link_of_unheld_q;
  logic hold_of_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      link_of_unheld_q <= 1'b0;
      hold_of_held_q <= 1'b0;
    end else begin
      link_of_unheld_q <= 1'b0;
      hold_of_held_q   <= 1'b0;
      if (ing_cbuf_enq_valid && cbuf_ing_enq_ready) begin
        if (ing_cbuf_enq_op == ENQ_HOLD) begin
          hold_of_held_q <= held_q[cbuf_ing_enq_idx];
          held_q[cbuf_ing_enq_idx] <= 1'b1;
        end
        if (ing_cbuf_enq_op inside {ENQ_LINK, ENQ_FREE}) begin
          link_of_unheld_q <= !held_q[ing_cbuf_enq_link_idx];
          held_q[ing_cbuf_enq_link_idx] <= 1'b0;
        end
      end
    end
  end

  a_link_names_held :
  assert property (@(posedge clk) disable iff (!rst_n) !link_of_unheld_q);

  a_hold_takes_free_index :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_of_held_q);

  a_cell_list_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !list_overwrite_q);

  // The drops and the buffer's own lists take turns at the cell release, and so do the ENQ_FREE
  // list and the other own list, so no list waits two turns in a row. While the own port is
  // fenced the drops go first and the ENQ_FREE list next.
  logic side_served_q;
  logic internal_served_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_served_q <= 1'b0;
      internal_served_q <= 1'b0;
    end else if (side_grant || internal_grant) begin
      side_served_q <= side_grant;
      internal_served_q <= internal_grant;
    end
  end

  a_release_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {drop_grant, internal_grant, side_grant}
  ));

  a_release_turns_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_left_q != '0 && !drop_grant |=> drop_grant);

  a_release_turns_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (internal_left_q != '0 || side_left_q != '0) && !internal_grant && !side_grant
      |=> internal_grant || side_grant || fenced_q);

  a_release_turns_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(side_grant && side_served_q && internal_left_q != '0 && !fenced_q));

  a_release_turns_internal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(internal_grant && internal_served_q && side_left_q != '0));

  a_release_fenced_drop_first :
  assert property (@(posedge clk) disable iff (!rst_n) drop_left_q != '0 && fenced_q |-> drop_grant);

  a_release_fenced_side_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_left_q != '0 && fenced_q |-> !internal_grant);

  a_purge_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) !purge_overlap_q);

  // queues walked by a purge answer every pop granted after the pulse empty,
  // until the purge is done; a pop is answered two cycles after its grant and
  // the pulse is registered once before the walk takes the queues
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] walked_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] walked_next;
  logic [NUM_PORTS-1:0][2:0] walk_window_q;
  logic walked_answer_q;

  always_comb begin
    walked_next = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (port != PORT) begin
            walked_next[port][dest][cls] = dest == port;
          end else begin
            walked_next[port][dest][cls] = (dest != PORT && cls == int'(CLS_NP))
                || (ctn_purge_fence[port] && dest != PORT && cls == int'(CLS_P))
                || (ctn_purge_fence[port] && dest == PORT && cls == int'(LOCAL_QUEUE_CLASS));
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= '0;
      walk_window_q <= '0;
      walked_answer_q <= 1'b0;
    end else begin
      walked_answer_q <= 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ctn_purge[port]) begin
          walked_q[port] <= walked_next[port];
        end
        walk_window_q[port] <= {walk_window_q[port][1:0], 1'b0};
        if (ctn_purge[port]) begin
          walk_window_q[port][0] <= 1'b1;
        end else if (purge_last_done[port]) begin
          walk_window_q[port][0] <= 1'b0;
        end else begin
          walk_window_q[port][0] <= walk_window_q[port][0];
        end
        for (int client = 0; client < NUM_PORTS; client++) begin
          if (walk_window_q[port][2] && cbuf_egr_desc_valid[client]
              && !cbuf_egr_desc_empty[client]
              && walked_q[port][client][cbuf_egr_desc_class[client]]) begin
            walked_answer_q <= 1'b1;
          end
        end
      end
    end
  end

  // A queue walked by the purge of a port stays empty while that port is unavailable, also
  // for TLPs whose enqueue was decided before the purge and, for the local queue of a fenced
  // port, for answers of its reads. The hint shows the detach three cycles after the pulse.
  // A block of this port closes its non-posted queues, and a fence its posted queues too.
  logic [NUM_PORTS-1:0] closed_q;
  logic [NUM_PORTS-1:0][1:0] closed_delay_q;
  logic closed_fence_q;
  logic [1:0] closed_fence_delay_q;
  logic closed_queue_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
      closed_delay_q <= '0;
      closed_fence_q <= 1'b0;
      closed_fence_delay_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!ctn_unavail[port]) begin
          closed_q[port] <= 1'b0;
        end else if (ctn_purge[port]) begin
          closed_q[port] <= 1'b1;
        end
        closed_delay_q[port] <= {closed_delay_q[port][0], closed_q[port] && ctn_unavail[port]};
      end
      if (!ctn_unavail[PORT]) begin
        closed_fence_q <= 1'b0;
      end else if (ctn_purge[PORT] && ctn_purge_fence[PORT]) begin
        closed_fence_q <= 1'b1;
      end
      closed_fence_delay_q <= {closed_fence_delay_q[0], closed_fence_q && ctn_unavail[PORT]};
    end
  end

  always_comb begin
    closed_queue_used = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (closed_delay_q[port][1] && ctn_unavail[port]) begin
          if (port != PORT) begin
            closed_queue_used |= dest == port && cbuf_egr_voq_nonempty[dest] != '0;
          end else if (dest != PORT) begin
            closed_queue_used |= cbuf_egr_voq_nonempty[dest][CLS_NP]
                || (closed_fence_delay_q[1] && cbuf_egr_voq_nonempty[dest][CLS_P]);
          end else begin
            closed_queue_used |= closed_fence_delay_q[1]
                && cbuf_egr_voq_nonempty[dest][LOCAL_QUEUE_CLASS];
          end
        end
      end
    end
  end

  a_purged_queue_stays_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !closed_queue_used);

  // A read that joins a list of the walk takes the outcome that the closure of its queue gives
  // in that cycle. The fence pulse of this port turns every list it names to freed reads, also
  // the one that a read joins in that cycle.
  int read_join_queue;
  logic read_join_outcome_error;

  assign read_join_queue = int'(u_queues.e2_queue);
  assign read_join_outcome_error = u_queues.link_join && u_queues.e2_op == ENQ_QUEUE
      && u_queues.e2_class == CLS_NP && u_queues.u_purge.list_live_q[read_join_queue]
      && !u_queues.u_purge.free_target[read_join_queue]
      && u_queues.u_purge.list_answer_q[read_join_queue]
      != (u_queues.u_purge.closed_answer[read_join_queue]
      && !u_queues.u_purge.closed_free[read_join_queue]);

  a_read_join_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !read_join_outcome_error);

  // a free with answer set keeps the descriptor, so it cannot free cells
  logic [NUM_PORTS-1:0] free_cells_answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells_answered_q <= '0;
    end else begin
      free_cells_answered_q <= egr_cbuf_free_valid & egr_cbuf_free_answer & egr_cbuf_free_cells;
    end
  end

  a_free_cells_not_answered :
  assert property (@(posedge clk) disable iff (!rst_n) free_cells_answered_q == '0);

  a_walked_queue_answered_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !walked_answer_q);

  a_split_take_within_room :
  assert property (@(posedge clk) disable iff (!rst_n) !split_overdrawn_q);

  a_split_return_within_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !split_underflow_q);

  a_synth_within_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) synth_held <= ($clog2(
      kntb_cellbuf_pkg::SYNTH_DESCS + 1
  ))'(kntb_cellbuf_pkg::SYNTH_DESCS));


  // client link: every request is answered exactly once and in request order,
  // and the request queues never hold more than the slots
  for (genvar client = 0; client < NUM_PORTS; client++) begin : gen_link
    kntb_class_e pop_class_q[TRACK_DEPTH];
    logic [TRACK_W-1:0] pop_head_q;
    logic [TRACK_W-1:0] pop_tail_q;
    logic [TRACK_W:0] pop_open_q;
    logic [7:0] pop_age_q;
    logic pop_unasked_q;
    logic pop_wrong_class_q;
    logic [CELL_RD_TAG_W-1:0] read_tag_q[TRACK_DEPTH];
    logic [TRACK_W-1:0] read_head_q;
    logic [TRACK_W-1:0] read_tail_q;
    logic [TRACK_W:0] read_open_q;
    logic read_unasked_q;
    logic read_wrong_tag_q;
    logic [$clog2(CBUF_POP_SLOTS+1)-1:0] pop_held_q;
    logic [$clog2(CBUF_RD_SLOTS+1)-1:0] read_held_q;
    logic read_credit_q;
    logic read_request_q;
    logic [TRACK_W:0] pop_spent_q;
    logic [TRACK_W:0] read_spent_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pop_head_q <= '0;
        pop_tail_q <= '0;
        pop_open_q <= '0;
        pop_age_q <= '0;
        pop_unasked_q <= 1'b0;
        pop_wrong_class_q <= 1'b0;
        read_head_q <= '0;
        read_tail_q <= '0;
        read_open_q <= '0;
        read_unasked_q <= 1'b0;
        read_wrong_tag_q <= 1'b0;
        pop_held_q <= '0;
        read_held_q <= '0;
        read_credit_q <= 1'b0;
        read_request_q <= 1'b0;
        pop_spent_q <= '0;
        read_spent_q <= '0;
      end else begin
        pop_head_q <= pop_head_q + TRACK_W'(cbuf_egr_desc_valid[client]);
        pop_tail_q <= pop_tail_q + TRACK_W'(egr_cbuf_pop_valid[client]);
        pop_open_q <= pop_open_q + (TRACK_W + 1)'(egr_cbuf_pop_valid[client])
            - (TRACK_W + 1)'(cbuf_egr_desc_valid[client]);
        pop_unasked_q <= cbuf_egr_desc_valid[client] && pop_open_q == '0;
        pop_wrong_class_q <= cbuf_egr_desc_valid[client]
            && cbuf_egr_desc_class[client] != pop_class_q[pop_head_q];
        if (cbuf_egr_desc_valid[client] || pop_open_q == '0) begin
          pop_age_q <= '0;
        end else if (pop_age_q != '1 && !pop_stalled) begin
          pop_age_q <= pop_age_q + 8'd1;
        end
        read_head_q <= read_head_q + TRACK_W'(cbuf_egr_rd_valid[client]);
        read_tail_q <= read_tail_q + TRACK_W'(egr_cbuf_rd_valid[client]);
        read_open_q <= read_open_q + (TRACK_W + 1)'(egr_cbuf_rd_valid[client])
            - (TRACK_W + 1)'(cbuf_egr_rd_valid[client]);
        read_unasked_q <= cbuf_egr_rd_valid[client] && read_open_q == '0;
        read_wrong_tag_q <= cbuf_egr_rd_valid[client]
            && cbuf_egr_rd_tag[client] != read_tag_q[read_head_q];
        pop_held_q <= pop_held[client];
        read_held_q <= read_held[client];
        read_credit_q <= cbuf_egr_rd_credit[client];
        read_request_q <= egr_cbuf_rd_valid[client];
        // slots the client has spent and not had back
        pop_spent_q <= pop_spent_q + (TRACK_W + 1)'(egr_cbuf_pop_valid[client])
            - (TRACK_W + 1)'(cbuf_egr_pop_credit[client]);
        read_spent_q <= read_spent_q + (TRACK_W + 1)'(egr_cbuf_rd_valid[client])
            - (TRACK_W + 1)'(cbuf_egr_rd_credit[client]);
      end
    end

    always_ff @(posedge clk) begin
      if (egr_cbuf_pop_valid[client]) begin
        pop_class_q[pop_tail_q] <= egr_cbuf_pop_class[client];
      end
      if (egr_cbuf_rd_valid[client]) begin
        read_tag_q[read_tail_q] <= egr_cbuf_rd_tag[client];
      end
    end

    a_pop_answered_once :
    assert property (@(posedge clk) disable iff (!rst_n) !pop_unasked_q);

    a_pop_answered_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) !pop_wrong_class_q);

    a_pop_answered_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) pop_age_q <= 8'(POP_AGE_MAX));

    a_pop_slots_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_spent_q <= (TRACK_W + 1)'(CBUF_POP_SLOTS));

    a_pop_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) pop_held_q <= ($clog2(
        CBUF_POP_SLOTS + 1
    ))'(CBUF_POP_SLOTS));

    a_read_answered_once :
    assert property (@(posedge clk) disable iff (!rst_n) !read_unasked_q);

    a_read_answered_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) !read_wrong_tag_q);

    a_read_slots_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_spent_q <= (TRACK_W + 1)'(CBUF_RD_SLOTS));

    a_read_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) read_held_q <= ($clog2(
        CBUF_RD_SLOTS + 1
    ))'(CBUF_RD_SLOTS));

    if (client == PORT) begin : gen_own
      a_no_own_read :
      assert property (@(posedge clk) disable iff (!rst_n) !read_request_q && !read_credit_q);
    end
  end

endmodule

bind kntb_cellbuf kntb_cellbuf_queue_checker #(
    .PORT(PORT)
) u_queue_checker (.*);
