module kntb_reseg_piece
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter kntb_class_e CLASS = CLS_P
) (
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_reseg_max_payload,
  input logic [2:0] ctl_reseg_max_read,
  input logic ctl_reseg_rcb_128,

  input logic prefetch_reseg_load,
  input kntb_head_t prefetch_reseg_head,
  input logic sched_reseg_advance,
  input logic sched_reseg_grant,
  input logic sched_reseg_flush,
  input logic sched_reseg_tail_taken,

  output kntb_reseg_piece_t reseg_piece,
  output logic [DATA_NEED_W-1:0] reseg_data_need,
  output logic [COST_W-1:0] reseg_cost,
  output kntb_read_span_t reseg_read_span,
  output logic reseg_hold,
  output logic reseg_pop,
  output logic reseg_tail_free_valid,
  output kntb_desc_idx_t reseg_tail_free_idx,
  output logic reseg_tail_held
);

  localparam int unsigned LIMIT_CELLS_W = $clog2(MAX_TLP_CELLS + 1);
  localparam int unsigned CPL_CELL_IDX_W = $clog2(MAX_TLP_CELLS);

  logic [PIECE_DW_W-1:0] piece_limit_dws;
  logic [LIMIT_CELLS_W-1:0] piece_limit_cells;
  kntb_reseg_piece_t piece_q;
  kntb_reseg_piece_t load_piece;
  kntb_reseg_piece_t advance_piece;
  kntb_reseg_piece_t piece_d;
  logic [DATA_NEED_W-1:0] load_data_need;
  logic [COST_W-1:0] load_cost;
  logic [DATA_NEED_W-1:0] advance_data_need;
  logic [COST_W-1:0] advance_cost;
  logic [DATA_NEED_W-1:0] data_need_d;
  logic [COST_W-1:0] cost_d;
  logic piece_en;
  logic fix_d;
  logic fix_more;
  logic fix_q;
  kntb_reseg_piece_t fix_piece;
  logic [DATA_NEED_W-1:0] fix_data_need;
  logic [COST_W-1:0] fix_cost;

  assign piece_limit_dws   = PIECE_DW_W'(max_payload_bytes(ctl_reseg_max_payload) >> 2);
  assign piece_limit_cells = LIMIT_CELLS_W'(max_payload_bytes(ctl_reseg_max_payload) >> 6);

  // Every following piece is worked out from registered state alone, and the
  // first piece of a new head only from bit masks and one increment, because
  // the load is selected by the grant of the same cycle.
  if (CLASS == CLS_P) begin : g_posted
    assign fix_d = 1'b0;
    assign fix_piece = piece_q;
    assign fix_data_need = reseg_data_need;
    assign fix_cost = reseg_cost;

    // addresses below 4 KB are added, because no piece crosses a 4 KB boundary
    logic [PIECE_DW_W-1:0] rest_q;
    logic [PIECE_DW_W-1:0] rest_d;
    logic [BE_W-1:0] last_be_q;

    always_comb begin
      load_piece = '0;
      load_piece.addr = prefetch_reseg_head.desc.addr;
      load_piece.dws = prefetch_reseg_head.first_dws;
      load_piece.first_be = prefetch_reseg_head.desc.first_be;
      load_piece.last_be = prefetch_reseg_head.first_last_be;
      load_piece.cells = prefetch_reseg_head.desc.cells;
      load_piece.num_cells = prefetch_reseg_head.first_cells;
      load_piece.last = prefetch_reseg_head.first_last;
      load_data_need = prefetch_reseg_head.data_need;
      load_cost = prefetch_reseg_head.cost;
    end

    always_comb begin
      logic [PIECE_DW_W-1:0] advance_rest;
      advance_piece = piece_q;
      advance_rest = (rest_q > piece_limit_dws) ? rest_q - piece_limit_dws : '0;
      advance_piece.addr[PAGE_LOG2-1:2] = piece_q.addr[PAGE_LOG2-1:2] +
          PAGE_DW_W'(piece_limit_dws);
      advance_piece.dws = (rest_q > piece_limit_dws) ? piece_limit_dws : rest_q;
      advance_piece.last = (rest_q <= piece_limit_dws);
      advance_piece.num_cells = dws_cells(advance_piece.dws);
      advance_piece.cells = piece_q.cells >> (CELL_W * piece_limit_cells);

      // a one-dw last piece carries the original last enables in first_be
      if (advance_piece.last && (advance_piece.dws == PIECE_DW_W'(1))) begin
        advance_piece.first_be = last_be_q;
        advance_piece.last_be  = 4'h0;
      end else begin
        advance_piece.first_be = 4'hf;
        advance_piece.last_be  = advance_piece.last ? last_be_q : 4'hf;
      end

      // later pieces of a posted write always carry data
      advance_data_need = data_credits(LEN_W'(advance_piece.dws));
      advance_cost = COST_W'({advance_piece.dws, 2'b00});
      rest_d = prefetch_reseg_load ? prefetch_reseg_head.rest_dws : advance_rest;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rest_q <= '0;
        last_be_q <= '0;
      end else if (piece_en) begin
        rest_q <= rest_d;
        if (prefetch_reseg_load) begin
          last_be_q <= prefetch_reseg_head.desc.last_be;
        end
      end
    end

    assign reseg_read_span = '0;

    assign fix_more = 1'b0;
    assign reseg_pop = 1'b0;
    assign reseg_tail_free_valid = 1'b0;
    assign reseg_tail_free_idx = '0;
    assign reseg_tail_held = 1'b0;

    logic unused_posted;
    assign unused_posted = ^{ctl_reseg_max_read, ctl_reseg_rcb_128, sched_reseg_grant,
                            sched_reseg_flush, sched_reseg_tail_taken};

  end else if (CLASS == CLS_NP) begin : g_read
    // A read above the max read request size is cut so that every sub-request
    // but the last ends on an address aligned to that size. Only the last dw
    // of the read is kept, so the end of every sub-request is a mask of its
    // address and no count is subtracted. The length is compared with every
    // size when the descriptor returns.
    logic [PAGE_DW_W-1:0] read_mask;
    logic [PAGE_DW_W-1:0] end_dw_q;
    logic [BE_W-1:0] last_be_q;
    logic [READ_SIZES-1:0] read_size;

    assign read_mask = PAGE_DW_W'((max_read_bytes(ctl_reseg_max_read) >> 2) - 13'd1);

    // one bit per size below 4 KB, against the length compares of the head
    always_comb begin
      for (int size = 0; size < READ_SIZES; size++) begin
        read_size[size] = ctl_reseg_max_read == 3'(size);
      end
    end

    // first sub-request
    always_comb begin
      logic [PAGE_DW_W-1:0] start_dw;
      logic [PAGE_DW_W-1:0] to_boundary;
      logic several;
      logic single_dw;
      start_dw = prefetch_reseg_head.desc.addr[PAGE_LOG2-1:2];
      to_boundary = ~start_dw & read_mask;
      several = |(prefetch_reseg_head.over_read & read_size);
      single_dw = several && (to_boundary == '0);

      load_piece = '0;
      load_piece.addr = prefetch_reseg_head.desc.addr;
      load_piece.first_be = prefetch_reseg_head.desc.first_be;
      load_piece.chain_first = 1'b1;
      fix_d = several;
      if (several) begin
        load_piece.dws = PIECE_DW_W'(to_boundary);
        load_piece.last_be = single_dw ? 4'h0 : 4'hf;
        load_piece.sub_bytes = BC_W'({
          to_boundary, ~first_byte_offset(prefetch_reseg_head.desc.first_be)
        });
        load_piece.last = 1'b0;
      end else begin
        load_piece.dws = prefetch_reseg_head.first_dws;
        load_piece.last_be = prefetch_reseg_head.desc.last_be;
        load_piece.sub_bytes = prefetch_reseg_head.read_span.byte_count;
        load_piece.last = 1'b1;
      end
      load_data_need = '0;
      load_cost = HEADER_ONLY_COST;
    end

    // The first sub-request of a cut read is loaded with its length and byte
    // count less one, and both are incremented in the next cycle, in which the
    // head is held, so that no carry chain follows the grant.
    always_comb begin
      fix_piece = piece_q;
      fix_piece.dws = piece_q.dws + PIECE_DW_W'(1);
      fix_piece.sub_bytes = piece_q.sub_bytes + BC_W'(1);
    end

    assign fix_data_need = reseg_data_need;
    assign fix_cost = reseg_cost;

    // later sub-requests start on the next aligned block
    always_comb begin
      logic [PAGE_DW_W-1:0] start_dw;
      logic [PAGE_DW_W-1:0] tail_dw;
      logic last;
      logic single_dw;
      start_dw = (piece_q.addr[PAGE_LOG2-1:2] | read_mask) + PAGE_DW_W'(1);
      tail_dw = end_dw_q & read_mask;
      last = ((start_dw ^ end_dw_q) & ~read_mask) == '0;
      single_dw = last && (tail_dw == '0);

      advance_piece = piece_q;
      advance_piece.addr[PAGE_LOG2-1:2] = start_dw;
      advance_piece.chain_first = 1'b0;
      advance_piece.last = last;
      if (last) begin
        advance_piece.dws = PIECE_DW_W'(tail_dw) + PIECE_DW_W'(1);
        advance_piece.first_be = single_dw ? last_be_q : 4'hf;
        advance_piece.last_be = single_dw ? 4'h0 : last_be_q;
        advance_piece.sub_bytes = BC_W'({tail_dw, ~last_byte_skip(last_be_q)}) + BC_W'(1);
        advance_piece.reserve_cells = CELL_CNT_W'(tail_dw >> 4) + CELL_CNT_W'(1);
      end else begin
        advance_piece.dws = PIECE_DW_W'(read_mask) + PIECE_DW_W'(1);
        advance_piece.first_be = 4'hf;
        advance_piece.last_be = 4'hf;
        advance_piece.sub_bytes = BC_W'({read_mask, 2'b11}) + BC_W'(1);
        advance_piece.reserve_cells = CELL_CNT_W'(read_mask >> 4) + CELL_CNT_W'(1);
      end
      advance_data_need = '0;
      advance_cost = HEADER_ONLY_COST;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_dw_q <= '0;
        last_be_q <= '0;
        reseg_read_span <= '0;
      end else if (prefetch_reseg_load) begin
        end_dw_q <= prefetch_reseg_head.end_dw;
        last_be_q <= prefetch_reseg_head.desc.last_be;
        reseg_read_span <= prefetch_reseg_head.read_span;
      end
    end

    assign fix_more = 1'b0;
    assign reseg_pop = 1'b0;
    assign reseg_tail_free_valid = 1'b0;
    assign reseg_tail_free_idx = '0;
    assign reseg_tail_held = 1'b0;

    logic unused_read;
    assign unused_read = ^{ctl_reseg_rcb_128, piece_limit_dws, piece_limit_cells, sched_reseg_grant,
                          sched_reseg_flush, sched_reseg_tail_taken};

  end else begin : g_completion
    // A completion above the max payload size is cut so that every piece but
    // the last ends on the read completion boundary. A completion that is not
    // the last of its read and ends off the boundary keeps its tail in a slot
    // of the tail store, and the next completion of the same read joins it.
    // A head that is cut, may leave a tail or may join one is held while its
    // first piece is worked out from registers: the check stage compares the
    // head with every slot and builds the piece without a join, and the join
    // stage, taken only on a hit, builds it again with the tail in front.
    logic [CPL_DW_W-1:0] limit_dws;
    logic [TAIL_DW_W-1:0] rcb_mask;
    logic [CPL_DW_W-1:0] total_q;
    logic [CPL_DW_W-1:0] next_start_q;
    logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells_q;

    // head fields for the hold stages
    logic [ID_W-1:0] head_requester_q;
    logic [TAG_W-1:0] head_tag_q;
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
    logic [TAIL_SLOTS-1:0] slot_valid_q;
    kntb_reseg_tail_t [TAIL_SLOTS-1:0] slot_q;
    logic [TAIL_SLOTS-1:0][CPL_DW_W-1:0] slot_own_limit_q;
    logic [TAIL_SLOTS-1:0][CPL_DW_W-1:0] slot_own_first_q;
    logic [TAIL_SLOTS-1:0] slot_hit;
    logic slot_hit_any;
    logic [TAIL_SLOT_W-1:0] slot_hit_index;
    kntb_reseg_tail_t slot_hit_tail;
    logic [CPL_DW_W-1:0] slot_hit_own_limit;
    logic [CPL_DW_W-1:0] slot_hit_own_first;
    logic slot_free_found;
    logic [TAIL_SLOT_W-1:0] slot_free_index;
    logic slot_flush_found;
    logic [TAIL_SLOT_W-1:0] slot_flush_index;

    // hold stages
    logic join_q;
    logic absorb_q;
    logic check;
    logic check_hit;
    logic check_absorb;
    kntb_reseg_tail_t join_tail_q;
    logic [CPL_DW_W-1:0] join_own_limit_q;
    logic [CPL_DW_W-1:0] join_own_first_q;
    logic [CPL_DW_W-1:0] join_own_dws_q;
    logic [TAIL_SLOT_W-1:0] join_slot_q;
    logic join_live_q;

    // tail this head leaves, written at the grant of its last piece
    logic pend_valid_q;
    logic [TAIL_SLOT_W-1:0] pend_slot_q;
    kntb_reseg_tail_t pend_tail_q;
    logic [CPL_DW_W-1:0] pend_own_limit;
    logic [CPL_DW_W-1:0] pend_own_first;
    logic tail_write;
    logic tail_writing;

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

    // join stage results
    kntb_reseg_piece_t join_piece;
    logic [DATA_NEED_W-1:0] join_data_need;
    logic [COST_W-1:0] join_cost;
    logic [CPL_DW_W-1:0] join_next_start;

    assign limit_dws = CPL_DW_W'(piece_limit_dws);
    assign rcb_mask  = ctl_reseg_rcb_128 ? 5'h1f : 5'h0f;
    assign head_own_dws = CPL_DW_W'(head_dws_q);

    // the whole completion, or its first piece when nothing can cut or join it
    always_comb begin
      logic tail_possible;
      logic store_busy;
      tail_possible = prefetch_reseg_head.cpl_partial &&
          ((prefetch_reseg_head.cpl_end_dw & rcb_mask) != '0);
      store_busy = (|slot_valid_q) || tail_writing;
      fix_d = prefetch_reseg_head.over_payload || tail_possible || store_busy;

      load_piece = '0;
      load_piece.addr = prefetch_reseg_head.desc.addr;
      load_piece.cells = prefetch_reseg_head.desc.cells;
      load_piece.byte_count = prefetch_reseg_head.desc.byte_count;
      load_piece.lower_addr = prefetch_reseg_head.desc.lower_addr;
      load_piece.dws = prefetch_reseg_head.first_dws;
      load_piece.num_cells = prefetch_reseg_head.first_cells;
      load_piece.last = 1'b1;
      load_data_need = prefetch_reseg_head.data_need;
      load_cost = prefetch_reseg_head.cost;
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
      end else if (prefetch_reseg_load) begin
        head_partial_q <= prefetch_reseg_head.cpl_partial;
      end
    end

    // slot lookup
    always_comb begin
      slot_hit_any = 1'b0;
      slot_hit_index = '0;
      slot_hit_tail = '0;
      slot_hit_own_limit = '0;
      slot_hit_own_first = '0;
      for (int slot = 0; slot < TAIL_SLOTS; slot++) begin
        slot_hit[slot] = slot_valid_q[slot] && !sched_reseg_flush &&
            (slot_q[slot].requester_id == head_requester_q) && (slot_q[slot].tag == head_tag_q);
        slot_hit_any = slot_hit_any | slot_hit[slot];
        slot_hit_index = slot_hit_index | (slot_hit[slot] ? TAIL_SLOT_W'(slot) : '0);
        slot_hit_tail = slot_hit_tail | (slot_hit[slot] ? slot_q[slot] : '0);
        slot_hit_own_limit = slot_hit_own_limit | (slot_hit[slot] ? slot_own_limit_q[slot] : '0);
        slot_hit_own_first = slot_hit_own_first | (slot_hit[slot] ? slot_own_first_q[slot] : '0);
      end
    end

    // lowest free slot, and lowest held slot for the flush
    always_comb begin
      slot_free_found = 1'b0;
      slot_free_index = '0;
      slot_flush_found = 1'b0;
      slot_flush_index = '0;
      for (int slot = TAIL_SLOTS - 1; slot >= 0; slot--) begin
        if (!slot_valid_q[slot]) begin
          slot_free_found = 1'b1;
          slot_free_index = TAIL_SLOT_W'(slot);
        end else begin
          slot_flush_found = 1'b1;
          slot_flush_index = TAIL_SLOT_W'(slot);
        end
      end
    end

    // check stage
    // The tail is every dw after the last boundary. It is the whole
    // completion when no boundary lies inside it. A joining head that ends
    // in the block it started in keeps no tail, because a piece can join
    // only one tail descriptor.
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
      tail_cond = head_has_data_q && head_partial_q && (tail_end != '0) && !sched_reseg_flush;
      whole_tail = CPL_DW_W'(tail_end) >= head_own_dws;
      tail_start = whole_tail ? '0 : head_own_dws - CPL_DW_W'(tail_end);
      tail_dws = whole_tail ? TAIL_DW_W'(head_own_dws) : tail_end;

      check_keep_plain = tail_cond && slot_free_found;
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
        check_data_need = DATA_NEED_W'((dws_plain + CPL_DW_W'(3)) >> 2);
        check_cost = COST_W'({dws_plain, 2'b00});
      end else begin
        check_piece.dws = head_dws_q;
      end
      check_next_start = dws_plain;
      check_total = own_plain;

      // tail fields, the same with and without a join whenever a tail is kept
      tail_cell = tail_start[6:4];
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

    assign check = fix_q && !join_q && !absorb_q && !prefetch_reseg_load;
    assign check_hit = check && slot_hit_any;
    assign fix_more = check && (slot_hit_any || check_absorb);

    // join stage
    // The joined piece holds the whole tail, so only the dws of the own
    // descriptor are compared with the limits kept in the slot.
    always_comb begin
      logic last;
      logic [CPL_DW_W-1:0] own_first;
      logic [CPL_DW_W-1:0] dws;
      logic [TLP_CELL_CNT_W-1:0] tail_cells;

      tail_cells = TLP_CELL_CNT_W'(join_tail_q.num_cells);
      last = join_own_dws_q <= join_own_limit_q;
      own_first = last ? join_own_dws_q : join_own_first_q;
      dws = own_first + CPL_DW_W'(join_tail_q.dws);

      join_piece = '0;
      join_piece.byte_count = join_tail_q.byte_count;
      join_piece.lower_addr = join_tail_q.lower_addr;
      join_piece.first_dw = join_tail_q.first_dw;
      join_piece.join_cells = tail_cells;
      join_piece.join_dws = join_tail_q.dws;
      join_piece.join_desc_idx = join_tail_q.idx;
      join_piece.join_free = 1'b1;
      join_piece.join_poisoned = join_tail_q.poisoned;
      for (int position = 0; position < MAX_TLP_CELLS; position++) begin
        join_piece.cells[position] = cells_q[3'(position) - 3'(tail_cells)];
      end
      for (int position = 0; position < TAIL_CELLS; position++) begin
        if (TLP_CELL_CNT_W'(position) < tail_cells) begin
          join_piece.cells[position] = join_tail_q.cells[position];
        end
      end
      if (head_has_data_q) begin
        join_piece.dws = PIECE_DW_W'(dws);
        join_piece.num_cells = tail_cells + TLP_CELL_CNT_W'((own_first + CPL_DW_W'(15)) >> 4);
        join_piece.last = last;
        join_piece.desc_keep = pend_valid_q;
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

    assign fix_piece = join_q ? join_piece : check_piece;
    assign fix_data_need = join_q ? join_data_need : check_data_need;
    assign fix_cost = join_q ? join_cost : check_cost;

    // following pieces are max payload size long and start on a boundary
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

      advance_piece = piece_q;
      advance_piece.dws = PIECE_DW_W'(dws);
      advance_piece.last = last;
      advance_piece.first_dw = next_start_q[3:0];
      advance_piece.cells = cells_q >> (CELL_W * start_cell);
      advance_piece.join_cells = '0;
      advance_piece.join_dws = '0;
      advance_piece.join_desc_idx = '0;
      advance_piece.join_free = 1'b0;
      advance_piece.join_poisoned = 1'b0;
      if (last) begin
        advance_piece.num_cells = TLP_CELL_CNT_W'(end_cell - start_cell) + TLP_CELL_CNT_W'(1);
        advance_data_need = DATA_NEED_W'((rest + CPL_DW_W'(3)) >> 2);
      end else begin
        advance_piece.num_cells = TLP_CELL_CNT_W'(limit_dws >> 4) +
            TLP_CELL_CNT_W'(next_start_q[3:0] != '0);
        advance_data_need = DATA_NEED_W'(limit_dws >> 2);
      end
      advance_cost = COST_W'({dws, 2'b00});
      advance_piece.byte_count = piece_q.byte_count - BC_W'({piece_q.dws, 2'b00}) +
          BC_W'(piece_q.lower_addr[1:0]);
      advance_piece.lower_addr = {piece_q.lower_addr[LA_W-1:2] + piece_q.dws[LA_W-3:0], 2'b00};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        total_q <= '0;
        next_start_q <= '0;
      end else if (prefetch_reseg_load) begin
        total_q <= CPL_DW_W'(prefetch_reseg_head.first_dws);
        next_start_q <= CPL_DW_W'(prefetch_reseg_head.first_dws);
      end else if (join_q) begin
        total_q <= join_own_dws_q;
        next_start_q <= join_next_start;
      end else if (check) begin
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
        join_live_q <= 1'b0;
        join_slot_q <= '0;
        pend_valid_q <= 1'b0;
        pend_slot_q <= '0;
      end else begin
        join_q <= check_hit;
        absorb_q <= check && !slot_hit_any && check_absorb;
        if (prefetch_reseg_load) begin
          join_live_q <= 1'b0;
          pend_valid_q <= 1'b0;
        end else if (check) begin
          join_live_q <= slot_hit_any;
          join_slot_q <= slot_hit_index;
          pend_valid_q <= slot_hit_any ? check_keep_join : check_keep_plain;
          pend_slot_q <= slot_hit_any ? slot_hit_index : slot_free_index;
        end else if (sched_reseg_grant) begin
          join_live_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (check) begin
        join_tail_q <= slot_hit_tail;
        join_own_limit_q <= slot_hit_own_limit;
        join_own_first_q <= slot_hit_own_first;
        join_own_dws_q <= check_own_join;
        pend_tail_q <= check_tail;
      end
    end

    // limits of a later joined piece, worked out as the tail is written
    // own_limit keeps the joined piece within the max payload size and
    // within eight cells, and own_first ends it on the last boundary below
    always_comb begin
      logic [CPL_DW_W-1:0] by_payload;
      logic [CPL_DW_W-1:0] by_cells;
      logic [TAIL_DW_W-1:0] end_block;
      logic [CPL_DW_W-1:0] end_in;
      logic [CPL_DW_W-1:0] reach;
      by_payload = limit_dws - CPL_DW_W'(pend_tail_q.dws);
      by_cells = CPL_DW_W'(4'd8 - 4'(pend_tail_q.num_cells)) << 4;
      pend_own_limit = (by_payload < by_cells) ? by_payload : by_cells;
      end_block = pend_tail_q.lower_addr[LA_W-1:2] + pend_tail_q.dws;
      end_in = CPL_DW_W'(end_block & rcb_mask);
      reach = (end_in + pend_own_limit) & ~CPL_DW_W'(rcb_mask);
      pend_own_first = reach - end_in;
    end

    // tail store writes and frees
    assign tail_write = !sched_reseg_flush && pend_valid_q &&
        ((sched_reseg_grant && piece_q.last) || absorb_q);
    assign tail_writing = tail_write;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q <= '0;
      end else begin
        if (join_live_q && sched_reseg_grant) begin
          slot_valid_q[join_slot_q] <= 1'b0;
        end
        if (sched_reseg_flush && slot_flush_found && sched_reseg_tail_taken) begin
          slot_valid_q[slot_flush_index] <= 1'b0;
        end
        if (tail_write) begin
          slot_valid_q[pend_slot_q] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (tail_write) begin
        slot_q[pend_slot_q] <= pend_tail_q;
        slot_own_limit_q[pend_slot_q] <= pend_own_limit;
        slot_own_first_q[pend_slot_q] <= pend_own_first;
      end
    end

    assign reseg_pop = absorb_q && !sched_reseg_flush;
    assign reseg_tail_free_valid = sched_reseg_flush && slot_flush_found;
    assign reseg_tail_free_idx = slot_q[slot_flush_index].idx;
    assign reseg_tail_held = |slot_valid_q;
    assign reseg_read_span = '0;

    logic unused_completion;
    assign unused_completion = ^{ctl_reseg_max_read, piece_limit_dws, piece_limit_cells,
                                 join_tail_q.requester_id, join_tail_q.tag};
  end

  always_comb begin
    if (prefetch_reseg_load) begin
      piece_d = load_piece;
      data_need_d = load_data_need;
      cost_d = load_cost;
    end else if (fix_q) begin
      piece_d = fix_piece;
      data_need_d = fix_data_need;
      cost_d = fix_cost;
    end else begin
      piece_d = advance_piece;
      data_need_d = advance_data_need;
      cost_d = advance_cost;
    end
  end

  assign piece_en = prefetch_reseg_load || fix_q || sched_reseg_advance;

  logic unused_head_fields;
  assign unused_head_fields = ^prefetch_reseg_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_q <= 1'b0;
    end else begin
      fix_q <= prefetch_reseg_load ? fix_d : fix_more;
    end
  end

  assign reseg_hold = fix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_q <= '0;
      reseg_data_need <= '0;
      reseg_cost <= '0;
    end else if (piece_en) begin
      piece_q <= piece_d;
      reseg_data_need <= data_need_d;
      reseg_cost <= cost_d;
    end
  end

  assign reseg_piece = piece_q;

endmodule
