module kntb_cellbuf_checker
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned WQ_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cells_ready,
    input logic descs_ready,
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
    input logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
    input logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits,
    input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
    input logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    input kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,
    input logic list_partial,
    input kntb_desc_idx_t list_idx,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    input logic [NUM_PORTS-1:0][$clog2(CBUF_RD_SLOTS+1)-1:0] read_held,
    input logic [NUM_PORTS-1:0] read_grant,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr,
    input logic [NUM_PORTS-1:0] read_grant_keep,
    input logic [NUM_PORTS-1:0][$clog2(CBUF_POP_SLOTS+1)-1:0] pop_held,
    input logic [NUM_PORTS-1:0] pop_grant,
    input logic pop_stalled,
    input logic drop_free_valid,
    input kntb_cell_ptr_t drop_free_ptr,
    input logic [TLP_CELL_CNT_W-1:0] drop_left_q,
    input logic [TLP_CELL_CNT_W-1:0] internal_left_q,
    input logic drop_grant,
    input logic internal_grant,
    input logic fenced_q,
    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,
    input logic [$clog2(WQ_DEPTH):0] wq_count,
    input logic write_plan_error,
    input logic [DESC_CNT_W-1:0] desc_free_count,
    input logic signed [11:0] committed_cells,
    input logic signed [11:0] committed_headers,
    input logic [11:0] headers_in_flight,
    input logic pool_overcommitted,
    input logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input kntb_desc_idx_t ing_cbuf_enq_link_idx,
    input kntb_desc_idx_t cbuf_ing_enq_idx,
    input logic list_valid,
    input logic internal_list_valid_q,
    input logic take_internal,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    input logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input logic purge_busy,
    input logic [$clog2(kntb_cellbuf_pkg::SYNTH_DESCS+1)-1:0] synth_held,
    input logic egr_cbuf_split_take_valid,
    input logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells,
    input logic [CELL_CNT_W-1:0] cbuf_egr_split_room,
    input logic [CELL_CNT_W:0] split_used_q,
    input logic trk_cbuf_split_return_valid,
    input logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells,
    input logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] split_release_cells,
    input kntb_port_t ing_cbuf_enq_dest,
    input kntb_desc_t ing_cbuf_enq_desc,
    input logic ing_cbuf_drop_valid,
    input logic cbuf_ing_drop_ready,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
    input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells,
    input logic [TLP_CELL_CNT_W-1:0] list_num_cells,
    input logic [TLP_CELL_CNT_W-1:0] list_first,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    input logic desc_take,
    input kntb_desc_idx_t desc_take_idx,
    input logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push,
    input kntb_desc_idx_t [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push_idx
);

  localparam logic signed [11:0] HEADER_LIMIT = 12'(HDR_QUEUE_DEPTH);
  // requests a client can have in the link and the return pipeline together
  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  // a pop request waits for at most every other client's slots and the
  // pipeline, not counting the cycles that the purge walk and the cell reads
  // of held descriptors take the store
  localparam int unsigned POP_AGE_MAX = NUM_PORTS * CBUF_POP_SLOTS + 8;

  // the handshake inputs can change between clock edges, so every property
  // below reads copies taken at the edge
  logic double_allocation_q;
  logic free_of_unheld_q;
  logic read_of_unheld_q;
  logic [NUM_SLOTS-1:0] wr_valid_q;
  logic [NUM_SLOTS-1:0] alloc_valid_q;
  logic [NUM_SLOTS-1:0] arrival_valid_q;
  logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] arrival_credits_q;
  logic [NUM_PORTS-1:0] pop_grant_q;
  logic [NUM_PORTS-1:0] read_grant_q;
  logic [NUM_PORTS-1:0] read_keep_q;
  logic [NUM_PORTS-1:0][BANK_W-1:0] read_grant_bank_q;

  // cells written and not yet freed
  logic [NUM_CELLS-1:0] cell_held_q;
  logic [NUM_CELLS-1:0] cell_held_d;
  logic double_allocation;
  logic free_of_unheld;
  logic read_of_unheld;
  logic [CELL_CNT_W:0] held_count;
  logic [CELL_CNT_W:0] free_total;
  logic [CELL_CNT_W:0] reads_pending;

  always_comb begin
    cell_held_d = cell_held_q;
    double_allocation = 1'b0;
    free_of_unheld = 1'b0;
    read_of_unheld = 1'b0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_grant[client]) begin
        read_of_unheld |= !cell_held_q[read_grant_ptr[client]];
      end
      if (read_grant[client] && !read_grant_keep[client]) begin
        free_of_unheld |= !cell_held_d[read_grant_ptr[client]];
        cell_held_d[read_grant_ptr[client]] = 1'b0;
      end
    end
    if (drop_free_valid) begin
      free_of_unheld |= !cell_held_d[drop_free_ptr];
      cell_held_d[drop_free_ptr] = 1'b0;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ing_cbuf_cell_wr_valid[slot]) begin
        double_allocation |= cell_held_d[cbuf_ing_cell_alloc_ptr[slot]];
        cell_held_d[cbuf_ing_cell_alloc_ptr[slot]] = 1'b1;
      end
    end
    held_count = '0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      held_count = held_count + (CELL_CNT_W + 1)'(cell_held_q[cell_index]);
    end
    free_total = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_total = free_total + (CELL_CNT_W + 1)'(bank_free_count[bank]);
    end
    // cells read in the last cycle are on their way to the free lists
    reads_pending = '0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      reads_pending = reads_pending + (CELL_CNT_W + 1)'(read_grant_q[client] && !read_keep_q[client]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_held_q <= '0;
      double_allocation_q <= 1'b0;
      free_of_unheld_q <= 1'b0;
      read_of_unheld_q <= 1'b0;
      wr_valid_q <= '0;
      alloc_valid_q <= '0;
      arrival_valid_q <= '0;
      pop_grant_q <= '0;
      read_grant_q <= '0;
      read_keep_q <= '0;
    end else begin
      cell_held_q <= cell_held_d;
      double_allocation_q <= double_allocation;
      free_of_unheld_q <= free_of_unheld;
      read_of_unheld_q <= read_of_unheld;
      wr_valid_q <= ing_cbuf_cell_wr_valid;
      alloc_valid_q <= cbuf_ing_cell_alloc_valid;
      arrival_valid_q <= ing_cbuf_arrival_valid;
      pop_grant_q <= pop_grant;
      read_grant_q <= read_grant;
      read_keep_q <= read_grant & read_grant_keep;
    end
  end

  always_ff @(posedge clk) begin
    arrival_credits_q <= ing_cbuf_arrival_data_credits;
    for (int client = 0; client < NUM_PORTS; client++) begin
      read_grant_bank_q[client] <= read_grant_ptr[client][CELL_W-1-:BANK_W];
    end
  end

  // cells
  a_cell_allocated_once :
  assert property (@(posedge clk) disable iff (!rst_n) !double_allocation_q);

  a_cell_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_of_unheld_q);

  a_read_of_held_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !read_of_unheld_q);

  a_free_count_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      cells_ready |-> held_count + free_total + reads_pending == (CELL_CNT_W + 1)'(NUM_CELLS));

  a_write_on_allocated_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid_q & ~alloc_valid_q) == '0);

  a_write_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_q[1] |-> wr_valid_q[0]);

  a_pointers_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      &cbuf_ing_cell_alloc_valid |-> cbuf_ing_cell_alloc_ptr[0] != cbuf_ing_cell_alloc_ptr[1]);

  // free lists, per bank, as the formal harness states them
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_offer
    a_offered_cell_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cbuf_ing_cell_alloc_valid[slot] |-> !cell_held_q[cbuf_ing_cell_alloc_ptr[slot]]);
  end

  logic [NUM_BANKS-1:0][CELL_CNT_W:0] bank_held;
  logic [NUM_BANKS-1:0][CELL_CNT_W:0] bank_reads_pending;

  always_comb begin
    bank_held = '0;
    bank_reads_pending = '0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      bank_held[cell_index/BANK_CELLS] += (CELL_CNT_W + 1)'(cell_held_q[cell_index]);
    end
    for (int client = 0; client < NUM_PORTS; client++) begin
      bank_reads_pending[read_grant_bank_q[client]] += (CELL_CNT_W + 1)'(read_grant_q[client] &&
          !read_keep_q[client]);
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    a_bank_free_count_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
        cells_ready |-> bank_held[bank] + (CELL_CNT_W + 1)'(bank_free_count[bank]) + bank_reads_pending[bank]
            == (CELL_CNT_W + 1)'(BANK_CELLS));
  end

  // descriptor free list: a take only while one is counted, never of a taken index, every index pushed back
  // once, and none lost
  localparam int unsigned PUSH_W = $clog2(kntb_cellbuf_pkg::FREE_SOURCES + 1);

  logic [NUM_DESCS-1:0] desc_taken_q;
  logic [PUSH_W-1:0] desc_pushing_q;
  logic [DESC_CNT_W-1:0] desc_taken_count;
  logic desc_push_of_free;
  logic desc_push_of_free_q;

  always_comb begin
    desc_taken_count = '0;
    for (int index = 0; index < NUM_DESCS; index++) begin
      desc_taken_count += DESC_CNT_W'(desc_taken_q[index]);
    end
    desc_push_of_free = 1'b0;
    for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
      if (desc_push[source]) begin
        desc_push_of_free |= !desc_taken_q[desc_push_idx[source]];
        for (int other = 0; other < source; other++) begin
          desc_push_of_free |= desc_push[other] && desc_push_idx[other] == desc_push_idx[source];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_taken_q <= '0;
      desc_pushing_q <= '0;
      desc_push_of_free_q <= 1'b0;
    end else begin
      logic [PUSH_W-1:0] pushes;
      pushes = '0;
      for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
        if (desc_push[source]) begin
          desc_taken_q[desc_push_idx[source]] <= 1'b0;
          pushes = pushes + PUSH_W'(1);
        end
      end
      if (desc_take) begin
        desc_taken_q[desc_take_idx] <= 1'b1;
      end
      desc_pushing_q <= pushes;
      desc_push_of_free_q <= desc_push_of_free;
    end
  end

  a_desc_take_counted :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take |-> desc_free_count != '0);

  a_desc_take_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take |-> !desc_taken_q[desc_take_idx]);

  a_desc_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_push_of_free_q);

  a_desc_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      descs_ready |-> desc_taken_count + desc_free_count + DESC_CNT_W'(desc_pushing_q)
          == DESC_CNT_W'(NUM_DESCS));

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_slot
    a_arrival_within_tlp_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrival_valid_q[slot] |-> arrival_credits_q[slot] <= TLP_DATA_CREDIT_W'(1024 / 4));
  end

  a_write_plan_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !write_plan_error);

  a_write_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= ($clog2(
      WQ_DEPTH
  ) + 1)'(WQ_DEPTH));

  // credits
  a_no_cell_overgrant :
  assert property (@(posedge clk) disable iff (!rst_n) committed_cells <= $signed(
      {1'b0, free_total}
  ));

  a_pools_within_size :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_overcommitted);

  a_no_header_overgrant :
  assert property (@(posedge clk) disable iff (!rst_n) descs_ready |-> committed_headers + $signed(
      headers_in_flight
  ) <= HEADER_LIMIT && committed_headers + $signed(
      headers_in_flight
  ) <= $signed(
      {3'b0, desc_free_count}
  ));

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
      list_overwrite_q <= list_valid && internal_list_valid_q && !take_internal;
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

  // the two lists of the cell release take turns, so neither waits two cycles in a row, except
  // that the drops go first while the own port is fenced
  a_release_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_grant && internal_grant));

  a_release_turns_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_left_q != '0 && !drop_grant |=> drop_grant);

  a_release_turns_internal :
  assert property (@(posedge clk) disable iff (!rst_n)
      internal_left_q != '0 && !internal_grant |=> internal_grant || fenced_q);

  a_release_fenced_drop_first :
  assert property (@(posedge clk) disable iff (!rst_n) drop_left_q != '0 && fenced_q |-> drop_grant);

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

  // pops and cell reads inside the buffer
  a_pop_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop_grant_q));

  for (genvar first = 0; first < NUM_PORTS; first++) begin : gen_bank_pair
    for (genvar second = first + 1; second < NUM_PORTS; second++) begin : gen_second
      a_one_read_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_grant_q[first] && read_grant_q[second]
          |-> read_grant_bank_q[first] != read_grant_bank_q[second]);
    end
  end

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

  // cell conservation
  // Every cell is in exactly one state of the shadow below, moved by the events of the buffer's own ports and
  // lists. Free cells counted by the banks, plus cells written and not yet enqueued or dropped (the write queue
  // among them), cells owned by queued descriptors, cells of held descriptors (charged to the split-read pool)
  // and cells on their way back to the free lists must add up to the buffer.
  typedef enum logic [2:0] {
    CELL_FREE,
    CELL_ARRIVING,
    CELL_OWNED,
    CELL_HELD,
    CELL_RELEASING,
    CELL_READING
  } cell_state_e;

  cell_state_e cell_state_q[NUM_CELLS];
  logic [NUM_DESCS-1:0] partial_asked_q;
  logic [TLP_CELL_CNT_W-1:0] lead_asked_q[NUM_DESCS];
  cell_state_e cell_state_d[NUM_CELLS];
  kntb_desc_idx_t cell_owner_q[NUM_CELLS];
  kntb_desc_idx_t cell_owner_d[NUM_CELLS];
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] desc_cells_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] desc_num_cells_q[NUM_DESCS];
  logic ownership_error;
  logic ownership_error_q;
  logic [CELL_CNT_W:0] arriving_count;
  logic [CELL_CNT_W:0] owned_count;
  logic [CELL_CNT_W:0] split_count;
  logic [CELL_CNT_W:0] returning_count;
  logic enq_fire;
  logic enq_owns;
  logic [TLP_CELL_CNT_W-1:0] enq_num_cells;

  function automatic logic [TLP_CELL_CNT_W-1:0] cells_of(input kntb_desc_t desc);
    logic [TLP_DATA_CREDIT_W-1:0] credits;
    credits = data_credits(desc.length);
    return tlp_has_data(desc.tlp_type) ? TLP_CELL_CNT_W'((10'(credits) + 10'd3) >> 2) : '0;
  endfunction

  assign enq_fire = ing_cbuf_enq_valid && cbuf_ing_enq_ready;
  assign enq_num_cells = cells_of(ing_cbuf_enq_desc);
  // a descriptor of the local queue gave its cells back with a drop
  assign enq_owns = enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD}
      && ing_cbuf_enq_dest != kntb_port_t'(PORT) && enq_num_cells != '0;

  always_comb begin
    cell_state_d = cell_state_q;
    cell_owner_d = cell_owner_q;
    ownership_error = 1'b0;

    // reads of the last cycle and the cell release reach the free lists
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      if (cell_state_q[cell_index] == CELL_READING) begin
        cell_state_d[cell_index] = CELL_FREE;
      end
    end
    if (drop_free_valid) begin
      ownership_error |= cell_state_d[drop_free_ptr] != CELL_RELEASING;
      cell_state_d[drop_free_ptr] = CELL_FREE;
    end

    // ingress writes take free cells
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ing_cbuf_cell_wr_valid[slot]) begin
        ownership_error |= cell_state_d[cbuf_ing_cell_alloc_ptr[slot]] != CELL_FREE;
        cell_state_d[cbuf_ing_cell_alloc_ptr[slot]] = CELL_ARRIVING;
      end
    end

    // reads name owned cells, and a read without keep gives the cell back
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_grant[client]) begin
        ownership_error |= cell_state_d[read_grant_ptr[client]] != CELL_OWNED;
        if (!read_grant_keep[client]) begin
          cell_state_d[read_grant_ptr[client]] = CELL_READING;
        end
      end
    end

    // cells of descriptors freed with their cells, from the first one the descriptor still owns
    if (list_valid) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
          logic [CELL_W-1:0] listed_cell;
          listed_cell = list_cells[3'(list_first)+3'(number)];
          ownership_error |= !(cell_state_d[listed_cell] inside {CELL_OWNED, CELL_HELD});
          cell_state_d[listed_cell] = CELL_RELEASING;
        end
      end
    end

    // a held completion linked into its queue
    if (enq_fire && ing_cbuf_enq_op == ENQ_LINK) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < desc_num_cells_q[ing_cbuf_enq_link_idx]) begin
          logic [CELL_W-1:0] named_cell;
          named_cell = desc_cells_q[ing_cbuf_enq_link_idx][number];
          if (cell_state_d[named_cell] == CELL_HELD && cell_owner_d[named_cell] == ing_cbuf_enq_link_idx) begin
            cell_state_d[named_cell] = CELL_OWNED;
          end
        end
      end
    end

    // enqueues take the cells their ingress wrote
    if (enq_owns) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < enq_num_cells) begin
          ownership_error |= cell_state_d[ing_cbuf_enq_desc.cells[number]] != CELL_ARRIVING;
          cell_state_d[ing_cbuf_enq_desc.cells[number]] =
              (ing_cbuf_enq_op == ENQ_HOLD) ? CELL_HELD : CELL_OWNED;
          cell_owner_d[ing_cbuf_enq_desc.cells[number]] = cbuf_ing_enq_idx;
        end
      end
    end

    // drops give back cells that no descriptor took
    if (ing_cbuf_drop_valid && cbuf_ing_drop_ready) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < ing_cbuf_drop_num_cells) begin
          ownership_error |= cell_state_d[ing_cbuf_drop_cells[number]] != CELL_ARRIVING;
          cell_state_d[ing_cbuf_drop_cells[number]] = CELL_RELEASING;
        end
      end
    end

    // A client free without cells comes after every cell of the descriptor was read. The leading cells of a
    // partial free that the buffer has not yet released are left to that free.
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client] && !egr_cbuf_free_cells[client] &&
          egr_cbuf_free_lead[client] == '0) begin
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < desc_num_cells_q[egr_cbuf_free_idx[client]] &&
              !(partial_asked_q[egr_cbuf_free_idx[client]]
              && TLP_CELL_CNT_W'(number) < lead_asked_q[egr_cbuf_free_idx[client]])) begin
            logic [CELL_W-1:0] named_cell;
            named_cell = desc_cells_q[egr_cbuf_free_idx[client]][number];
            ownership_error |= cell_state_q[named_cell] inside {CELL_OWNED, CELL_HELD}
                && cell_owner_q[named_cell] == egr_cbuf_free_idx[client];
          end
        end
      end
    end
  end

  always_comb begin
    arriving_count = '0;
    owned_count = '0;
    split_count = '0;
    returning_count = '0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      arriving_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] == CELL_ARRIVING);
      owned_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] == CELL_OWNED);
      split_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] == CELL_HELD);
      returning_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] inside {CELL_RELEASING, CELL_READING});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        cell_state_q[cell_index] <= CELL_FREE;
        cell_owner_q[cell_index] <= '0;
      end
      for (int index = 0; index < NUM_DESCS; index++) begin
        desc_num_cells_q[index] <= '0;
      end
      ownership_error_q <= 1'b0;
    end else begin
      cell_state_q <= cell_state_d;
      cell_owner_q <= cell_owner_d;
      ownership_error_q <= ownership_error;
      if (enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_SYNTH}) begin
        desc_cells_q[cbuf_ing_enq_idx] <= ing_cbuf_enq_desc.cells;
        desc_num_cells_q[cbuf_ing_enq_idx] <= enq_owns ? enq_num_cells : '0;
      end
      if (list_valid && list_partial) begin
        desc_cells_q[list_idx] <= desc_cells_q[list_idx] >> (CELL_W * list_num_cells);
        desc_num_cells_q[list_idx] <= desc_num_cells_q[list_idx] - list_num_cells;
      end
    end
  end

  // partial frees
  // A partial free names a descriptor that holds more cells than it gives back, and its list is exactly the
  // leading cells. From then on the descriptor owns only the cells after them, and its last free lists exactly
  // those.
  logic [NUM_DESCS-1:0] partial_q;
  logic partial_error;
  logic partial_error_q;
  logic kept_error;
  logic kept_error_q;

  always_comb begin
    partial_error = 1'b0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client] && egr_cbuf_free_lead[client] != '0) begin
        partial_error |= egr_cbuf_free_cells[client] || egr_cbuf_free_answer[client];
        partial_error |= client == PORT;
        partial_error |= egr_cbuf_free_lead[client] >= desc_num_cells_q[egr_cbuf_free_idx[client]];
      end
    end
    // a descriptor goes back to the free list only after its partial free has been released
    for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
      partial_error |= desc_push[source] && partial_asked_q[desc_push_idx[source]];
    end
    if (list_valid) begin
      if (list_partial) begin
        partial_error |= list_num_cells != lead_asked_q[list_idx];
      end else begin
        partial_error |= partial_q[list_idx] && list_num_cells != desc_num_cells_q[list_idx];
      end
      partial_error |= list_partial && list_first != '0;
      partial_error |= list_first + list_num_cells > TLP_CELL_CNT_W'(MAX_TLP_CELLS);
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
          partial_error |= (list_partial || partial_q[list_idx])
              && list_cells[3'(list_first)+3'(number)] != desc_cells_q[list_idx][number];
        end
      end
    end
  end

  // every cell a partly freed descriptor owns is one of its kept cells; a kept cell may be given back earlier
  // by its last read
  always_comb begin
    kept_error = 1'b0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      kntb_desc_idx_t owner;
      logic kept;
      owner = cell_owner_q[cell_index];
      kept  = 1'b0;
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        kept |= TLP_CELL_CNT_W'(number) < desc_num_cells_q[owner]
            && desc_cells_q[owner][number] == CELL_W'(cell_index);
      end
      kept_error |= partial_q[owner] && cell_state_q[cell_index] inside {CELL_OWNED, CELL_HELD} && !kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
      partial_asked_q <= '0;
      partial_error_q <= 1'b0;
      kept_error_q <= 1'b0;
    end else begin
      partial_error_q <= partial_error;
      kept_error_q <= kept_error;
      if (enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_SYNTH}) begin
        partial_q[cbuf_ing_enq_idx] <= 1'b0;
      end
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (egr_cbuf_free_valid[client] && egr_cbuf_free_lead[client] != '0) begin
          partial_asked_q[egr_cbuf_free_idx[client]] <= 1'b1;
        end
      end
      if (list_valid && list_partial) begin
        partial_q[list_idx] <= 1'b1;
        partial_asked_q[list_idx] <= 1'b0;
      end
      if (list_valid && !list_partial) begin
        partial_q[list_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client] && egr_cbuf_free_lead[client] != '0) begin
        lead_asked_q[egr_cbuf_free_idx[client]] <= egr_cbuf_free_lead[client];
      end
    end
  end

  a_partial_free_leading :
  assert property (@(posedge clk) disable iff (!rst_n) !partial_error_q);

  a_partial_owns_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !kept_error_q);

  a_cell_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      cells_ready |-> free_total + arriving_count + owned_count + split_count + returning_count
          == (CELL_CNT_W + 1)'(NUM_CELLS));

  a_cell_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n) !ownership_error_q);

  a_split_cells_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) split_count <= split_used_q);



  // ownership of every cell and descriptor, as the formal proof of the buffer states it
  // Each cell is free, written and not yet enqueued, owned by one descriptor, being read or in the release. Each
  // descriptor is free, on its way into a queue, held, in one live queue or one list of the purge walk, with one
  // client, walked, answered or on its way back to the free list. The events of the buffer move the shadow, and
  // every event must find its cell or descriptor in the state it needs. The shadow keeps every live queue and
  // every list of the walk as a linked list of its own, so a pop or a walk step must take its head.
  typedef enum logic [2:0] {
    OWN_CELL_FREE,
    OWN_CELL_ARRIVING,
    OWN_CELL_OWNED,
    OWN_CELL_READING,
    OWN_CELL_RELEASING
  } own_cell_e;

  typedef enum logic [2:0] {
    OWN_DESC_FREE,
    OWN_DESC_ENQUEUED,
    OWN_DESC_HELD,
    OWN_DESC_LISTED,
    OWN_DESC_CLIENT,
    OWN_DESC_WALKED,
    OWN_DESC_ANSWERED,
    OWN_DESC_FREEING
  } own_desc_e;

  localparam int unsigned OWN_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned OWN_QUEUE_W = $clog2(OWN_QUEUES);
  localparam int unsigned OWN_LOCAL_QUEUE = PORT * NUM_CLASSES + int'(LOCAL_QUEUE_CLASS);
  localparam int unsigned OWN_OFFERED = 0;
  localparam int unsigned OWN_READ = 1;
  localparam int unsigned OWN_RELEASE = 2;
  localparam int unsigned OWN_LIST = 3;
  localparam int unsigned OWN_POP = 4;
  localparam int unsigned OWN_WALK = 5;
  localparam int unsigned OWN_ANSWER = 6;
  localparam int unsigned OWN_PUSH = 7;
  localparam int unsigned OWN_TAKE = 8;
  localparam int unsigned OWN_LINK = 9;
  localparam int unsigned OWN_DELIVER = 10;
  localparam int unsigned OWN_QUEUE = 11;
  localparam int unsigned OWN_COUNT = 12;
  localparam int unsigned OWN_ERRORS = 13;

  typedef logic [OWN_QUEUE_W-1:0] own_queue_t;

  typedef struct packed {
    kntb_desc_idx_t head;
    kntb_desc_idx_t tail;
    logic [DESC_CNT_W-1:0] count;
  } own_list_t;

  own_cell_e own_cell_q[NUM_CELLS];
  own_cell_e own_cell_d[NUM_CELLS];
  kntb_desc_idx_t own_cell_owner_q[NUM_CELLS];
  kntb_desc_idx_t own_cell_owner_d[NUM_CELLS];
  logic [2:0] own_cell_position_q[NUM_CELLS];
  logic [2:0] own_cell_position_d[NUM_CELLS];
  own_desc_e own_desc_q[NUM_DESCS];
  own_desc_e own_desc_d[NUM_DESCS];
  own_queue_t own_queue_q[NUM_DESCS];
  own_queue_t own_queue_d[NUM_DESCS];
  kntb_port_t own_client_q[NUM_DESCS];
  kntb_port_t own_client_d[NUM_DESCS];
  kntb_desc_idx_t own_next_q[NUM_DESCS];
  kntb_desc_idx_t own_next_d[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_lead_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_lead_d[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_held_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_held_d[NUM_DESCS];
  logic [NUM_DESCS-1:0] own_delivered_q;
  logic [NUM_DESCS-1:0] own_delivered_d;
  logic [NUM_DESCS-1:0] own_bare_q;
  logic [NUM_DESCS-1:0] own_bare_d;
  logic [NUM_DESCS-1:0] own_partial_q;
  logic [NUM_DESCS-1:0] own_partial_d;
  own_list_t own_live_q[OWN_QUEUES];
  own_list_t own_live_d[OWN_QUEUES];
  own_list_t own_walk_q[OWN_QUEUES];
  own_list_t own_walk_d[OWN_QUEUES];
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] own_used_q;
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] own_used_d;
  logic [DESC_CNT_W-1:0] own_taken_q;
  logic [DESC_CNT_W-1:0] own_taken_d;
  logic [NUM_PORTS-1:0] own_reading_q;
  kntb_cell_ptr_t [NUM_PORTS-1:0] own_reading_ptr_q;
  logic [2:0] own_pushing_q;
  logic [2:0] own_pushes;
  logic [NUM_PORTS-1:0][1:0] own_owed_q;
  logic [OWN_ERRORS-1:0] own_error;
  logic [OWN_ERRORS-1:0] own_error_q;

  function automatic own_queue_t own_queue_of(input kntb_port_t dest,
                                              input kntb_class_e queue_class);
    return own_queue_t'(int'(dest) * NUM_CLASSES + int'(queue_class));
  endfunction

  function automatic logic [TLP_CELL_CNT_W-1:0] own_cells_of(input kntb_desc_t desc);
    logic [TLP_DATA_CREDIT_W-1:0] credits;
    credits = data_credits(desc.length);
    return tlp_has_data(desc.tlp_type) ? TLP_CELL_CNT_W'((10'(credits) + 10'd3) >> 2) : '0;
  endfunction

  function automatic logic [BANK_W-1:0] own_bank_of(input kntb_cell_ptr_t ptr);
    return ptr[CELL_W-1-:BANK_W];
  endfunction

  always_comb begin
    own_cell_d = own_cell_q;
    own_cell_owner_d = own_cell_owner_q;
    own_cell_position_d = own_cell_position_q;
    own_desc_d = own_desc_q;
    own_queue_d = own_queue_q;
    own_client_d = own_client_q;
    own_next_d = own_next_q;
    own_lead_d = own_lead_q;
    own_held_d = own_held_q;
    own_delivered_d = own_delivered_q;
    own_bare_d = own_bare_q;
    own_partial_d = own_partial_q;
    own_live_d = own_live_q;
    own_walk_d = own_walk_q;
    own_used_d = own_used_q;
    own_taken_d = own_taken_q;
    own_pushes = '0;
    own_error = '0;

    // reads of the last cycle are back in their free lists
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (own_reading_q[client]) begin
        own_cell_d[own_reading_ptr_q[client]] = OWN_CELL_FREE;
        own_used_d[own_bank_of(own_reading_ptr_q[client])] -= CELL_CNT_W'(1);
      end
    end

    // offered and written pointers name free cells
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (cbuf_ing_cell_alloc_valid[slot]) begin
        own_error[OWN_OFFERED] |= own_cell_q[cbuf_ing_cell_alloc_ptr[slot]] != OWN_CELL_FREE;
      end
      if (ing_cbuf_cell_wr_valid[slot]) begin
        own_cell_d[cbuf_ing_cell_alloc_ptr[slot]] = OWN_CELL_ARRIVING;
        own_used_d[own_bank_of(cbuf_ing_cell_alloc_ptr[slot])] += CELL_CNT_W'(1);
      end
    end
    own_error[OWN_OFFERED] |= &cbuf_ing_cell_alloc_valid
        && cbuf_ing_cell_alloc_ptr[0] == cbuf_ing_cell_alloc_ptr[1];

    // a granted read names a cell of a descriptor that its client holds, and a read without keep frees it
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_grant[client]) begin
        kntb_desc_idx_t owner;
        owner = own_cell_owner_q[read_grant_ptr[client]];
        own_error[OWN_READ] |= own_cell_d[read_grant_ptr[client]] != OWN_CELL_OWNED;
        own_error[OWN_READ] |= own_desc_q[owner] != OWN_DESC_CLIENT;
        own_error[OWN_READ] |= own_client_q[owner] != kntb_port_t'(client);
        if (!read_grant_keep[client]) begin
          own_cell_d[read_grant_ptr[client]] = OWN_CELL_READING;
          own_held_d[owner] -= TLP_CELL_CNT_W'(1);
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (u_cells.read_free_valid[bank]) begin
        own_error[OWN_READ] |= own_cell_d[{BANK_W'(bank), u_cells.read_free_row[bank]}] != OWN_CELL_READING;
      end
    end

    // the release frees only cells handed to it
    if (drop_free_valid) begin
      own_error[OWN_RELEASE] |= own_cell_d[drop_free_ptr] != OWN_CELL_RELEASING;
      own_cell_d[drop_free_ptr] = OWN_CELL_FREE;
      own_used_d[own_bank_of(drop_free_ptr)] -= CELL_CNT_W'(1);
    end

    // a released list holds exactly the cells its descriptor still owns, in place
    if (list_valid) begin
      if (list_partial) begin
        own_error[OWN_LIST] |= !(own_desc_q[list_idx] inside {OWN_DESC_CLIENT, OWN_DESC_FREEING});
        own_error[OWN_LIST] |= !own_partial_q[list_idx];
        own_error[OWN_LIST] |= list_first != '0 || list_num_cells != own_lead_q[list_idx];
      end else begin
        own_error[OWN_LIST] |= !(own_desc_q[list_idx] inside {OWN_DESC_FREEING, OWN_DESC_WALKED});
      end
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
          logic [CELL_W-1:0] listed;
          listed = list_cells[3'(list_first)+3'(number)];
          own_error[OWN_LIST] |= own_cell_d[listed] != OWN_CELL_OWNED;
          own_error[OWN_LIST] |= own_cell_owner_d[listed] != list_idx;
          own_error[OWN_LIST] |= own_cell_position_d[listed] != 3'(list_first) + 3'(number);
          own_cell_d[listed] = OWN_CELL_RELEASING;
        end
      end
      own_held_d[list_idx] -= list_num_cells;
    end

    // drops give back cells that no enqueue took
    if (ing_cbuf_drop_valid && cbuf_ing_drop_ready) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < ing_cbuf_drop_num_cells) begin
          own_cell_d[ing_cbuf_drop_cells[number]] = OWN_CELL_RELEASING;
        end
      end
    end

    // a pop takes the head of a live queue
    if (u_queues.client_read) begin
      own_queue_t queue;
      queue = own_queue_t'(u_queues.pop_queue);
      own_error[OWN_POP] |= own_desc_q[u_queues.pop_idx] != OWN_DESC_LISTED;
      own_error[OWN_POP] |= own_live_q[queue].count == '0 || own_live_q[queue].head != u_queues.pop_idx;
      own_live_d[queue].head = own_next_q[u_queues.pop_idx];
      own_live_d[queue].count -= DESC_CNT_W'(1);
      own_desc_d[u_queues.pop_idx] = OWN_DESC_CLIENT;
      own_client_d[u_queues.pop_idx] = u_queues.pop_client;
      own_delivered_d[u_queues.pop_idx] = 1'b0;
    end

    // the walk takes the head of a list it detached, and answers it or frees it
    if (u_queues.walk_valid) begin
      own_queue_t queue;
      queue = '0;
      for (int index = 0; index < OWN_QUEUES; index++) begin
        if (u_queues.walk_hit[index]) queue = own_queue_t'(index);
      end
      own_error[OWN_WALK] |= !$onehot(u_queues.walk_hit);
      own_error[OWN_WALK] |= own_desc_q[u_queues.walk_idx] != OWN_DESC_LISTED;
      own_error[OWN_WALK] |= own_walk_q[queue].count == '0 || own_walk_q[queue].head != u_queues.walk_idx;
      own_walk_d[queue].head = own_next_q[u_queues.walk_idx];
      own_walk_d[queue].count -= DESC_CNT_W'(1);
      own_desc_d[u_queues.walk_idx] = OWN_DESC_WALKED;
    end
    if (u_queues.walk_answer) begin
      own_error[OWN_WALK] |= own_desc_q[u_queues.walk_answer_idx] != OWN_DESC_WALKED;
      own_desc_d[u_queues.walk_answer_idx] = OWN_DESC_ANSWERED;
    end

    // an answer that finds the local queue closed is freed instead
    if (u_queues.u_pending.drop_found) begin
      own_error[OWN_ANSWER] |= own_desc_q[u_queues.u_pending.answer_idx] != OWN_DESC_ANSWERED;
      own_desc_d[u_queues.u_pending.answer_idx] = OWN_DESC_FREEING;
      own_bare_d[u_queues.u_pending.answer_idx] = 1'b0;
    end
    if (u_queues.u_pending.drop_held) begin
      own_error[OWN_ANSWER] |= own_desc_q[u_queues.u_pending.relink_idx_q] != OWN_DESC_ANSWERED;
      own_desc_d[u_queues.u_pending.relink_idx_q] = OWN_DESC_FREEING;
      own_bare_d[u_queues.u_pending.relink_idx_q] = 1'b0;
    end

    // an index goes back to the free list once, from the source that freed it, and owns no cell then
    for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
      if (desc_push[source]) begin
        if (source == kntb_cellbuf_pkg::INTERNAL_FREE) begin
          own_error[OWN_PUSH] |= !(own_desc_d[desc_push_idx[source]] inside {OWN_DESC_FREEING, OWN_DESC_WALKED});
        end else begin
          own_error[OWN_PUSH] |= own_desc_d[desc_push_idx[source]] != OWN_DESC_FREEING;
          own_error[OWN_PUSH] |= !own_bare_d[desc_push_idx[source]];
          own_error[OWN_PUSH] |= own_client_q[desc_push_idx[source]] != kntb_port_t'(source);
        end
        own_error[OWN_PUSH] |= own_held_d[desc_push_idx[source]] != '0;
        own_desc_d[desc_push_idx[source]] = OWN_DESC_FREE;
        own_partial_d[desc_push_idx[source]] = 1'b0;
        own_pushes = own_pushes + 3'd1;
      end
    end
    own_taken_d -= DESC_CNT_W'(own_pushes);

    // a taken index is free, and an enqueue takes the cells its ingress wrote
    if (desc_take) begin
      own_error[OWN_TAKE] |= own_desc_q[desc_take_idx] != OWN_DESC_FREE;
      own_desc_d[desc_take_idx] = (ing_cbuf_enq_op == ENQ_HOLD) ? OWN_DESC_HELD : OWN_DESC_ENQUEUED;
      own_queue_d[desc_take_idx] = own_queue_of(ing_cbuf_enq_dest, (ing_cbuf_enq_op == ENQ_QUEUE) ?
                                                u_queues.ing_cbuf_enq_class : CLS_CPL);
      own_partial_d[desc_take_idx] = 1'b0;
      own_lead_d[desc_take_idx] = '0;
      own_held_d[desc_take_idx] = '0;
      own_taken_d += DESC_CNT_W'(1);
      if (ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD} && ing_cbuf_enq_dest != kntb_port_t'(PORT)) begin
        own_held_d[desc_take_idx] = own_cells_of(ing_cbuf_enq_desc);
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < own_cells_of(ing_cbuf_enq_desc)) begin
            own_cell_d[ing_cbuf_enq_desc.cells[number]] = OWN_CELL_OWNED;
            own_cell_owner_d[ing_cbuf_enq_desc.cells[number]] = desc_take_idx;
            own_cell_position_d[ing_cbuf_enq_desc.cells[number]] = 3'(number);
          end
        end
      end
    end

    // held descriptors are linked or freed by name
    if (ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_LINK) begin
      own_desc_d[ing_cbuf_enq_link_idx]  = OWN_DESC_ENQUEUED;
      own_queue_d[ing_cbuf_enq_link_idx] = own_queue_of(ing_cbuf_enq_dest, CLS_CPL);
    end
    if (ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_FREE) begin
      own_desc_d[ing_cbuf_enq_link_idx] = OWN_DESC_FREEING;
      own_bare_d[ing_cbuf_enq_link_idx] = 1'b0;
    end

    // a link appends to the live queue, or to the list of the walk when the queue is closed
    if (u_queues.link_fire) begin
      own_queue_t queue;
      kntb_desc_idx_t linked;
      queue  = own_queue_t'(u_queues.link_queue);
      linked = u_queues.link_idx;
      if (u_queues.relink_fire) begin
        own_error[OWN_LINK] |= own_desc_q[linked] != OWN_DESC_ANSWERED;
        own_error[OWN_LINK] |= int'(queue) != OWN_LOCAL_QUEUE || u_queues.link_join;
      end else begin
        own_error[OWN_LINK] |= own_desc_q[linked] != OWN_DESC_ENQUEUED || own_queue_q[linked] != queue;
      end
      if (u_queues.link_join) begin
        if (own_walk_d[queue].count == '0) own_walk_d[queue].head = linked;
        else own_next_d[own_walk_d[queue].tail] = linked;
        own_walk_d[queue].tail = linked;
        own_walk_d[queue].count += DESC_CNT_W'(1);
      end else begin
        if (own_live_d[queue].count == '0) own_live_d[queue].head = linked;
        else own_next_d[own_live_d[queue].tail] = linked;
        own_live_d[queue].tail = linked;
        own_live_d[queue].count += DESC_CNT_W'(1);
      end
      own_desc_d[linked]  = OWN_DESC_LISTED;
      own_queue_d[linked] = queue;
    end

    // a detached queue goes behind what the walk still holds of it
    for (int queue = 0; queue < OWN_QUEUES; queue++) begin
      if (u_queues.detach[queue] && own_live_d[queue].count != '0) begin
        if (own_walk_d[queue].count == '0) own_walk_d[queue].head = own_live_d[queue].head;
        else own_next_d[own_walk_d[queue].tail] = own_live_d[queue].head;
        own_walk_d[queue].tail = own_live_d[queue].tail;
        own_walk_d[queue].count += own_live_d[queue].count;
        own_live_d[queue].count = '0;
      end
    end

    // the answer to a pop goes once to the client that was granted it
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (cbuf_egr_desc_valid[client] && !cbuf_egr_desc_empty[client]) begin
        kntb_desc_idx_t given;
        given = u_queues.cbuf_egr_desc_idx[client];
        own_error[OWN_DELIVER] |= own_desc_q[given] != OWN_DESC_CLIENT;
        own_error[OWN_DELIVER] |= own_client_q[given] != kntb_port_t'(client) || own_delivered_q[given];
        own_error[OWN_DELIVER] |= cbuf_egr_desc_class[client] != kntb_class_e'(int'(own_queue_q[given]) % NUM_CLASSES);
        own_delivered_d[given] = 1'b1;
      end
    end

    // client frees
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client]) begin
        if (egr_cbuf_free_answer[client]) begin
          own_desc_d[egr_cbuf_free_idx[client]] = OWN_DESC_ANSWERED;
        end else if (egr_cbuf_free_cells[client]) begin
          own_desc_d[egr_cbuf_free_idx[client]] = OWN_DESC_FREEING;
          own_bare_d[egr_cbuf_free_idx[client]] = 1'b0;
        end else if (egr_cbuf_free_lead[client] != '0) begin
          own_partial_d[egr_cbuf_free_idx[client]] = 1'b1;
          own_lead_d[egr_cbuf_free_idx[client]] = egr_cbuf_free_lead[client];
        end else begin
          own_desc_d[egr_cbuf_free_idx[client]] = OWN_DESC_FREEING;
          own_bare_d[egr_cbuf_free_idx[client]] = 1'b1;
        end
      end
    end

    // the live queues, the free counts and the purge answers agree with the shadow
    for (int queue = 0; queue < OWN_QUEUES; queue++) begin
      own_error[OWN_QUEUE] |= u_queues.nonempty_q[queue] != (own_live_q[queue].count != '0);
      own_error[OWN_QUEUE] |= own_live_q[queue].count != '0
          && (u_queues.head_q[queue] != own_live_q[queue].head || u_queues.tail_q[queue] != own_live_q[queue].tail);
    end
    own_error[OWN_COUNT] |= descs_ready
        && own_taken_q + desc_free_count + DESC_CNT_W'(own_pushing_q) != DESC_CNT_W'(NUM_DESCS);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      own_error[OWN_COUNT] |= cells_ready && own_used_q[bank] + bank_free_count[bank] != CELL_CNT_W'(BANK_CELLS);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      own_error[OWN_COUNT] |= cbuf_ctn_purge_done[port] && own_owed_q[port] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        own_cell_q[index] <= OWN_CELL_FREE;
        own_cell_owner_q[index] <= '0;
        own_cell_position_q[index] <= '0;
      end
      for (int index = 0; index < NUM_DESCS; index++) begin
        own_desc_q[index]   <= OWN_DESC_FREE;
        own_queue_q[index]  <= '0;
        own_client_q[index] <= '0;
        own_next_q[index]   <= '0;
        own_lead_q[index]   <= '0;
        own_held_q[index]   <= '0;
      end
      for (int queue = 0; queue < OWN_QUEUES; queue++) begin
        own_live_q[queue] <= '0;
        own_walk_q[queue] <= '0;
      end
      own_delivered_q <= '0;
      own_bare_q <= '0;
      own_partial_q <= '0;
      own_used_q <= '0;
      own_taken_q <= '0;
      own_reading_q <= '0;
      own_reading_ptr_q <= '0;
      own_pushing_q <= '0;
      own_owed_q <= '0;
      own_error_q <= '0;
    end else begin
      own_cell_q <= own_cell_d;
      own_cell_owner_q <= own_cell_owner_d;
      own_cell_position_q <= own_cell_position_d;
      own_desc_q <= own_desc_d;
      own_queue_q <= own_queue_d;
      own_client_q <= own_client_d;
      own_next_q <= own_next_d;
      own_lead_q <= own_lead_d;
      own_held_q <= own_held_d;
      own_delivered_q <= own_delivered_d;
      own_bare_q <= own_bare_d;
      own_partial_q <= own_partial_d;
      own_live_q <= own_live_d;
      own_walk_q <= own_walk_d;
      own_used_q <= own_used_d;
      own_taken_q <= own_taken_d;
      own_reading_q <= read_grant & ~read_grant_keep;
      own_reading_ptr_q <= read_grant_ptr;
      own_pushing_q <= own_pushes;
      for (int port = 0; port < NUM_PORTS; port++) begin
        own_owed_q[port] <= own_owed_q[port] + 2'(ctn_purge[port]) - 2'(cbuf_ctn_purge_done[port]);
      end
      own_error_q <= own_error;
    end
  end

  a_owner_offered_free :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_OFFERED]);

  a_owner_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_READ]);

  a_owner_release_handed :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_RELEASE]);

  a_owner_list_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_LIST]);

  a_owner_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_POP]);

  a_owner_walk_head :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_WALK]);

  a_owner_answer_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_ANSWER]);

  a_owner_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_PUSH]);

  a_owner_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_TAKE]);

  a_owner_link_once :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_LINK]);

  a_owner_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_DELIVER]);

  a_owner_queues :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_QUEUE]);

  a_owner_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_COUNT]);

endmodule

bind kntb_cellbuf kntb_cellbuf_checker #(
    .PORT    (PORT),
    .WQ_DEPTH(WQ_DEPTH)
) u_checker (.*);
