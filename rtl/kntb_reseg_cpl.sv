module kntb_reseg_cpl
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_reseg_max_payload,
  input logic ctl_reseg_rcb_128,

  input logic prefetch_reseg_load,
  input kntb_head_t prefetch_reseg_head,
  input logic sched_reseg_advance,
  input logic sched_reseg_grant,
  input logic sched_reseg_flush,
  input logic sched_reseg_tail_taken,
  input logic sched_reseg_marked,
  input logic sched_reseg_drop,
  input logic sched_reseg_armed,
  input logic issue_reseg_part_busy,

  // head behind the current one
  input logic prefetch_reseg_second_valid,
  input kntb_head_t prefetch_reseg_second,

  // piece register
  input kntb_reseg_piece_t piece_cpl_piece_q,
  input logic piece_cpl_fix_q,
  output kntb_reseg_piece_t cpl_piece_load,
  output logic [DATA_NEED_W-1:0] cpl_piece_load_data_need,
  output logic [COST_W-1:0] cpl_piece_load_cost,
  output logic cpl_piece_fix_load,
  output logic cpl_piece_fix_more,
  output kntb_reseg_piece_t cpl_piece_fix,
  output logic [DATA_NEED_W-1:0] cpl_piece_fix_data_need,
  output logic [COST_W-1:0] cpl_piece_fix_cost,
  output kntb_reseg_piece_t cpl_piece_advance,
  output logic [DATA_NEED_W-1:0] cpl_piece_advance_data_need,
  output logic [COST_W-1:0] cpl_piece_advance_cost,

  output logic reseg_pop,
  output logic reseg_tail_free_valid,
  output kntb_desc_idx_t reseg_tail_free_idx,
  output logic reseg_tail_held
);

  localparam int unsigned CPL_CELL_IDX_W = $clog2(MAX_TLP_CELLS);

  // own dws limits of a joined piece
  function automatic logic [2*CPL_DW_W-1:0] own_limits(
      input logic [TAIL_DW_W-1:0] dws, input logic [1:0] num_cells, input logic [LA_W-3:0] start_dw,
      input logic [CPL_DW_W-1:0] limit, input logic [TAIL_DW_W-1:0] mask);
    logic [CPL_DW_W-1:0] by_payload;
    logic [CPL_DW_W-1:0] by_cells;
    logic [CPL_DW_W-1:0] own_limit;
    logic [TAIL_DW_W-1:0] end_block;
    logic [CPL_DW_W-1:0] end_in;
    logic [CPL_DW_W-1:0] reach;
    by_payload = limit - CPL_DW_W'(dws);
    by_cells = CPL_DW_W'(4'd8 - 4'(num_cells)) << 4;
    own_limit = (by_payload < by_cells) ? by_payload : by_cells;
    end_block = start_dw + dws;
    end_in = CPL_DW_W'(end_block & mask);
    reach = (end_in + own_limit) & ~CPL_DW_W'(mask);
    return {own_limit, reach - end_in};
  endfunction

  logic [CPL_DW_W-1:0] limit_dws;
  logic [TAIL_DW_W-1:0] rcb_mask;
  logic [CPL_DW_W-1:0] total_q;
  logic [CPL_DW_W-1:0] next_start_q;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells_q;

  // head fields for the hold stages
  logic [ID_W-1:0] head_requester_q;
  logic [TAG_W-1:0] head_tag_q;
  logic [TRK_W-1:0] head_entry_q;
  kntb_desc_idx_t head_idx_q;
  logic [BC_W-1:0] head_byte_count_q;
  logic [LA_W-1:0] head_lower_addr_q;
  logic [PIECE_DW_W-1:0] head_dws_q;
  logic head_has_data_q;
  logic head_poisoned_q;
  logic head_partial_q;
  logic [TAIL_DW_W-1:0] head_end_dw_q;
  logic [CPL_DW_W-1:0] head_own_dws;

  // tail store
  logic store_hit;
  logic store_orphan;
  kntb_reseg_tail_t join_tail;
  logic [CPL_DW_W-1:0] join_own_limit;
  logic [CPL_DW_W-1:0] join_own_first;
  logic store_join;
  logic store_orphan_set;

  // hold stages
  logic join_q;
  logic absorb_q;
  logic keep_none_q;
  logic check_stage;
  logic check;
  logic check_wait;
  logic check_go;
  logic live_hit;
  logic check_hit;
  logic check_absorb;
  logic absorb_back;
  logic [CPL_DW_W-1:0] join_own_dws_q;
  logic join_live_q;

  // tail left by this head
  logic pend_valid_q;
  kntb_reseg_tail_t pend_tail_q;
  logic [CPL_DW_W-1:0] pend_own_limit;
  logic [CPL_DW_W-1:0] pend_own_first;
  logic tail_write;

  // check stage results
  kntb_reseg_piece_t check_piece;
  logic [DATA_NEED_W-1:0] check_data_need;
  logic [COST_W-1:0] check_cost;
  logic [CPL_DW_W-1:0] check_next_start;
  logic [CPL_DW_W-1:0] check_total;
  logic check_keep_plain;
  logic check_keep_join;
  logic [CPL_DW_W-1:0] check_own_join;
  kntb_reseg_tail_t check_tail;

  // next head, a cycle ahead
  logic [CPL_DW_W-1:0] second_own_dws;
  logic [TAIL_DW_W-1:0] second_tail_end;
  logic second_whole;
  kntb_reseg_tail_t second_tail;
  logic ahead_hit;
  logic ahead_orphan;
  logic loaded_q;
  logic pre_valid_q;
  kntb_desc_idx_t pre_idx_q;
  kntb_reseg_tail_t pre_tail_q;
  logic [CPL_DW_W-1:0] pre_own_limit_q;
  logic [CPL_DW_W-1:0] pre_own_first_q;
  logic fast_absorb;
  logic pair_go;
  kntb_reseg_piece_t pair_piece;
  logic [DATA_NEED_W-1:0] pair_data_need;
  logic [COST_W-1:0] pair_cost;

  // join stage results
  kntb_reseg_piece_t join_piece;
  logic [DATA_NEED_W-1:0] join_data_need;
  logic [COST_W-1:0] join_cost;
  logic [CPL_DW_W-1:0] join_next_start;

  assign limit_dws = CPL_DW_W'(max_payload_bytes(ctl_reseg_max_payload) >> 2);
  assign rcb_mask  = ctl_reseg_rcb_128 ? 5'h1f : 5'h0f;
  assign head_own_dws = CPL_DW_W'(head_dws_q);

  // first piece
  always_comb begin
    logic tail_possible;
    logic store_busy;
    tail_possible = prefetch_reseg_head.cpl_partial &&
        ((prefetch_reseg_head.cpl_end_dw & rcb_mask) != '0);
    store_busy = reseg_tail_held || tail_write;
    cpl_piece_fix_load = !pair_go &&
        (prefetch_reseg_head.over_payload || tail_possible || store_busy);

    cpl_piece_load = '0;
    cpl_piece_load.addr = prefetch_reseg_head.desc.addr;
    cpl_piece_load.cells = prefetch_reseg_head.desc.cells;
    cpl_piece_load.byte_count = prefetch_reseg_head.desc.byte_count;
    cpl_piece_load.lower_addr = prefetch_reseg_head.desc.lower_addr;
    cpl_piece_load.dws = prefetch_reseg_head.first_dws;
    cpl_piece_load.num_cells = prefetch_reseg_head.first_cells;
    cpl_piece_load.last = 1'b1;
    cpl_piece_load_data_need = prefetch_reseg_head.data_need;
    cpl_piece_load_cost = prefetch_reseg_head.cost;
    if (pair_go) begin
      cpl_piece_load = pair_piece;
      cpl_piece_load_data_need = pair_data_need;
      cpl_piece_load_cost = pair_cost;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_reseg_load) begin
      cells_q <= prefetch_reseg_head.desc.cells;
      head_requester_q <= prefetch_reseg_head.desc.requester_id;
      head_tag_q <= prefetch_reseg_head.desc.tag;
      head_idx_q <= prefetch_reseg_head.idx;
      head_byte_count_q <= prefetch_reseg_head.desc.byte_count;
      head_lower_addr_q <= prefetch_reseg_head.desc.lower_addr;
      head_dws_q <= length_dws(prefetch_reseg_head.desc.length);
      head_has_data_q <= prefetch_reseg_head.has_data;
      head_poisoned_q <= prefetch_reseg_head.desc.poisoned;
      head_end_dw_q <= prefetch_reseg_head.cpl_end_dw;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_partial_q <= 1'b0;
      head_entry_q <= '0;
    end else if (prefetch_reseg_load) begin
      head_partial_q <= prefetch_reseg_head.cpl_partial;
      head_entry_q <= prefetch_reseg_head.desc.trk_entry;
    end
  end

  // tail store, indexed by tracker entry
  kntb_reseg_tail u_tail (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cpl_tail_lookup         (check_stage),
    .cpl_tail_lookup_entry   (head_entry_q),
    .cpl_tail_lookup_tag     (head_tag_q),
    .tail_cpl_hit            (store_hit),
    .tail_cpl_orphan         (store_orphan),
    .tail_cpl_tail           (join_tail),
    .tail_cpl_own_limit      (join_own_limit),
    .tail_cpl_own_first      (join_own_first),
    .cpl_tail_ahead_entry    (prefetch_reseg_second.desc.trk_entry),
    .cpl_tail_ahead_tag      (prefetch_reseg_second.desc.tag),
    .tail_cpl_ahead_hit      (ahead_hit),
    .tail_cpl_ahead_orphan   (ahead_orphan),
    .cpl_tail_write          (tail_write),
    .cpl_tail_write_entry    (head_entry_q),
    .cpl_tail_write_tail     (fast_absorb ? pre_tail_q : pend_tail_q),
    .cpl_tail_write_own_limit(fast_absorb ? pre_own_limit_q : pend_own_limit),
    .cpl_tail_write_own_first(fast_absorb ? pre_own_first_q : pend_own_first),
    .cpl_tail_join           (store_join),
    .cpl_tail_orphan         (store_orphan_set),
    .cpl_tail_join_entry     (head_entry_q),
    .sched_reseg_flush       (sched_reseg_flush),
    .sched_reseg_tail_taken  (sched_reseg_tail_taken),
    .issue_reseg_part_busy   (issue_reseg_part_busy),
    .reseg_tail_free_valid   (reseg_tail_free_valid),
    .reseg_tail_free_idx     (reseg_tail_free_idx),
    .reseg_tail_held         (reseg_tail_held)
  );

  // check stage
  // a joining head that ends in the block it started in keeps no tail, because a piece can join
  // only one tail descriptor
  always_comb begin
    logic [TAIL_DW_W-1:0] start_in;
    logic [TAIL_DW_W-1:0] tail_end;
    logic tail_cond;
    logic whole_tail;
    logic [CPL_DW_W-1:0] tail_start;
    logic [TAIL_DW_W-1:0] tail_dws;
    logic [CPL_DW_W-1:0] own_plain;
    logic [CPL_DW_W-1:0] first_plain;
    logic last_plain;
    logic [CPL_DW_W-1:0] dws_plain;
    logic [2:0] tail_cell;

    start_in = head_lower_addr_q[LA_W-1:2] & rcb_mask;
    tail_end = head_end_dw_q & rcb_mask;
    tail_cond = head_has_data_q && head_partial_q && (tail_end != '0) && !sched_reseg_flush &&
        !keep_none_q;
    whole_tail = CPL_DW_W'(tail_end) >= head_own_dws;
    tail_start = whole_tail ? '0 : head_own_dws - CPL_DW_W'(tail_end);
    tail_dws = whole_tail ? TAIL_DW_W'(head_own_dws) : tail_end;

    tail_cell = tail_start[6:4];
    check_keep_plain = tail_cond;
    check_keep_join = tail_cond && !whole_tail;
    check_own_join = check_keep_join ? tail_start : head_own_dws;
    check_absorb = check_keep_plain && whole_tail;
    own_plain = check_keep_plain ? tail_start : head_own_dws;
    first_plain = limit_dws - CPL_DW_W'(start_in);
    last_plain = own_plain <= limit_dws;
    dws_plain = last_plain ? own_plain : first_plain;

    check_piece = '0;
    check_piece.byte_count = head_byte_count_q;
    check_piece.lower_addr = head_lower_addr_q;
    check_piece.cells = cells_q;
    check_piece.last = 1'b1;
    check_data_need = '0;
    check_cost = HEADER_ONLY_COST;
    if (head_has_data_q) begin
      check_piece.dws = PIECE_DW_W'(dws_plain);
      check_piece.num_cells = TLP_CELL_CNT_W'((dws_plain + CPL_DW_W'(15)) >> 4);
      check_piece.last = last_plain;
      check_piece.desc_keep = check_keep_plain;
      check_piece.lead_cells = (check_keep_plain && last_plain) ? TLP_CELL_CNT_W'(tail_cell) : '0;
      check_data_need = DATA_NEED_W'((dws_plain + CPL_DW_W'(3)) >> 2);
      check_cost = COST_W'({dws_plain, 2'b00});
    end else begin
      check_piece.dws = head_dws_q;
    end
    check_next_start = dws_plain;
    check_total = own_plain;

    // tail fields
    check_tail = '0;
    check_tail.requester_id = head_requester_q;
    check_tail.tag = head_tag_q;
    check_tail.idx = head_idx_q;
    for (int position = 0; position < TAIL_CELLS; position++) begin
      if (32'(tail_cell) + 32'(position) < MAX_TLP_CELLS) begin
        check_tail.cells[position] = cells_q[3'(tail_cell+3'(position))];
      end
    end
    check_tail.first_dw = tail_start[3:0];
    check_tail.dws = tail_dws;
    check_tail.num_cells = 2'((6'(tail_start[3:0]) + 6'(tail_dws) + 6'd15) >> 4);
    check_tail.poisoned = head_poisoned_q;
    if (whole_tail) begin
      check_tail.byte_count = head_byte_count_q;
      check_tail.lower_addr = head_lower_addr_q;
    end else begin
      check_tail.byte_count = head_byte_count_q - BC_W'({tail_start, 2'b00}) +
          BC_W'(head_lower_addr_q[1:0]);
      check_tail.lower_addr = {head_lower_addr_q[LA_W-1:2] + tail_start[LA_W-3:0], 2'b00};
    end
  end

  // hold stage data flops load in every check cycle, so the grant reaches none of their enables
  assign check_stage = piece_cpl_fix_q && !join_q && !absorb_q;
  assign check = check_stage && !prefetch_reseg_load;
  assign check_wait = check && store_orphan;
  assign check_go = check && !store_orphan;
  assign live_hit = store_hit && !sched_reseg_flush;
  assign check_hit = check_go && live_hit;
  assign absorb_back = absorb_q && sched_reseg_marked;
  assign cpl_piece_fix_more = !fast_absorb &&
      (check_wait || check_hit || (check_go && check_absorb) || absorb_back);

  // join stage
  always_comb begin
    logic last;
    logic [CPL_DW_W-1:0] own_first;
    logic [CPL_DW_W-1:0] dws;
    logic [TLP_CELL_CNT_W-1:0] tail_cells;

    tail_cells = TLP_CELL_CNT_W'(join_tail.num_cells);
    last = join_own_dws_q <= join_own_limit;
    own_first = last ? join_own_dws_q : join_own_first;
    dws = own_first + CPL_DW_W'(join_tail.dws);

    join_piece = '0;
    join_piece.byte_count = join_tail.byte_count;
    join_piece.lower_addr = join_tail.lower_addr;
    join_piece.first_dw = join_tail.first_dw;
    join_piece.join_cells = tail_cells;
    join_piece.join_dws = join_tail.dws;
    join_piece.join_desc_idx = join_tail.idx;
    join_piece.join_free = 1'b1;
    join_piece.join_poisoned = join_tail.poisoned;
    for (int position = 0; position < MAX_TLP_CELLS; position++) begin
      join_piece.cells[position] = cells_q[3'(position) - 3'(tail_cells)];
    end
    for (int position = 0; position < TAIL_CELLS; position++) begin
      if (TLP_CELL_CNT_W'(position) < tail_cells) begin
        join_piece.cells[position] = join_tail.cells[position];
      end
    end
    if (head_has_data_q) begin
      join_piece.dws = PIECE_DW_W'(dws);
      join_piece.num_cells = tail_cells + TLP_CELL_CNT_W'((own_first + CPL_DW_W'(15)) >> 4);
      join_piece.last = last;
      join_piece.desc_keep = pend_valid_q;
      join_piece.lead_cells = (last && pend_valid_q) ? TLP_CELL_CNT_W'(join_own_dws_q[6:4]) : '0;
      join_data_need = DATA_NEED_W'((dws + CPL_DW_W'(3)) >> 2);
      join_cost = COST_W'({dws, 2'b00});
    end else begin
      // an error completion covers the tail, which is freed unsent
      join_piece.dws = head_dws_q;
      join_piece.cells = '0;
      join_piece.first_dw = '0;
      join_piece.join_cells = '0;
      join_piece.join_dws = '0;
      join_piece.join_poisoned = 1'b0;
      join_piece.last = 1'b1;
      join_data_need = '0;
      join_cost = HEADER_ONLY_COST;
    end
    join_next_start = own_first;
  end

  assign cpl_piece_fix = join_q ? join_piece : check_piece;
  assign cpl_piece_fix_data_need = join_q ? join_data_need : check_data_need;
  assign cpl_piece_fix_cost = join_q ? join_cost : check_cost;

  // following pieces
  always_comb begin
    logic [CPL_DW_W-1:0] rest;
    logic [CPL_DW_W-1:0] dws;
    logic [CPL_CELL_IDX_W-1:0] start_cell;
    logic [CPL_CELL_IDX_W-1:0] end_cell;
    logic last;
    rest = total_q - next_start_q;
    last = rest <= limit_dws;
    dws = last ? rest : limit_dws;
    start_cell = next_start_q[CPL_CELL_IDX_W+3:4];
    end_cell = CPL_CELL_IDX_W'((total_q - CPL_DW_W'(1)) >> 4);

    cpl_piece_advance = piece_cpl_piece_q;
    cpl_piece_advance.dws = PIECE_DW_W'(dws);
    cpl_piece_advance.last = last;
    cpl_piece_advance.first_dw = next_start_q[3:0];
    cpl_piece_advance.cells = cells_q >> (CELL_W * start_cell);
    cpl_piece_advance.join_cells = '0;
    cpl_piece_advance.join_dws = '0;
    cpl_piece_advance.join_desc_idx = '0;
    cpl_piece_advance.join_free = 1'b0;
    cpl_piece_advance.join_poisoned = 1'b0;
    cpl_piece_advance.lead_cells = (last && piece_cpl_piece_q.desc_keep) ?
        TLP_CELL_CNT_W'(total_q[6:4]) : '0;
    if (last) begin
      cpl_piece_advance.num_cells = TLP_CELL_CNT_W'(end_cell - start_cell) + TLP_CELL_CNT_W'(1);
      cpl_piece_advance_data_need = DATA_NEED_W'((rest + CPL_DW_W'(3)) >> 2);
    end else begin
      cpl_piece_advance.num_cells = TLP_CELL_CNT_W'(limit_dws >> 4) +
          TLP_CELL_CNT_W'(next_start_q[3:0] != '0);
      cpl_piece_advance_data_need = DATA_NEED_W'(limit_dws >> 2);
    end
    cpl_piece_advance_cost = COST_W'({dws, 2'b00});
    cpl_piece_advance.byte_count = piece_cpl_piece_q.byte_count -
        BC_W'({piece_cpl_piece_q.dws, 2'b00}) + BC_W'(piece_cpl_piece_q.lower_addr[1:0]);
    cpl_piece_advance.lower_addr = {
      piece_cpl_piece_q.lower_addr[LA_W-1:2] + piece_cpl_piece_q.dws[LA_W-3:0], 2'b00
    };
  end

  // piece counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
      next_start_q <= '0;
    end else if (join_q) begin
      total_q <= join_own_dws_q;
      next_start_q <= join_next_start;
    end else if (check_stage) begin
      total_q <= check_total;
      next_start_q <= check_next_start;
    end else if (sched_reseg_advance) begin
      next_start_q <= next_start_q + limit_dws;
    end
  end

  // hold stage control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_q <= 1'b0;
      absorb_q <= 1'b0;
      keep_none_q <= 1'b0;
      join_live_q <= 1'b0;
      pend_valid_q <= 1'b0;
    end else begin
      join_q <= check_hit;
      absorb_q <= check_go && !live_hit && check_absorb && !fast_absorb;
      if (prefetch_reseg_load) begin
        keep_none_q <= 1'b0;
        join_live_q <= pair_go;
        pend_valid_q <= 1'b0;
      end else if (fast_absorb) begin
        pend_valid_q <= 1'b0;
        join_live_q <= 1'b0;
      end else begin
        if (absorb_back) begin
          keep_none_q <= 1'b1;
        end
        if (check_go) begin
          pend_valid_q <= live_hit ? check_keep_join : check_keep_plain;
        end
        // the flush frees every held tail, the joined one included
        if (sched_reseg_flush) begin
          join_live_q <= 1'b0;
        end else if (check_go) begin
          join_live_q <= live_hit;
        end else if (sched_reseg_drop || sched_reseg_grant) begin
          join_live_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_stage) begin
      join_own_dws_q <= check_own_join;
      pend_tail_q <= check_tail;
    end
  end

  // joined piece limits
  assign {pend_own_limit, pend_own_first} = own_limits(
      pend_tail_q.dws, pend_tail_q.num_cells, pend_tail_q.lower_addr[LA_W-1:2], limit_dws, rcb_mask
  );

  // next head, taken whole as a tail
  always_comb begin
    second_own_dws = CPL_DW_W'(length_dws(prefetch_reseg_second.desc.length));
    second_tail_end = prefetch_reseg_second.cpl_end_dw & rcb_mask;
    second_whole = prefetch_reseg_second.has_data && prefetch_reseg_second.cpl_partial &&
        (second_tail_end != '0) && (CPL_DW_W'(second_tail_end) >= second_own_dws);

    second_tail = '0;
    second_tail.requester_id = prefetch_reseg_second.desc.requester_id;
    second_tail.tag = prefetch_reseg_second.desc.tag;
    second_tail.idx = prefetch_reseg_second.idx;
    for (int position = 0; position < TAIL_CELLS; position++) begin
      second_tail.cells[position] = prefetch_reseg_second.desc.cells[position];
    end
    second_tail.dws = TAIL_DW_W'(second_own_dws);
    second_tail.num_cells = 2'((second_own_dws + CPL_DW_W'(15)) >> 4);
    second_tail.byte_count = prefetch_reseg_second.desc.byte_count;
    second_tail.lower_addr = prefetch_reseg_second.desc.lower_addr;
    second_tail.poisoned = prefetch_reseg_second.desc.poisoned;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      pre_valid_q <= 1'b0;
    end else begin
      loaded_q <= prefetch_reseg_load;
      pre_valid_q <= prefetch_reseg_second_valid && second_whole;
    end
  end

  always_ff @(posedge clk) begin
    pre_idx_q <= prefetch_reseg_second.idx;
    pre_tail_q <= second_tail;
    {pre_own_limit_q, pre_own_first_q} <= own_limits(second_tail.dws, second_tail.num_cells,
                                                     second_tail.lower_addr[LA_W-1:2], limit_dws,
                                                     rcb_mask);
  end

  // take a head early only while no fence has armed the marks, because its mark is known only in
  // its third cycle
  assign fast_absorb = check_stage && loaded_q && pre_valid_q && (pre_idx_q == head_idx_q) &&
      !ahead_hit && !ahead_orphan && !sched_reseg_armed && !sched_reseg_flush;

  // next completion joins whole
  always_comb begin
    logic [TAIL_DW_W-1:0] pair_end;
    pair_end = prefetch_reseg_second.cpl_end_dw & rcb_mask;
    pair_go = fast_absorb && prefetch_reseg_second_valid &&
        (prefetch_reseg_second.desc.trk_entry == head_entry_q) &&
        (prefetch_reseg_second.desc.tag == head_tag_q) && prefetch_reseg_second.has_data &&
        !(prefetch_reseg_second.cpl_partial && (pair_end != '0)) &&
        (second_own_dws <= pre_own_limit_q);
  end

  always_comb begin
    logic [TLP_CELL_CNT_W-1:0] tail_cells;
    logic [CPL_DW_W-1:0] dws;
    tail_cells = TLP_CELL_CNT_W'(pre_tail_q.num_cells);
    dws = second_own_dws + CPL_DW_W'(pre_tail_q.dws);

    pair_piece = '0;
    pair_piece.byte_count = pre_tail_q.byte_count;
    pair_piece.lower_addr = pre_tail_q.lower_addr;
    pair_piece.join_cells = tail_cells;
    pair_piece.join_dws = pre_tail_q.dws;
    pair_piece.join_desc_idx = pre_tail_q.idx;
    pair_piece.join_free = 1'b1;
    pair_piece.join_poisoned = pre_tail_q.poisoned;
    for (int position = 0; position < MAX_TLP_CELLS; position++) begin
      pair_piece.cells[position] = prefetch_reseg_second.desc.cells[3'(position) - 3'(tail_cells)];
    end
    for (int position = 0; position < TAIL_CELLS; position++) begin
      if (TLP_CELL_CNT_W'(position) < tail_cells) begin
        pair_piece.cells[position] = pre_tail_q.cells[position];
      end
    end
    pair_piece.dws = PIECE_DW_W'(dws);
    pair_piece.num_cells = tail_cells + TLP_CELL_CNT_W'((second_own_dws + CPL_DW_W'(15)) >> 4);
    pair_piece.last = 1'b1;
    pair_data_need = DATA_NEED_W'((dws + CPL_DW_W'(3)) >> 2);
    pair_cost = COST_W'({dws, 2'b00});
  end

  // store writes and frees
  // a head that leaves without a grant of its joined piece was dropped or converted for its mark,
  // so its tail is freed with its cells
  assign tail_write = fast_absorb || (!sched_reseg_flush && pend_valid_q &&
      ((sched_reseg_grant && piece_cpl_piece_q.last) || (absorb_q && !sched_reseg_marked)));
  assign store_join = join_live_q && sched_reseg_grant;
  assign store_orphan_set = join_live_q && !sched_reseg_flush &&
      (sched_reseg_drop || (prefetch_reseg_load && !sched_reseg_grant));

  assign reseg_pop = fast_absorb || (absorb_q && !sched_reseg_marked && !sched_reseg_flush);

  logic unused_fields;
  assign unused_fields = ^{prefetch_reseg_head, join_tail.requester_id, join_tail.tag,
                           prefetch_reseg_second};

endmodule
